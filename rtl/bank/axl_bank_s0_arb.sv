// -----------------------------------------------------------------------------------------------
// axl_bank_s0_arb -- stage S0 arbiter of the bank pipeline.
// Function : fixed priority among the sources of bank operations: MSHR operations (FWD, FILL),
//            the replay queue, a write merge buffer drain slot (buffer full), maintenance,
//            demand requests, prefetches and scrubs; new demand passes the replay head when its
//            regulation class is higher. A source is eligible only when its
//            response slot can be reserved (read data queue for reads, FWD and returning
//            atomics, ack queue for writes and atomics; FILL needs none) and, for a new demand,
//            when the replay queue can take it should it replay. A starvation guard lifts the
//            prefetch and scrub sources above demand after they have waited GuardCycles.
//            Nothing is granted before the tag initialization walk is done.
// Latency  : combinational grant; the guard counters are registered.
// Handshake: a grant is the ready of its source (valid/ready) or its queue pop.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_s0_arb
  import axl_pkg::*;
#(
  parameter int unsigned GuardCycles = 16
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic init_done_i,
  // response slot and replay room availability
  input  logic rd_slot_i,        // a read data queue entry can be reserved
  input  logic ack_slot_i,       // an ack queue entry can be reserved
  input  logic replay_room_i,    // the replay queue can take one more new demand request
  input  logic dem_first_i,      // the demand head's regulation class is above the replay's
  // MSHR operations
  input  logic mshr_valid_i,
  input  logic mshr_fill_i,      // 1: FILL (no response slot), 0: FWD (needs a read slot)
  // replay queue head
  input  logic rq_valid_i,
  input  logic rq_need_rd_i,
  input  logic rq_need_ack_i,
  // write merge buffer drain slot
  input  logic drain_valid_i,
  // maintenance
  input  logic mnt_valid_i,
  // demand input queue head
  input  logic dem_valid_i,
  input  logic dem_need_rd_i,
  input  logic dem_need_ack_i,
  // prefetch and scrub
  input  logic pf_valid_i,
  input  logic scrub_valid_i,
  // grants, at most one
  output logic gnt_mshr_o,
  output logic gnt_rq_o,
  output logic gnt_drain_o,
  output logic gnt_mnt_o,
  output logic gnt_dem_o,
  output logic gnt_pf_o,
  output logic gnt_scrub_o
);

  localparam int unsigned GuardW = $clog2(GuardCycles + 1);
  localparam logic [GuardW-1:0] GuardMax = GuardW'(GuardCycles);

  logic              el_mshr;
  logic              el_rq;
  logic              el_dem;
  logic              pf_urgent;
  logic              scrub_urgent;
  logic [GuardW-1:0] pf_wait_q;
  logic [GuardW-1:0] pf_wait_d;
  logic [GuardW-1:0] scrub_wait_q;
  logic [GuardW-1:0] scrub_wait_d;
  logic              mnt_yield_q;   // maintenance was granted last cycle: demand goes first

  assign el_mshr = mshr_valid_i && (mshr_fill_i || rd_slot_i);
  assign el_rq   = rq_valid_i && (!rq_need_rd_i || rd_slot_i) && (!rq_need_ack_i || ack_slot_i);
  assign el_dem  = dem_valid_i && replay_room_i && (!dem_need_rd_i || rd_slot_i)
                 && (!dem_need_ack_i || ack_slot_i);
  assign pf_urgent    = (pf_wait_q == GuardMax);
  assign scrub_urgent = (scrub_wait_q == GuardMax);

  always_comb begin : grant
    gnt_mshr_o  = 1'b0;
    gnt_rq_o    = 1'b0;
    gnt_drain_o = 1'b0;
    gnt_mnt_o   = 1'b0;
    gnt_dem_o   = 1'b0;
    gnt_pf_o    = 1'b0;
    gnt_scrub_o = 1'b0;
    if (!init_done_i) begin
      // the initialization walk owns the tag array
    end else if (el_mshr) begin
      gnt_mshr_o = 1'b1;
    end else if (el_rq && !(dem_first_i && el_dem)) begin
      // a woken replay goes ahead of new demand, unless the demand head's partition is in a
      // higher regulation class (boosted under its minimum, or the replay's partition demoted)
      gnt_rq_o = 1'b1;
    end else if (drain_valid_i) begin
      gnt_drain_o = 1'b1;
    end else if (mnt_valid_i && !(mnt_yield_q && el_dem)) begin
      // a guaranteed share, not strict priority: after a grant it yields once to demand
      gnt_mnt_o = 1'b1;
    end else if (pf_valid_i && pf_urgent) begin
      gnt_pf_o = 1'b1;
    end else if (scrub_valid_i && scrub_urgent) begin
      gnt_scrub_o = 1'b1;
    end else if (el_dem) begin
      gnt_dem_o = 1'b1;
    end else if (pf_valid_i) begin
      gnt_pf_o = 1'b1;
    end else if (scrub_valid_i) begin
      gnt_scrub_o = 1'b1;
    end
  end

  // Waiting time of the low-priority sources, saturating; cleared by a grant.
  always_comb begin : guard_next
    pf_wait_d    = pf_wait_q;
    scrub_wait_d = scrub_wait_q;
    if (gnt_pf_o || !pf_valid_i) begin
      pf_wait_d = '0;
    end else if (!pf_urgent) begin
      pf_wait_d = pf_wait_q + 1'b1;
    end
    if (gnt_scrub_o || !scrub_valid_i) begin
      scrub_wait_d = '0;
    end else if (!scrub_urgent) begin
      scrub_wait_d = scrub_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : guard_regs
    if (!rst_ni) begin
      pf_wait_q    <= '0;
      scrub_wait_q <= '0;
      mnt_yield_q  <= 1'b0;
    end else begin
      pf_wait_q    <= pf_wait_d;
      scrub_wait_q <= scrub_wait_d;
      mnt_yield_q  <= gnt_mnt_o;
    end
  end

  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, {gnt_mshr_o, gnt_rq_o, gnt_drain_o, gnt_mnt_o, gnt_dem_o,
                                     gnt_pf_o, gnt_scrub_o}, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_mshr_req, gnt_mshr_o |-> mshr_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_rq_req, gnt_rq_o |-> rq_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_dem_req, gnt_dem_o |-> dem_valid_i && replay_room_i, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_pf_req, gnt_pf_o |-> pf_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_scrub_req, gnt_scrub_o |-> scrub_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_mnt_req, gnt_mnt_o |-> mnt_valid_i, clk_i, rst_ni)
  // Grants that must hold a reserved response slot, and any grant at all (assertion terms)
  logic gnt_needs_rd;
  logic gnt_needs_ack;
  logic gnt_any;
  assign gnt_needs_rd = (gnt_mshr_o && !mshr_fill_i) || (gnt_rq_o && rq_need_rd_i) ||
      (gnt_dem_o && dem_need_rd_i);
  assign gnt_needs_ack = (gnt_rq_o && rq_need_ack_i) || (gnt_dem_o && dem_need_ack_i);
  assign gnt_any = gnt_mshr_o || gnt_rq_o || gnt_drain_o || gnt_mnt_o || gnt_dem_o || gnt_pf_o ||
      gnt_scrub_o;

  `AXL_ASSERT(a_gnt_rd_slot, gnt_needs_rd |-> rd_slot_i, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_ack_slot, gnt_needs_ack |-> ack_slot_i, clk_i, rst_ni)
  `AXL_ASSERT(a_no_gnt_before_init, !init_done_i |-> !gnt_any, clk_i, rst_ni)

endmodule
