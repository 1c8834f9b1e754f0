// -----------------------------------------------------------------------------------------------
// axl_l2c_ports -- the port front ends of the top level, one per AXI4 subordinate port.
// Function : gathers the flat s_axi_* arrays of each subordinate port into address-channel
//            records and instantiates one axl_port_fe per port; line requests go to the request
//            crossbar, read data and write completions come from the response crossbar. The
//            scratchpad in-flight tracker of partition control watches these links and the
//            front ends' pending scratchpad lines and reports the ways still in use.
// Latency  : none of its own (wiring); the front end's latencies are in axl_port_fe.
// Handshake: AXI4 valid/ready on the subordinate ports; line requests credited per bank; read
//            data and completions always accepted.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_l2c_ports
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NP = Cfg.num_ports,
  localparam int unsigned NB = Cfg.num_banks,
  localparam int unsigned DW = Cfg.port_data_w
) (
  input  logic clk_i,
  input  logic rst_ni,
  // AXI4 subordinate ports, one element per requester port
  input  logic [NP-1:0]                  s_axi_awvalid_i,
  output logic [NP-1:0]                  s_axi_awready_o,
  input  logic [NP-1:0][AXL_ID_W-1:0]    s_axi_awid_i,
  input  logic [NP-1:0][AXL_PA_W-1:0]    s_axi_awaddr_i,
  input  logic [NP-1:0][AXL_LEN_W-1:0]   s_axi_awlen_i,
  input  logic [NP-1:0][AXL_SIZE_W-1:0]  s_axi_awsize_i,
  input  logic [NP-1:0][AXL_BURST_W-1:0] s_axi_awburst_i,
  input  logic [NP-1:0]                  s_axi_awlock_i,
  input  logic [NP-1:0][AXL_CACHE_W-1:0] s_axi_awcache_i,
  input  logic [NP-1:0][AXL_PROT_W-1:0]  s_axi_awprot_i,
  input  logic [NP-1:0][AXL_QOS_W-1:0]   s_axi_awqos_i,
  input  logic [NP-1:0][AXL_USER_W-1:0]  s_axi_awuser_i,  // {hint[1:0], partition[2:0]}
  input  logic [NP-1:0][AXL_ATOP_W-1:0]  s_axi_awatop_i,
  input  logic [NP-1:0]                  s_axi_wvalid_i,
  output logic [NP-1:0]                  s_axi_wready_o,
  input  logic [NP-1:0][DW-1:0]          s_axi_wdata_i,
  input  logic [NP-1:0][DW/8-1:0]        s_axi_wstrb_i,
  input  logic [NP-1:0]                  s_axi_wlast_i,
  output logic [NP-1:0]                  s_axi_bvalid_o,
  input  logic [NP-1:0]                  s_axi_bready_i,
  output logic [NP-1:0][AXL_ID_W-1:0]    s_axi_bid_o,
  output logic [NP-1:0][AXL_RESP_W-1:0]  s_axi_bresp_o,
  input  logic [NP-1:0]                  s_axi_arvalid_i,
  output logic [NP-1:0]                  s_axi_arready_o,
  input  logic [NP-1:0][AXL_ID_W-1:0]    s_axi_arid_i,
  input  logic [NP-1:0][AXL_PA_W-1:0]    s_axi_araddr_i,
  input  logic [NP-1:0][AXL_LEN_W-1:0]   s_axi_arlen_i,
  input  logic [NP-1:0][AXL_SIZE_W-1:0]  s_axi_arsize_i,
  input  logic [NP-1:0][AXL_BURST_W-1:0] s_axi_arburst_i,
  input  logic [NP-1:0]                  s_axi_arlock_i,
  input  logic [NP-1:0][AXL_CACHE_W-1:0] s_axi_arcache_i,
  input  logic [NP-1:0][AXL_PROT_W-1:0]  s_axi_arprot_i,
  input  logic [NP-1:0][AXL_QOS_W-1:0]   s_axi_arqos_i,
  input  logic [NP-1:0][AXL_USER_W-1:0]  s_axi_aruser_i,
  output logic [NP-1:0]                  s_axi_rvalid_o,
  input  logic [NP-1:0]                  s_axi_rready_i,
  output logic [NP-1:0][AXL_ID_W-1:0]    s_axi_rid_o,
  output logic [NP-1:0][DW-1:0]          s_axi_rdata_o,
  output logic [NP-1:0][AXL_RESP_W-1:0]  s_axi_rresp_o,
  output logic [NP-1:0]                  s_axi_rlast_o,
  // configuration and status
  input  axl_reg_cfg_t cfg_i,
  input  logic         init_done_i,  // every bank has finished its tag walk
  // line requests to the request crossbar
  output logic       [NP-1:0]                     req_valid_o,
  output logic       [NP-1:0][AXL_BANK_IDX_W-1:0] req_bank_o,
  output axl_req_t   [NP-1:0]                     req_o,
  input  logic       [NP-1:0][NB-1:0]             req_credit_i,
  // write line buffer read ports of the front ends (request crossbar's write-data path)
  input  logic       [NP-1:0]                     wlb_rd_valid_i,
  input  logic       [NP-1:0][AXL_WLB_IDX_W-1:0]  wlb_rd_slot_i,
  output axl_wline_t [NP-1:0]                     wlb_rdata_o,
  // read data and completions from the response crossbar
  input  logic       [NP-1:0] rdata_valid_i,
  input  axl_rdata_t [NP-1:0] rdata_i,
  input  logic       [NP-1:0] wack_valid_i,
  input  axl_wack_t  [NP-1:0] wack_i,
  // partition control: ways with a scratchpad access decoded or in flight
  output logic [AXL_MAX_WAYS-1:0] sp_busy_ways_o
);

  `AXL_ELAB_CHECK(gen_chk_cfg, axl_cfg_legal(Cfg), "axl_l2c_ports: illegal configuration")

  // scratchpad line items decoded and not yet issued, per port and way
  logic [NP-1:0][AXL_MAX_WAYS-1:0] fe_sp_pend_ways;

  for (genvar p = 0; p < NP; p++) begin : gen_port
    axl_ax_t aw;
    axl_ax_t ar;

    assign aw = '{
      id:    s_axi_awid_i[p],
      addr:  s_axi_awaddr_i[p],
      len:   s_axi_awlen_i[p],
      size:  s_axi_awsize_i[p],
      burst: axl_burst_e'(s_axi_awburst_i[p]),
      lock:  s_axi_awlock_i[p],
      cache: s_axi_awcache_i[p],
      prot:  s_axi_awprot_i[p],
      qos:   s_axi_awqos_i[p],
      user:  s_axi_awuser_i[p],
      atop:  s_axi_awatop_i[p]
    };

    // AR carries no atomic operation
    assign ar = '{
      id:    s_axi_arid_i[p],
      addr:  s_axi_araddr_i[p],
      len:   s_axi_arlen_i[p],
      size:  s_axi_arsize_i[p],
      burst: axl_burst_e'(s_axi_arburst_i[p]),
      lock:  s_axi_arlock_i[p],
      cache: s_axi_arcache_i[p],
      prot:  s_axi_arprot_i[p],
      qos:   s_axi_arqos_i[p],
      user:  s_axi_aruser_i[p],
      atop:  '0
    };

    axl_port_fe #(
      .Cfg    (Cfg),
      .PortIdx(p)
    ) u_port_fe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      // AXI4 subordinate port
      .s_awvalid_i  (s_axi_awvalid_i[p]),
      .s_awready_o  (s_axi_awready_o[p]),
      .s_aw_i       (aw),
      .s_wvalid_i   (s_axi_wvalid_i[p]),
      .s_wready_o   (s_axi_wready_o[p]),
      .s_wdata_i    (s_axi_wdata_i[p]),
      .s_wstrb_i    (s_axi_wstrb_i[p]),
      .s_wlast_i    (s_axi_wlast_i[p]),
      .s_bvalid_o   (s_axi_bvalid_o[p]),
      .s_bready_i   (s_axi_bready_i[p]),
      .s_bid_o      (s_axi_bid_o[p]),
      .s_bresp_o    (s_axi_bresp_o[p]),
      .s_arvalid_i  (s_axi_arvalid_i[p]),
      .s_arready_o  (s_axi_arready_o[p]),
      .s_ar_i       (ar),
      .s_rvalid_o   (s_axi_rvalid_o[p]),
      .s_rready_i   (s_axi_rready_i[p]),
      .s_rid_o      (s_axi_rid_o[p]),
      .s_rdata_o    (s_axi_rdata_o[p]),
      .s_rresp_o    (s_axi_rresp_o[p]),
      .s_rlast_o    (s_axi_rlast_o[p]),
      // configuration and status
      .cfg_i        (cfg_i),
      .init_done_i  (init_done_i),
      // line requests to the request crossbar
      .req_valid_o  (req_valid_o[p]),
      .req_bank_o   (req_bank_o[p]),
      .req_o        (req_o[p]),
      .req_credit_i (req_credit_i[p]),
      .wlb_rd_valid_i(wlb_rd_valid_i[p]),
      .wlb_rd_slot_i(wlb_rd_slot_i[p]),
      .wlb_rdata_o  (wlb_rdata_o[p]),
      // read data and completions from the response crossbar
      .rdata_valid_i(rdata_valid_i[p]),
      .rdata_i      (rdata_i[p]),
      .wack_valid_i (wack_valid_i[p]),
      .wack_i       (wack_i[p]),
      .sp_pend_ways_o(fe_sp_pend_ways[p])
    );
  end

  axl_part_ctrl_track #(
    .Cfg(Cfg)
  ) u_part_ctrl_track (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .port_req_valid_i  (req_valid_o),
    .port_req_i        (req_o),
    .port_rdata_valid_i(rdata_valid_i),
    .port_rdata_i      (rdata_i),
    .port_wack_valid_i (wack_valid_i),
    .port_wack_i       (wack_i),
    .fe_sp_pend_ways_i (fe_sp_pend_ways),
    .sp_busy_ways_o    (sp_busy_ways_o)
  );

  // No unknown valid or ready leaves the group once out of reset.
  `AXL_ASSERT_KNOWN(a_req_valid_known, req_valid_o, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_s_valid_known, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                      s_axi_arready_o, s_axi_rvalid_o}, clk_i, rst_ni)

endmodule
