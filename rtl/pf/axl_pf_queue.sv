// -----------------------------------------------------------------------------------------------
// axl_pf_queue -- prefetch request queue toward one bank (two entries).
// Function : a head register, presented to the bank, and a tail register behind it. flush_i
//            discards the tail; the head is already presented and, as the handshake requires,
//            stays until the bank takes it.
// Latency  : a push into an empty queue is presented the next cycle; the tail moves to the head
//            the cycle after the head is taken.
// Handshake: push_i only while full_o is low (full_o is registered, it does not look at this
//            cycle's pop); valid_o and data_o are held until ready_i.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_pf_queue
  import axl_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // from the issue stage
  input  logic        push_i,
  input  axl_pf_req_t data_i,
  output logic        full_o,
  input  logic        flush_i,  // drop the entry not yet presented
  // to the bank's S0 (valid/ready)
  output logic        valid_o,
  output axl_pf_req_t data_o,
  input  logic        ready_i
);

  `AXL_ELAB_CHECK(gen_chk_depth, AXL_PF_QUEUE_DEPTH == 2, "axl_pf_queue: built for two entries")

  logic        head_valid_q;
  logic        head_valid_d;
  axl_pf_req_t head_q;
  logic        tail_valid_q;
  logic        tail_valid_d;
  axl_pf_req_t tail_q;
  logic        pop;
  logic        tail_keep;     // the tail survives this cycle's flush
  logic        head_load;
  logic        head_from_tail;
  logic        tail_load;

  assign pop       = head_valid_q && ready_i;
  assign tail_keep = tail_valid_q && !flush_i;

  always_comb begin : ctrl_next
    head_valid_d   = head_valid_q;
    tail_valid_d   = tail_keep;
    head_load      = 1'b0;
    head_from_tail = 1'b0;
    tail_load      = 1'b0;
    if (!head_valid_q || pop) begin
      // The head is free: the tail (older) moves up first, else a push lands in the head.
      head_from_tail = tail_keep;
      head_load      = tail_keep || push_i;
      head_valid_d   = tail_keep || push_i;
      tail_valid_d   = tail_keep && push_i;
      tail_load      = tail_keep && push_i;
    end else if (push_i) begin
      tail_valid_d = 1'b1;
      tail_load    = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_d;
      tail_valid_q <= tail_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (head_load) begin
      head_q <= head_from_tail ? tail_q : data_i;
    end
    if (tail_load) begin
      tail_q <= data_i;
    end
  end

  assign full_o  = head_valid_q && tail_valid_q;
  assign valid_o = head_valid_q;
  assign data_o  = head_q;

  `AXL_ASSERT(a_no_push_full, push_i |-> !full_o, clk_i, rst_ni)
  `AXL_ASSERT(a_tail_behind_head, tail_valid_q |-> head_valid_q, clk_i, rst_ni)
  `AXL_ASSERT(a_head_held, valid_o && !ready_i |=> valid_o && $stable(data_o), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {push_i, flush_i, ready_i}, clk_i, rst_ni)

endmodule
