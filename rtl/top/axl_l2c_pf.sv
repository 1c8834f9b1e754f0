// -----------------------------------------------------------------------------------------------
// axl_l2c_pf -- prefetch wrapper of the top level: the list prefetcher and the per-bank merges.
// Function : with list contexts (Cfg.num_lpf_ctx > 0), the list prefetcher (axl_list_pf) and,
//            per bank, the merge (axl_pf_merge) of the stream prefetcher's and the list
//            prefetcher's requests in front of the bank's prefetch input; the list prefetcher's
//            internal requester link goes to the crossbars' requester axl_lpf_req_idx(Cfg).
//            Without list contexts the stream prefetcher's requests pass straight to the banks
//            and nothing else is elaborated.
// Latency  : the merges are combinational; the list prefetcher's latencies are its own.
// Handshake: prefetch requests valid/ready on both sides (ready: the bank took the line);
//            demand events valid pulses; the requester link as a port front end's.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_l2c_pf
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  axl_reg_cfg_t                          cfg_i,
  // list prefetcher registers
  input  axl_lpf_ctl_t  [AXL_MAX_LPF_CTX-1:0]   lpf_ctl_i,
  output axl_lpf_stat_t [AXL_MAX_LPF_CTX-1:0]   lpf_stat_o,
  // demand events of the banks
  input  logic          [Cfg.num_banks-1:0]     dem_evt_valid_i,
  input  axl_dem_evt_t  [Cfg.num_banks-1:0]     dem_evt_i,
  // stream prefetcher's requests (valid/ready)
  input  logic          [Cfg.num_banks-1:0]     stream_valid_i,
  input  axl_pf_req_t   [Cfg.num_banks-1:0]     stream_i,
  output logic          [Cfg.num_banks-1:0]     stream_ready_o,
  // the banks' prefetch inputs (valid/ready)
  output logic          [Cfg.num_banks-1:0]     bank_pf_valid_o,
  output axl_pf_req_t   [Cfg.num_banks-1:0]     bank_pf_o,
  input  logic          [Cfg.num_banks-1:0]     bank_pf_ready_i,
  // internal requester link (unused without list contexts)
  output logic                                  req_valid_o,
  output logic          [AXL_BANK_IDX_W-1:0]    req_bank_o,
  output axl_req_t                              req_o,
  input  logic          [Cfg.num_banks-1:0]     req_credit_i,
  input  logic                                  wlb_rd_valid_i,
  input  logic          [AXL_WLB_IDX_W-1:0]     wlb_rd_slot_i,
  output axl_wline_t                            wlb_rdata_o,
  input  logic                                  rdata_valid_i,
  input  axl_rdata_t                            rdata_i,
  input  logic                                  wack_valid_i,
  input  axl_wack_t                             wack_i
);

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned NC = Cfg.num_lpf_ctx;

  `AXL_ELAB_CHECK(gen_chk_ctx, NC <= AXL_MAX_LPF_CTX, "axl_l2c_pf: list context count")

  if (NC != 0) begin : gen_lpf
    logic          [NB-1:0] list_valid;
    axl_pf_req_t   [NB-1:0] list_req;
    logic          [NB-1:0] list_ready;
    axl_lpf_stat_t [NC-1:0] stat;

    axl_list_pf #(
      .Cfg(Cfg)
    ) u_list_pf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      // registers
      .ctl_i          (lpf_ctl_i[NC-1:0]),
      .stat_o         (stat),
      // demand events
      .dem_evt_valid_i(dem_evt_valid_i),
      .dem_evt_i      (dem_evt_i),
      // prefetches to the merges
      .pf_valid_o     (list_valid),
      .pf_o           (list_req),
      .pf_ready_i     (list_ready),
      // internal requester
      .req_valid_o    (req_valid_o),
      .req_bank_o     (req_bank_o),
      .req_o          (req_o),
      .req_credit_i   (req_credit_i),
      .wlb_rd_valid_i (wlb_rd_valid_i),
      .wlb_rd_slot_i  (wlb_rd_slot_i),
      .wlb_rdata_o    (wlb_rdata_o),
      .rdata_valid_i  (rdata_valid_i),
      .rdata_i        (rdata_i),
      .wack_valid_i   (wack_valid_i),
      .wack_i         (wack_i)
    );

    always_comb begin : stat_out
      lpf_stat_o = '0;
      for (int c = 0; c < int'(NC); c++) begin
        lpf_stat_o[c] = stat[c];
      end
    end

    for (genvar b = 0; b < NB; b++) begin : gen_merge
      axl_pf_merge u_merge (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        // stream prefetcher
        .stream_valid_i(stream_valid_i[b]),
        .stream_i      (stream_i[b]),
        .stream_ready_o(stream_ready_o[b]),
        // list prefetcher
        .list_valid_i  (list_valid[b]),
        .list_i        (list_req[b]),
        .list_ready_o  (list_ready[b]),
        // bank
        .bank_valid_o  (bank_pf_valid_o[b]),
        .bank_o        (bank_pf_o[b]),
        .bank_ready_i  (bank_pf_ready_i[b])
      );
    end

    if (NC < AXL_MAX_LPF_CTX) begin : gen_unused_ctl
      logic unused_ctl;
      assign unused_ctl = ^lpf_ctl_i[AXL_MAX_LPF_CTX-1:NC];
    end
  end else begin : gen_no_lpf
    assign bank_pf_valid_o = stream_valid_i;
    assign bank_pf_o       = stream_i;
    assign stream_ready_o  = bank_pf_ready_i;
    assign lpf_stat_o      = '0;
    assign req_valid_o     = 1'b0;
    assign req_bank_o      = '0;
    assign req_o           = '0;
    assign wlb_rdata_o     = '0;

    logic unused_lpf;
    assign unused_lpf = ^{lpf_ctl_i, dem_evt_valid_i, dem_evt_i, req_credit_i, wlb_rd_valid_i,
                          wlb_rd_slot_i, rdata_valid_i, rdata_i, wack_valid_i, wack_i,
                          cfg_i};
  end

endmodule
