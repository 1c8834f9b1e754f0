// -----------------------------------------------------------------------------------------------
// axl_pf_intake -- event intake of the stream prefetcher.
// Function : takes at most one bank event a cycle, chosen round-robin among the banks with a
//            valid event; the others of that cycle are dropped and their number is reported.
//            An event with the no-prefetch hint is taken (it moves the round-robin pointer) but
//            not passed on. The taken event is registered, so that the stream match runs on
//            registered inputs.
// Latency  : one cycle from evt_valid_i to ev_valid_o; drop_o counts the events of this cycle
//            (combinational from evt_valid_i, a popcount of at most four bits).
// Handshake: none. Events are one-cycle pulses that are never back-pressured; ev_valid_o is a
//            one-cycle pulse per taken event.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_pf_intake
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB = Cfg.num_banks
) (
  input  logic clk_i,
  input  logic rst_ni,
  // events from the banks
  input  logic        [NB-1:0] evt_valid_i,
  input  axl_pf_evt_t [NB-1:0] evt_i,
  // taken event (registered)
  output logic                 ev_valid_o,
  output axl_pf_evt_t          ev_o,
  // events dropped this cycle
  output logic [AXL_BANK_IDX_W:0] drop_o
);

  localparam int unsigned BankW = axl_w(NB);
  localparam int unsigned CntW = AXL_BANK_IDX_W + 1;

  `AXL_ELAB_CHECK(gen_chk_banks, (NB >= 1) && (NB <= AXL_MAX_BANKS),
                  "axl_pf_intake: bank count out of range")

  logic [NB-1:0]    gnt;       // one-hot; the index below is what selects
  logic [BankW-1:0] gnt_idx;
  logic             take;      // some bank has an event this cycle
  axl_pf_evt_t      ev_sel;
  logic             ev_use;    // the taken event trains the streams
  logic [CntW-1:0]  n_valid;   // events offered this cycle
  logic [CntW-1:0]  n_drop;    // events offered but not taken
  logic             ev_valid_q;
  axl_pf_evt_t      ev_q;

  axl_rr_arb #(
    .N(NB)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (evt_valid_i),
    .advance_i(take),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (take)
  );

  assign ev_sel = evt_i[gnt_idx];
  assign ev_use = take && (ev_sel.hint != AXL_HINT_NOPF);

  always_comb begin : drop_count
    n_valid = '0;
    for (int b = 0; b < NB; b++) begin
      n_valid = n_valid + CntW'(evt_valid_i[b]);
    end
    n_drop = take ? n_valid - 1'b1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= ev_use;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (ev_use) begin
      ev_q <= ev_sel;
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o       = ev_q;
  assign drop_o     = n_drop;

  `AXL_ASSERT(a_gnt_valid, take |-> evt_valid_i[gnt_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_is_idx, take |-> (gnt == (NB'(1) << gnt_idx)), clk_i, rst_ni)
  `AXL_ASSERT(a_drop_range, n_drop < CntW'(NB), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_evt_valid_known, evt_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_ev_known, ev_valid_q |-> !$isunknown(ev_q), clk_i, rst_ni)

endmodule
