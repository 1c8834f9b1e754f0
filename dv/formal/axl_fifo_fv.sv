// -----------------------------------------------------------------------------------------------
// axl_fifo_fv -- formal harness of axl_fifo (SymbiYosys, make formal).
// Function : free pushes and pops, also illegal ones (a push while full, a pop while empty,
//            which the cell drops); the first cycle is in reset. The word of each accepted
//            push is its sequence number (the FIFO never looks at the data). Immediate
//            assertions: no overflow or underflow (count within 0 to Depth, full and empty
//            flags from the count), the head is the oldest word not popped (order kept, no
//            loss, no duplicate), count_o equals accepted pushes minus accepted pops.
//            Invariants on the ring (whitebox) make the proof inductive. Depth 3 exercises a
//            ring that is not a power of two. With FORMAL (make formal) the properties are
//            immediate assertions under assumptions; otherwise the same properties are
//            concurrent assertions, run by the unit testbench tb_axl_formal in Verilator.
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_fifo_fv (
  input logic clk_i,
  input logic rst_ni,
  input logic push_i,
  input logic pop_i
);

  localparam int unsigned Depth = 3;
  localparam int unsigned CntW = $clog2(Depth + 1);
  typedef logic [3:0] word_t;

  logic            full;
  logic            empty;
  word_t           head;
  logic [CntW-1:0] count;
  word_t           in_seq_q;
  word_t           out_seq_q;

  axl_fifo #(
    .T    (word_t),
    .Depth(Depth)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (in_seq_q),
    .full_o (full),
    .pop_i  (pop_i),
    .data_o (head),
    .empty_o(empty),
    .count_o(count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      if (push_i && !full) in_seq_q <= in_seq_q + 1'b1;
      if (pop_i && !empty) out_seq_q <= out_seq_q + 1'b1;
    end
  end

  word_t held;
  assign held = in_seq_q - out_seq_q;

`ifdef FORMAL
  logic init_q = 1'b0;
  always_ff @(posedge clk_i) init_q <= 1'b1;
  always_comb begin
    if (!init_q) assume (!rst_ni);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (held <= 4'(Depth));
      assert (4'(count) == held);
      assert (full == (held == 4'(Depth)));
      assert (empty == (held == '0));
      if (!empty) assert (head == out_seq_q);
      // invariants: the ring holds the words in order from the read pointer
      assert (u_dut.rd_ptr_q < 2'(Depth) && u_dut.wr_ptr_q < 2'(Depth));
      assert (3'(u_dut.wr_ptr_q) == ((3'(u_dut.rd_ptr_q) + 3'(count)) % 3'(Depth)));
      for (int i = 0; i < Depth; i++) begin
        if (4'(i) < held) assert (u_dut.mem_q[(u_dut.rd_ptr_q+i)%Depth] == out_seq_q + 4'(i));
      end
    end
  end
`else
  `AXL_ASSERT(a_held_range, held <= 4'(Depth), clk_i, rst_ni)
  `AXL_ASSERT(a_count, 4'(count) == held, clk_i, rst_ni)
  `AXL_ASSERT(a_full, full == (held == 4'(Depth)), clk_i, rst_ni)
  `AXL_ASSERT(a_empty, empty == (held == '0), clk_i, rst_ni)
  `AXL_ASSERT(a_head_oldest, !empty |-> head == out_seq_q, clk_i, rst_ni)
  `AXL_ASSERT(a_ptr_range, u_dut.rd_ptr_q < 2'(Depth) && u_dut.wr_ptr_q < 2'(Depth), clk_i, rst_ni)
  `AXL_ASSERT(a_ptr_dist, 3'(u_dut.wr_ptr_q) == ((3'(u_dut.rd_ptr_q) + 3'(count)) % 3'(Depth)),
              clk_i, rst_ni)
  for (genvar i = 0; i < Depth; i++) begin : g_ring
    `AXL_ASSERT(a_ring_order,
                4'(i) < held |-> u_dut.mem_q[(u_dut.rd_ptr_q+i)%Depth] == out_seq_q + 4'(i), clk_i,
                rst_ni)
  end
`endif

endmodule
