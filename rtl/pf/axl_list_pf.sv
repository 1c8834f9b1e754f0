// -----------------------------------------------------------------------------------------------
// axl_list_pf -- list prefetcher: records and replays sequences of demand-miss line addresses.
// Function : Cfg.num_lpf_ctx list contexts (axl_list_pf_ctx) take the banks' demand events;
//            their list reads and writes go through the internal requester (axl_list_pf_req)
//            at crossbar index axl_lpf_req_idx(Cfg); their prefetches go through one issue
//            queue per bank (axl_list_pf_issue) to the banks' prefetch merges. Behaviour,
//            registers and timing: the specification's List prefetcher chapter.
// Latency  : demand event to window update two edges; window update to issue queue one edge.
// Handshake: demand events valid pulses, never back-pressured; prefetches valid/ready, held
//            until ready; the requester link credited as a port front end's.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_list_pf
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
#(
  parameter axl_cfg_t    Cfg    = AXL_CFG_GATEWAY,
  localparam int unsigned NumCtx = Cfg.num_lpf_ctx
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  axl_reg_cfg_t                           cfg_i,          // hash masks
  // register group
  input  axl_lpf_ctl_t  [NumCtx-1:0]             ctl_i,
  output axl_lpf_stat_t [NumCtx-1:0]             stat_o,
  // demand events of the banks
  input  logic          [Cfg.num_banks-1:0]      dem_evt_valid_i,
  input  axl_dem_evt_t  [Cfg.num_banks-1:0]      dem_evt_i,
  // prefetches to the banks' prefetch merges (valid/ready)
  output logic          [Cfg.num_banks-1:0]      pf_valid_o,
  output axl_pf_req_t   [Cfg.num_banks-1:0]      pf_o,
  input  logic          [Cfg.num_banks-1:0]      pf_ready_i,
  // internal requester: request crossbar (credited) and write line buffer read port
  output logic                                   req_valid_o,
  output logic          [AXL_BANK_IDX_W-1:0]     req_bank_o,
  output axl_req_t                               req_o,
  input  logic          [Cfg.num_banks-1:0]      req_credit_i,
  input  logic                                   wlb_rd_valid_i,
  input  logic          [AXL_WLB_IDX_W-1:0]      wlb_rd_slot_i,
  output axl_wline_t                             wlb_rdata_o,
  // internal requester: response crossbar (always accepted)
  input  logic                                   rdata_valid_i,
  input  axl_rdata_t                             rdata_i,
  input  logic                                   wack_valid_i,
  input  axl_wack_t                              wack_i
);

  `AXL_ELAB_CHECK(gen_chk_ctx, (NumCtx >= 1) && (NumCtx <= AXL_MAX_LPF_CTX),
                  "axl_list_pf: list context count out of range (0 elaborates no unit)")
  `AXL_ELAB_CHECK(gen_chk_banks, (Cfg.num_banks >= 1) && (Cfg.num_banks <= AXL_MAX_BANKS),
                  "axl_list_pf: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_idx_w, AXL_LPF_CTX_IDX_W >= axl_w(AXL_MAX_LPF_CTX),
                  "axl_list_pf: context index too narrow")

  // Context links
  logic [NumCtx-1:0]                          ctx_pf_valid;
  logic [NumCtx-1:0][AXL_LA_W-1:0]            ctx_pf_la;
  logic [NumCtx-1:0]                          ctx_pf_ready;
  logic [NumCtx-1:0]                          ctx_lpf_valid;
  logic [NumCtx-1:0][AXL_LA_W-1:0]            ctx_lpf_la;
  logic [NumCtx-1:0]                          ctx_lpf_ready;
  logic [NumCtx-1:0]                          ctx_rd_valid;
  logic [NumCtx-1:0][AXL_LA_W-1:0]            ctx_rd_la;
  logic [NumCtx-1:0]                          ctx_rd_half;
  logic [NumCtx-1:0]                          ctx_rd_ready;
  logic [NumCtx-1:0][1:0]                     ctx_wr_valid;
  logic [NumCtx-1:0][1:0][AXL_LA_W-1:0]       ctx_wr_la;
  logic [NumCtx-1:0][1:0]                     ctx_wr_issue;
  logic [NumCtx-1:0][1:0]                     ctx_wr_free;
  logic [NumCtx-1:0][1:0][AXL_LINE_W-1:0]     ctx_wr_line;
  logic [NumCtx-1:0]                          ctx_wr_err;
  logic [NumCtx-1:0]                          ctx_wr_busy;
  logic [NumCtx-1:0]                          ctx_rdata_valid;
  logic                                       rdata_half;
  logic                                       rdata_line_half;
  axl_resp_e                                  rdata_resp;
  logic [AXL_HALF_W-1:0]                      rdata;
  logic [NumCtx-1:0][AXL_PART_W-1:0]          ctx_part;
  logic [NumCtx-1:0][AXL_LPF_EVT_CNT_W-1:0]   issue_cnt;
  logic [2*NumCtx-1:0]                        src_valid;
  logic [2*NumCtx-1:0][AXL_LA_W-1:0]          src_la;
  logic [2*NumCtx-1:0]                        src_ready;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    assign ctx_part[c] = ctl_i[c].part;

    axl_list_pf_ctx #(
      .Cfg(Cfg)
    ) u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      // registers
      .ctl_i            (ctl_i[c]),
      .stat_o           (stat_o[c]),
      .issue_cnt_i      (issue_cnt[c]),
      // demand events
      .evt_valid_i      (dem_evt_valid_i),
      .evt_i            (dem_evt_i),
      // prefetches
      .pf_valid_o       (ctx_pf_valid[c]),
      .pf_la_o          (ctx_pf_la[c]),
      .pf_ready_i       (ctx_pf_ready[c]),
      .lpf_valid_o      (ctx_lpf_valid[c]),
      .lpf_la_o         (ctx_lpf_la[c]),
      .lpf_ready_i      (ctx_lpf_ready[c]),
      // list reads
      .rd_valid_o       (ctx_rd_valid[c]),
      .rd_la_o          (ctx_rd_la[c]),
      .rd_half_o        (ctx_rd_half[c]),
      .rd_ready_i       (ctx_rd_ready[c]),
      .rdata_valid_i    (ctx_rdata_valid[c]),
      .rdata_half_i     (rdata_half),
      .rdata_line_half_i(rdata_line_half),
      .rdata_resp_i     (rdata_resp),
      .rdata_i          (rdata),
      // list writes
      .wr_valid_o       (ctx_wr_valid[c]),
      .wr_la_o          (ctx_wr_la[c]),
      .wr_issue_i       (ctx_wr_issue[c]),
      .wr_free_i        (ctx_wr_free[c]),
      .wr_line_o        (ctx_wr_line[c]),
      .wr_err_i         (ctx_wr_err[c]),
      .wr_busy_i        (ctx_wr_busy[c])
    );

    assign src_valid[2*c]     = ctx_pf_valid[c];
    assign src_la[2*c]        = ctx_pf_la[c];
    assign src_valid[2*c+1]   = ctx_lpf_valid[c];
    assign src_la[2*c+1]      = ctx_lpf_la[c];
    assign ctx_pf_ready[c]    = src_ready[2*c];
    assign ctx_lpf_ready[c]   = src_ready[2*c+1];
  end

  axl_list_pf_issue #(
    .Cfg(Cfg)
  ) u_issue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .hash_mask_i(cfg_i.hash_mask),
    .bank_drop_i(cfg_i.bank_drop),
    // sources
    .src_valid_i(src_valid),
    .src_la_i   (src_la),
    .src_ready_o(src_ready),
    .ctx_part_i (ctx_part),
    // to the merges
    .pf_valid_o (pf_valid_o),
    .pf_o       (pf_o),
    .pf_ready_i (pf_ready_i),
    .issue_cnt_o(issue_cnt)
  );

  axl_list_pf_req #(
    .Cfg(Cfg)
  ) u_req (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .hash_mask_i      (cfg_i.hash_mask),
    .bank_drop_i      (cfg_i.bank_drop),
    // contexts
    .ctx_part_i       (ctx_part),
    .rd_valid_i       (ctx_rd_valid),
    .rd_la_i          (ctx_rd_la),
    .rd_half_i        (ctx_rd_half),
    .rd_ready_o       (ctx_rd_ready),
    .wr_valid_i       (ctx_wr_valid),
    .wr_la_i          (ctx_wr_la),
    .wr_issue_o       (ctx_wr_issue),
    .wr_free_o        (ctx_wr_free),
    .wr_line_i        (ctx_wr_line),
    .rdata_valid_o    (ctx_rdata_valid),
    .rdata_half_o     (rdata_half),
    .rdata_line_half_o(rdata_line_half),
    .rdata_resp_o     (rdata_resp),
    .rdata_o          (rdata),
    .wr_err_o         (ctx_wr_err),
    .wr_busy_o        (ctx_wr_busy),
    // crossbars
    .req_valid_o      (req_valid_o),
    .req_bank_o       (req_bank_o),
    .req_o            (req_o),
    .req_credit_i     (req_credit_i),
    .wlb_rd_valid_i   (wlb_rd_valid_i),
    .wlb_rd_slot_i    (wlb_rd_slot_i),
    .wlb_rdata_o      (wlb_rdata_o),
    .rdata_valid_i    (rdata_valid_i),
    .rdata_i          (rdata_i),
    .wack_valid_i     (wack_valid_i),
    .wack_i           (wack_i)
  );

  // Only the hash masks of the configuration are used here.
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

endmodule
