// -----------------------------------------------------------------------------------------------
// axl_req_xbar_voq -- one virtual output queue of the request crossbar, head in a register.
// Function : FIFO of Depth commands: the head entry in its own register and the others in an
//            axl_fifo of Depth-1 entries behind it, so the arbiter and the bank's command see
//            the head straight from a flop, not through the FIFO's read multiplexer (the head
//            starts the crossbar's longest path, through QoS compare and grant to the bank). A
//            push into a queue whose head is free (empty, or popped in that cycle with nothing
//            behind it) goes to the head register; otherwise it goes behind.
// Latency  : a push is at the head the cycle after it (into an empty queue); a pop shows the
//            next entry the cycle after it.
// Handshake: push_i only while full_o is low (credits), pop_i only while empty_o is low.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_req_xbar_voq
  import axl_pkg::*;
#(
  parameter int unsigned Depth = 4
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // write side
  input  logic                       push_i,
  input  axl_req_t                   data_i,
  output logic                       full_o,
  // read side
  input  logic                       pop_i,
  output axl_req_t                   data_o,
  output logic                       empty_o,
  // fill level
  output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned TailDepth = Depth - 1;
  localparam int unsigned TailCntW = $clog2(TailDepth + 1);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 3, "axl_req_xbar_voq: Depth must be at least 3")

  logic                head_valid_q;
  axl_req_t            head_q;
  logic                head_free;     // the head register can take an entry at this edge
  logic                tail_push;
  logic                tail_pop;
  logic                tail_full;
  logic                tail_empty;
  axl_req_t            tail_head;
  logic [TailCntW-1:0] tail_count;
  logic                head_load;
  axl_req_t            head_next;

  assign head_free = !head_valid_q || pop_i;
  assign tail_pop  = head_free && !tail_empty;
  assign head_load = head_free && (!tail_empty || push_i);
  // Behind the head unless the head register takes the push itself.
  assign tail_push = push_i && !(head_free && tail_empty);
  assign head_next = tail_empty ? data_i : tail_head;

  axl_fifo #(
    .T    (axl_req_t),
    .Depth(TailDepth)
  ) u_tail (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (tail_push),
    .data_i (data_i),
    .full_o (tail_full),
    .pop_i  (tail_pop),
    .data_o (tail_head),
    .empty_o(tail_empty),
    .count_o(tail_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : head_ctrl
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge clk_i) begin : head_data
    if (head_load) begin
      head_q <= head_next;
    end
  end

  assign data_o  = head_q;
  assign empty_o = !head_valid_q;
  assign full_o  = head_valid_q && tail_full;
  assign count_o = ($clog2(Depth + 1))'(head_valid_q) + ($clog2(Depth + 1))'(tail_count);

  `AXL_ASSERT(a_no_push_full, push_i |-> !full_o, clk_i, rst_ni)
  `AXL_ASSERT(a_no_pop_empty, pop_i |-> !empty_o, clk_i, rst_ni)
  `AXL_ASSERT(a_tail_behind_head, !tail_empty |-> head_valid_q, clk_i, rst_ni)
  // The tail is never pushed and popped while full (credits keep a full queue from a push).
  `AXL_ASSERT(a_tail_push_room, tail_push |-> !tail_full, clk_i, rst_ni)

endmodule
