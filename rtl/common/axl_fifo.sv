// -----------------------------------------------------------------------------------------------
// axl_fifo -- flop-based synchronous FIFO of Depth entries of type T.
// Function : circular buffer with read and write pointers and a fill counter; data_o is the head
//            entry, valid whenever empty_o is low.
// Latency  : a push is visible at data_o the cycle after it (also into an empty FIFO); a pop
//            shows the next entry the cycle after it. Push and pop in one cycle are allowed
//            unless the FIFO is full (push) or empty (pop).
// Handshake: push_i only while full_o is low, pop_i only while empty_o is low, even when the
//            other operation happens in the same cycle; illegal operations are ignored and
//            flagged by assertions. count_o is the registered fill level (0 to Depth).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_fifo
  import axl_pkg::*;
#(
  parameter type         T     = logic,
  parameter int unsigned Depth = 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // write side
  input  logic                       push_i,
  input  T                           data_i,
  output logic                       full_o,
  // read side
  input  logic                       pop_i,
  output T                           data_o,
  output logic                       empty_o,
  // fill level
  output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = axl_w(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(Depth);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 1, "axl_fifo: Depth must be at least 1")

  T                mem_q [Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;
  logic            push_ok;
  logic            pop_ok;

  assign full_o  = (count_q == FullCnt);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = mem_q[rd_ptr_q];

  // An illegal push (full) or pop (empty) is dropped so that the state stays consistent.
  assign push_ok = push_i && !full_o;
  assign pop_ok  = pop_i && !empty_o;

  always_comb begin : ptr_next
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    if (push_ok) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop_ok) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_comb begin : count_next
    count_d = count_q;
    if (push_ok && !pop_ok) begin
      count_d = count_q + 1'b1;
    end else if (pop_ok && !push_ok) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (push_ok) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  `AXL_ASSERT(a_no_push_full, push_i |-> !full_o, clk_i, rst_ni)
  `AXL_ASSERT(a_no_pop_empty, pop_i |-> !empty_o, clk_i, rst_ni)
  // The range check only exists where the counter can encode values above Depth.
  if (((1 << CntW) - 1) > Depth) begin : g_count_range
    `AXL_ASSERT(a_count_range, count_q <= FullCnt, clk_i, rst_ni)
  end
  `AXL_ASSERT(a_flags, (full_o == (count_q == FullCnt)) && (empty_o == (count_q == '0)), clk_i,
              rst_ni)
  // count_o is accepted pushes minus accepted pops: each moves it by one.
  `AXL_ASSERT(a_count_push, push_ok && !pop_ok |=> count_q == $past(count_q) + 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_count_pop, pop_ok && !push_ok |=> count_q == $past(count_q) - 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_count_keep, push_ok == pop_ok |=> count_q == $past(count_q), clk_i, rst_ni)
  // Order: the head changes only with a pop, and a push into an empty FIFO is the next head.
  `AXL_ASSERT(a_head_held, !empty_o && !pop_i |=> data_o == $past(data_o), clk_i, rst_ni)
  `AXL_ASSERT(a_head_first, push_ok && empty_o |=> data_o == $past(data_i), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i}, clk_i, rst_ni)

endmodule
