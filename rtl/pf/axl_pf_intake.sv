// -----------------------------------------------------------------------------------------------
// axl_pf_intake -- event intake of the stream prefetcher: one event queue per bank.
// Function : each bank's events enter its own queue of AXL_PF_EVQ_DEPTH entries. Each cycle the
//            head of one non-empty queue is taken, round-robin over the banks (the bank after
//            the one taken last first), into the intake register. An event that finds its queue
//            full is dropped and counted (the take of the same cycle makes no room for it); no
//            event is dropped while its queue has room. An event with the no-prefetch hint is
//            taken like any other (it holds a queue entry and moves the round-robin pointer) but
//            not passed on.
// Latency  : an event is in its queue the cycle after it arrives; taken at the earliest that
//            cycle, it is in the intake register (ev_valid_o) one cycle later. drop_o counts the
//            events dropped in this cycle (combinational from evt_valid_i and queue state).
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
  localparam int unsigned Depth = AXL_PF_EVQ_DEPTH;

  `AXL_ELAB_CHECK(gen_chk_banks, (NB >= 1) && (NB <= AXL_MAX_BANKS),
                  "axl_pf_intake: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 2, "axl_pf_intake: event queue below two entries")

  logic        [NB-1:0] q_empty;
  logic        [NB-1:0] q_valid;   // queue not empty
  logic        [NB-1:0] q_full;    // queue full
  axl_pf_evt_t [NB-1:0] q_head;
  logic        [NB-1:0] pop;
  logic        [NB-1:0] push;
  logic        [NB-1:0] drop;
  logic        [NB-1:0] gnt;       // one-hot; the index below is what selects
  logic [BankW-1:0]     gnt_idx;
  logic                 take;      // some queue has an event this cycle
  axl_pf_evt_t          ev_sel;
  logic                 ev_use;    // the taken event trains the streams
  logic [CntW-1:0]      n_drop;
  logic                 ev_valid_q;
  axl_pf_evt_t          ev_q;

  axl_rr_arb #(
    .N(NB)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (q_valid),
    .advance_i(take),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (take)
  );

  // Full is the registered fill level: a take in the same cycle does not make room.
  assign pop     = take ? gnt : '0;
  assign push    = evt_valid_i & ~q_full;
  assign drop    = evt_valid_i & q_full;
  assign q_valid = ~q_empty;

  for (genvar b = 0; b < NB; b++) begin : gen_queue
    logic [$clog2(AXL_PF_EVQ_DEPTH+1)-1:0] unused_count;

    axl_fifo #(
      .T    (axl_pf_evt_t),
      .Depth(Depth)
    ) u_evq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      // from the bank
      .push_i (push[b]),
      .data_i (evt_i[b]),
      .full_o (q_full[b]),
      // to the intake choice
      .pop_i  (pop[b]),
      .data_o (q_head[b]),
      .empty_o(q_empty[b]),
      .count_o(unused_count)
    );
  end

  assign ev_sel = q_head[gnt_idx];
  assign ev_use = take && (ev_sel.hint != AXL_HINT_NOPF);

  always_comb begin : drop_count
    n_drop = '0;
    for (int b = 0; b < NB; b++) begin
      n_drop = n_drop + CntW'(drop[b]);
    end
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

  `AXL_ASSERT(a_gnt_valid, take |-> q_valid[gnt_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_is_idx, take |-> (gnt == (NB'(1) << gnt_idx)), clk_i, rst_ni)
  `AXL_ASSERT(a_push_room, (push & q_full) == '0, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_evt_valid_known, evt_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_ev_known, ev_valid_q |-> !$isunknown(ev_q), clk_i, rst_ni)

endmodule
