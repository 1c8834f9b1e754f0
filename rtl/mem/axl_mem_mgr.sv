// -----------------------------------------------------------------------------------------------
// axl_mem_mgr -- memory-side manager of one AXI4 manager port.
// Function : serves banks MportIdx*BanksPerMport to (MportIdx+1)*BanksPerMport-1. The read path
//            arbitrates the banks' refills onto AR (ID = {bank within the port, MSHR}, WRAP from
//            the critical beat) and steers R beats back by ID; the write path arbitrates their
//            write-backs onto AW (ID = {bank within the port, tracker index}, INCR), sends the
//            W beats of each burst in AW order from the bank's eviction buffer, and steers B
//            back by ID. IDs are unique per outstanding transaction, so memory may reorder
//            freely across them. Downstream SLVERR and DECERR are passed in fill_hdr_o.resp and
//            wb_resp_o.resp. Ordering of a refill behind a write-back of the same line is kept
//            by the MSHR file, which issues the refill only after that write-back's B.
// Latency  : AR and AW valid the cycle after a bank's request is granted; R and B reach the bank
//            one cycle after their handshake; one AR, one R beat and one W beat a cycle.
// Handshake: rd and wr valid/ready from the banks; every AXI4 output from a flop: AR, AW and W
//            valid and payload from skid buffers' output registers, R and B always accepted
//            (m_rready_o and m_bready_o from registers, high from the first cycle after reset),
//            as are fill beats and write-back responses in the banks.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_mem_mgr
  import axl_pkg::*;
#(
  parameter axl_cfg_t    Cfg      = AXL_CFG_GATEWAY,
  parameter int unsigned MportIdx = 0
) (
  input  logic clk_i,
  input  logic rst_ni,
  // banks served by this manager port: refills and fill beats
  input  logic          [axl_banks_per_mport(Cfg)-1:0]                     rd_valid_i,
  input  axl_mem_rd_t   [axl_banks_per_mport(Cfg)-1:0]                     rd_i,
  output logic          [axl_banks_per_mport(Cfg)-1:0]                     rd_ready_o,
  output logic          [axl_banks_per_mport(Cfg)-1:0]                     fill_valid_o,
  output axl_fill_hdr_t [axl_banks_per_mport(Cfg)-1:0]                     fill_hdr_o,
  output logic          [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w-1:0] fill_data_o,
  // banks served by this manager port: write-backs, W beat read ports, B responses
  input  logic         [axl_banks_per_mport(Cfg)-1:0]                       wr_valid_i,
  input  axl_mem_wr_t  [axl_banks_per_mport(Cfg)-1:0]                       wr_i,
  output logic         [axl_banks_per_mport(Cfg)-1:0]                       wr_ready_o,
  output logic         [axl_banks_per_mport(Cfg)-1:0][AXL_WB_TRK_IDX_W-1:0] wb_rd_idx_o,
  output logic         [axl_banks_per_mport(Cfg)-1:0][AXL_BEAT_IDX_W-1:0]   wb_rd_beat_o,
  output logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_rd_last_o,
  input  logic         [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w-1:0]   wb_rd_data_i,
  input  logic         [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w/8-1:0] wb_rd_strb_i,
  input  logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_rd_poison_i,
  output logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_resp_valid_o,
  output axl_wb_resp_t [axl_banks_per_mport(Cfg)-1:0]                       wb_resp_o,
  // regulation state (priority of boosted and demoted partitions at AR and AW issue)
  input  axl_bw_state_t                                                     bw_state_i,
  // AXI4 manager port: AW
  output logic                      m_awvalid_o,
  input  logic                      m_awready_i,
  output logic [AXL_MEM_ID_W-1:0]   m_awid_o,
  output logic [AXL_PA_W-1:0]       m_awaddr_o,
  output logic [AXL_LEN_W-1:0]      m_awlen_o,
  output logic [AXL_SIZE_W-1:0]     m_awsize_o,
  output logic [AXL_BURST_W-1:0]    m_awburst_o,
  output logic                      m_awlock_o,
  output logic [AXL_CACHE_W-1:0]    m_awcache_o,
  output logic [AXL_PROT_W-1:0]     m_awprot_o,
  output logic [AXL_QOS_W-1:0]      m_awqos_o,
  output logic [AXL_MEM_USER_W-1:0] m_awuser_o,
  // AXI4 manager port: W
  output logic                        m_wvalid_o,
  input  logic                        m_wready_i,
  output logic [Cfg.mem_data_w-1:0]   m_wdata_o,
  output logic [Cfg.mem_data_w/8-1:0] m_wstrb_o,
  output logic                        m_wlast_o,
  output logic                        m_wuser_o,  // poison
  // AXI4 manager port: B
  input  logic                    m_bvalid_i,
  output logic                    m_bready_o,
  input  logic [AXL_MEM_ID_W-1:0] m_bid_i,
  input  logic [AXL_RESP_W-1:0]   m_bresp_i,
  // AXI4 manager port: AR
  output logic                      m_arvalid_o,
  input  logic                      m_arready_i,
  output logic [AXL_MEM_ID_W-1:0]   m_arid_o,
  output logic [AXL_PA_W-1:0]       m_araddr_o,
  output logic [AXL_LEN_W-1:0]      m_arlen_o,
  output logic [AXL_SIZE_W-1:0]     m_arsize_o,
  output logic [AXL_BURST_W-1:0]    m_arburst_o,
  output logic                      m_arlock_o,
  output logic [AXL_CACHE_W-1:0]    m_arcache_o,
  output logic [AXL_PROT_W-1:0]     m_arprot_o,
  output logic [AXL_QOS_W-1:0]      m_arqos_o,
  output logic [AXL_MEM_USER_W-1:0] m_aruser_o,
  // AXI4 manager port: R
  input  logic                      m_rvalid_i,
  output logic                      m_rready_o,
  input  logic [AXL_MEM_ID_W-1:0]   m_rid_i,
  input  logic [Cfg.mem_data_w-1:0] m_rdata_i,
  input  logic [AXL_RESP_W-1:0]     m_rresp_i,
  input  logic                      m_rlast_i
);

  `AXL_ELAB_CHECK(g_chk_mport, MportIdx < Cfg.num_mports,
                  "axl_mem_mgr: MportIdx must be below num_mports")
  `AXL_ELAB_CHECK(g_chk_split, (Cfg.num_banks % Cfg.num_mports) == 0,
                  "axl_mem_mgr: banks must divide evenly over manager ports")

  axl_mem_rd_path #(
    .Cfg(Cfg)
  ) u_rd_path (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .bw_state_i  (bw_state_i),
    .rd_valid_i  (rd_valid_i),
    .rd_i        (rd_i),
    .rd_ready_o  (rd_ready_o),
    .fill_valid_o(fill_valid_o),
    .fill_hdr_o  (fill_hdr_o),
    .fill_data_o (fill_data_o),
    .m_arvalid_o (m_arvalid_o),
    .m_arready_i (m_arready_i),
    .m_arid_o    (m_arid_o),
    .m_araddr_o  (m_araddr_o),
    .m_arlen_o   (m_arlen_o),
    .m_arsize_o  (m_arsize_o),
    .m_arburst_o (m_arburst_o),
    .m_arlock_o  (m_arlock_o),
    .m_arcache_o (m_arcache_o),
    .m_arprot_o  (m_arprot_o),
    .m_arqos_o   (m_arqos_o),
    .m_aruser_o  (m_aruser_o),
    .m_rvalid_i  (m_rvalid_i),
    .m_rready_o  (m_rready_o),
    .m_rid_i     (m_rid_i),
    .m_rdata_i   (m_rdata_i),
    .m_rresp_i   (m_rresp_i),
    .m_rlast_i   (m_rlast_i)
  );

  axl_mem_wr_path #(
    .Cfg(Cfg)
  ) u_wr_path (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .bw_state_i     (bw_state_i),
    .wr_valid_i     (wr_valid_i),
    .wr_i           (wr_i),
    .wr_ready_o     (wr_ready_o),
    .wb_rd_idx_o    (wb_rd_idx_o),
    .wb_rd_beat_o   (wb_rd_beat_o),
    .wb_rd_last_o   (wb_rd_last_o),
    .wb_rd_data_i   (wb_rd_data_i),
    .wb_rd_strb_i   (wb_rd_strb_i),
    .wb_rd_poison_i (wb_rd_poison_i),
    .wb_resp_valid_o(wb_resp_valid_o),
    .wb_resp_o      (wb_resp_o),
    .m_awvalid_o    (m_awvalid_o),
    .m_awready_i    (m_awready_i),
    .m_awid_o       (m_awid_o),
    .m_awaddr_o     (m_awaddr_o),
    .m_awlen_o      (m_awlen_o),
    .m_awsize_o     (m_awsize_o),
    .m_awburst_o    (m_awburst_o),
    .m_awlock_o     (m_awlock_o),
    .m_awcache_o    (m_awcache_o),
    .m_awprot_o     (m_awprot_o),
    .m_awqos_o      (m_awqos_o),
    .m_awuser_o     (m_awuser_o),
    .m_wvalid_o     (m_wvalid_o),
    .m_wready_i     (m_wready_i),
    .m_wdata_o      (m_wdata_o),
    .m_wstrb_o      (m_wstrb_o),
    .m_wlast_o      (m_wlast_o),
    .m_wuser_o      (m_wuser_o),
    .m_bvalid_i     (m_bvalid_i),
    .m_bready_o     (m_bready_o),
    .m_bid_i        (m_bid_i),
    .m_bresp_i      (m_bresp_i)
  );

endmodule
