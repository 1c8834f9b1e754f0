// -----------------------------------------------------------------------------------------------
// axl_l2c_mports -- the memory-side managers of the top level, one per AXI4 manager port, and
//                  the bandwidth regulation unit.
// Function : manager port m serves banks m*BanksPerMport to (m+1)*BanksPerMport-1; this group
//            slices the banks' memory links into one axl_mem_mgr per manager port and drives
//            the flat m_axi_* arrays. The regulation unit (axl_bw_reg) takes the banks' line
//            charges and sends the regulation state to the banks and the managers.
// Latency  : none of its own (wiring); the manager's latencies are in axl_mem_mgr, the
//            regulation unit's in axl_bw_reg.
// Handshake: valid/ready refill and write-back requests from the banks; fill beats and
//            write-back responses always accepted by the banks; AXI4 on the manager ports.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_l2c_mports
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB = Cfg.num_banks,
  localparam int unsigned NM = Cfg.num_mports,
  localparam int unsigned MW = Cfg.mem_data_w
) (
  input  logic clk_i,
  input  logic rst_ni,
  // banks: refills and fill beats
  input  logic          [NB-1:0]         mem_rd_valid_i,
  input  axl_mem_rd_t   [NB-1:0]         mem_rd_i,
  output logic          [NB-1:0]         mem_rd_ready_o,
  output logic          [NB-1:0]         fill_valid_o,
  output axl_fill_hdr_t [NB-1:0]         fill_hdr_o,
  output logic          [NB-1:0][MW-1:0] fill_data_o,
  // banks: write-backs, W beat reads of the eviction buffers, B responses
  input  logic         [NB-1:0]                       mem_wr_valid_i,
  input  axl_mem_wr_t  [NB-1:0]                       mem_wr_i,
  output logic         [NB-1:0]                       mem_wr_ready_o,
  output logic         [NB-1:0][AXL_WB_TRK_IDX_W-1:0] wb_rd_idx_o,
  output logic         [NB-1:0][AXL_BEAT_IDX_W-1:0]   wb_rd_beat_o,
  output logic         [NB-1:0]                       wb_rd_last_o,
  input  logic         [NB-1:0][MW-1:0]               wb_rd_data_i,
  input  logic         [NB-1:0][MW/8-1:0]             wb_rd_strb_i,
  input  logic         [NB-1:0]                       wb_rd_poison_i,
  output logic         [NB-1:0]                       wb_resp_valid_o,
  output axl_wb_resp_t [NB-1:0]                       wb_resp_o,
  // bandwidth regulation: charges of the banks, configuration and status of the register
  // block, state to the banks
  input  axl_bw_charge_t [NB-1:0]                     bw_charge_i,
  input  axl_bw_cfg_t                                 bw_cfg_i,
  output axl_bw_stat_t                                bw_stat_o,
  output axl_bw_state_t                               bw_state_o,
  // AXI4 manager ports, one element per manager port
  output logic [NM-1:0]                     m_axi_awvalid_o,
  input  logic [NM-1:0]                     m_axi_awready_i,
  output logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_awid_o,
  output logic [NM-1:0][AXL_PA_W-1:0]       m_axi_awaddr_o,
  output logic [NM-1:0][AXL_LEN_W-1:0]      m_axi_awlen_o,
  output logic [NM-1:0][AXL_SIZE_W-1:0]     m_axi_awsize_o,
  output logic [NM-1:0][AXL_BURST_W-1:0]    m_axi_awburst_o,
  output logic [NM-1:0]                     m_axi_awlock_o,
  output logic [NM-1:0][AXL_CACHE_W-1:0]    m_axi_awcache_o,
  output logic [NM-1:0][AXL_PROT_W-1:0]     m_axi_awprot_o,
  output logic [NM-1:0][AXL_QOS_W-1:0]      m_axi_awqos_o,
  output logic [NM-1:0][AXL_MEM_USER_W-1:0] m_axi_awuser_o,  // partition
  output logic [NM-1:0]                     m_axi_wvalid_o,
  input  logic [NM-1:0]                     m_axi_wready_i,
  output logic [NM-1:0][MW-1:0]             m_axi_wdata_o,
  output logic [NM-1:0][MW/8-1:0]           m_axi_wstrb_o,
  output logic [NM-1:0]                     m_axi_wlast_o,
  output logic [NM-1:0]                     m_axi_wuser_o,   // poison of this beat
  input  logic [NM-1:0]                     m_axi_bvalid_i,
  output logic [NM-1:0]                     m_axi_bready_o,
  input  logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_bid_i,
  input  logic [NM-1:0][AXL_RESP_W-1:0]     m_axi_bresp_i,
  output logic [NM-1:0]                     m_axi_arvalid_o,
  input  logic [NM-1:0]                     m_axi_arready_i,
  output logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_arid_o,
  output logic [NM-1:0][AXL_PA_W-1:0]       m_axi_araddr_o,
  output logic [NM-1:0][AXL_LEN_W-1:0]      m_axi_arlen_o,
  output logic [NM-1:0][AXL_SIZE_W-1:0]     m_axi_arsize_o,
  output logic [NM-1:0][AXL_BURST_W-1:0]    m_axi_arburst_o,
  output logic [NM-1:0]                     m_axi_arlock_o,
  output logic [NM-1:0][AXL_CACHE_W-1:0]    m_axi_arcache_o,
  output logic [NM-1:0][AXL_PROT_W-1:0]     m_axi_arprot_o,
  output logic [NM-1:0][AXL_QOS_W-1:0]      m_axi_arqos_o,
  output logic [NM-1:0][AXL_MEM_USER_W-1:0] m_axi_aruser_o,
  input  logic [NM-1:0]                     m_axi_rvalid_i,
  output logic [NM-1:0]                     m_axi_rready_o,
  input  logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_rid_i,
  input  logic [NM-1:0][MW-1:0]             m_axi_rdata_i,
  input  logic [NM-1:0][AXL_RESP_W-1:0]     m_axi_rresp_i,
  input  logic [NM-1:0]                     m_axi_rlast_i
);

  localparam int unsigned BPM = axl_banks_per_mport(Cfg);

  `AXL_ELAB_CHECK(gen_chk_cfg, axl_cfg_legal(Cfg), "axl_l2c_mports: illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_bpm, BPM * NM == NB, "axl_l2c_mports: banks not split evenly")

  // ---------------------------------------------------------------------------------------------
  axl_bw_reg #(
    .Cfg(Cfg)
  ) u_bw_reg (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .cfg_i   (bw_cfg_i),
    .charge_i(bw_charge_i),
    .state_o (bw_state_o),
    .stat_o  (bw_stat_o)
  );

  // ---------------------------------------------------------------------------------------------
  for (genvar m = 0; m < NM; m++) begin : gen_mport
    axl_mem_mgr #(
      .Cfg     (Cfg),
      .MportIdx(m)
    ) u_mem_mgr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      // banks served by this manager port
      .rd_valid_i     (mem_rd_valid_i[m*BPM+:BPM]),
      .rd_i           (mem_rd_i[m*BPM+:BPM]),
      .rd_ready_o     (mem_rd_ready_o[m*BPM+:BPM]),
      .fill_valid_o   (fill_valid_o[m*BPM+:BPM]),
      .fill_hdr_o     (fill_hdr_o[m*BPM+:BPM]),
      .fill_data_o    (fill_data_o[m*BPM+:BPM]),
      .wr_valid_i     (mem_wr_valid_i[m*BPM+:BPM]),
      .wr_i           (mem_wr_i[m*BPM+:BPM]),
      .wr_ready_o     (mem_wr_ready_o[m*BPM+:BPM]),
      .wb_rd_idx_o    (wb_rd_idx_o[m*BPM+:BPM]),
      .wb_rd_beat_o   (wb_rd_beat_o[m*BPM+:BPM]),
      .wb_rd_last_o   (wb_rd_last_o[m*BPM+:BPM]),
      .wb_rd_data_i   (wb_rd_data_i[m*BPM+:BPM]),
      .wb_rd_strb_i   (wb_rd_strb_i[m*BPM+:BPM]),
      .wb_rd_poison_i (wb_rd_poison_i[m*BPM+:BPM]),
      .wb_resp_valid_o(wb_resp_valid_o[m*BPM+:BPM]),
      .wb_resp_o      (wb_resp_o[m*BPM+:BPM]),
      .bw_state_i     (bw_state_o),
      // AXI4 manager port
      .m_awvalid_o    (m_axi_awvalid_o[m]),
      .m_awready_i    (m_axi_awready_i[m]),
      .m_awid_o       (m_axi_awid_o[m]),
      .m_awaddr_o     (m_axi_awaddr_o[m]),
      .m_awlen_o      (m_axi_awlen_o[m]),
      .m_awsize_o     (m_axi_awsize_o[m]),
      .m_awburst_o    (m_axi_awburst_o[m]),
      .m_awlock_o     (m_axi_awlock_o[m]),
      .m_awcache_o    (m_axi_awcache_o[m]),
      .m_awprot_o     (m_axi_awprot_o[m]),
      .m_awqos_o      (m_axi_awqos_o[m]),
      .m_awuser_o     (m_axi_awuser_o[m]),
      .m_wvalid_o     (m_axi_wvalid_o[m]),
      .m_wready_i     (m_axi_wready_i[m]),
      .m_wdata_o      (m_axi_wdata_o[m]),
      .m_wstrb_o      (m_axi_wstrb_o[m]),
      .m_wlast_o      (m_axi_wlast_o[m]),
      .m_wuser_o      (m_axi_wuser_o[m]),
      .m_bvalid_i     (m_axi_bvalid_i[m]),
      .m_bready_o     (m_axi_bready_o[m]),
      .m_bid_i        (m_axi_bid_i[m]),
      .m_bresp_i      (axl_resp_e'(m_axi_bresp_i[m])),
      .m_arvalid_o    (m_axi_arvalid_o[m]),
      .m_arready_i    (m_axi_arready_i[m]),
      .m_arid_o       (m_axi_arid_o[m]),
      .m_araddr_o     (m_axi_araddr_o[m]),
      .m_arlen_o      (m_axi_arlen_o[m]),
      .m_arsize_o     (m_axi_arsize_o[m]),
      .m_arburst_o    (m_axi_arburst_o[m]),
      .m_arlock_o     (m_axi_arlock_o[m]),
      .m_arcache_o    (m_axi_arcache_o[m]),
      .m_arprot_o     (m_axi_arprot_o[m]),
      .m_arqos_o      (m_axi_arqos_o[m]),
      .m_aruser_o     (m_axi_aruser_o[m]),
      .m_rvalid_i     (m_axi_rvalid_i[m]),
      .m_rready_o     (m_axi_rready_o[m]),
      .m_rid_i        (m_axi_rid_i[m]),
      .m_rdata_i      (m_axi_rdata_i[m]),
      .m_rresp_i      (axl_resp_e'(m_axi_rresp_i[m])),
      .m_rlast_i      (m_axi_rlast_i[m])
    );
  end

  // No unknown valid or ready leaves the group once out of reset.
  `AXL_ASSERT_KNOWN(a_m_valid_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
                                      m_axi_arvalid_o, m_axi_rready_o}, clk_i, rst_ni)

endmodule
