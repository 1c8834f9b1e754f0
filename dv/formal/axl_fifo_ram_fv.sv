// -----------------------------------------------------------------------------------------------
// axl_fifo_ram_fv -- formal harness of axl_fifo_ram (SymbiYosys, make formal).
// Function : free pushes and pops, also illegal ones (dropped by the cell); the first cycle is
//            in reset. The word of each accepted push is its sequence number (the FIFO never
//            looks at the data). Immediate assertions: no overflow or underflow, the head is
//            the oldest word not popped (order kept, no loss, no duplicate), count_o equals
//            accepted pushes minus accepted pops, empty_o from the count. Invariants on the
//            RAM ring, the read in flight and the output stage (whitebox) make the proof
//            inductive. Depth 4, the smallest legal depth, with the flop-based RAM. With
//            FORMAL (make formal) the properties are immediate assertions under assumptions;
//            otherwise the same properties are concurrent assertions, run by the unit
//            testbench tb_axl_formal in Verilator.
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_fifo_ram_fv (
  input logic clk_i,
  input logic rst_ni,
  input logic push_i,
  input logic pop_i
);

  localparam int unsigned Width = 4;
  localparam int unsigned Depth = 4;
  localparam int unsigned CntW = $clog2(Depth + 1);
  typedef logic [Width-1:0] word_t;

  logic            full;
  logic            empty;
  word_t           head;
  logic [CntW-1:0] count;
  word_t           in_seq_q;
  word_t           out_seq_q;

  axl_fifo_ram #(
    .Width(Width),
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
  word_t stage_n;  // words in the output stage
  word_t ram_first;  // sequence number of the oldest word in the RAM
  assign held      = in_seq_q - out_seq_q;
  assign stage_n   = word_t'(u_dut.stage_cnt_q);
  assign ram_first = out_seq_q + stage_n + word_t'(u_dut.rd_pend_q);

`ifdef FORMAL
  logic init_q = 1'b0;
  always_ff @(posedge clk_i) init_q <= 1'b1;
  always_comb begin
    if (!init_q) assume (!rst_ni);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (held <= word_t'(Depth));
      assert (word_t'(count) == held);
      assert (full == (held == word_t'(Depth)));
      assert (empty == (held == '0));
      if (!empty) assert (head == out_seq_q);
      // invariants: stage, read in flight and RAM ring hold the words in order
      assert (held == stage_n + word_t'(u_dut.rd_pend_q) + word_t'(u_dut.ram_cnt_q));
      assert (stage_n + word_t'(u_dut.rd_pend_q) <= 4'd2);
      assert (u_dut.ram_cnt_q == '0 || stage_n + word_t'(u_dut.rd_pend_q) == 4'd2);
      assert (!u_dut.rd_pend_q || stage_n < 4'd2);
      if (stage_n == 4'd2) assert (u_dut.stage1_q == out_seq_q + 1'b1);
      if (u_dut.rd_pend_q) begin
        assert (u_dut.ram_rdata == out_seq_q + stage_n);
      end
      assert (2'(u_dut.ram_wptr_q - u_dut.ram_rptr_q) == 2'(u_dut.ram_cnt_q));
      for (int i = 0; i < Depth; i++) begin
        if (4'(i) < 4'(u_dut.ram_cnt_q)) begin
          assert (u_dut.u_ram.g_flops.g_col[0].mem_q[2'(u_dut.ram_rptr_q+i)] == ram_first + 4'(i));
        end
      end
    end
  end
`else
  `AXL_ASSERT(a_held_range, held <= word_t'(Depth), clk_i, rst_ni)
  `AXL_ASSERT(a_count, word_t'(count) == held, clk_i, rst_ni)
  `AXL_ASSERT(a_full, full == (held == word_t'(Depth)), clk_i, rst_ni)
  `AXL_ASSERT(a_empty, empty == (held == '0), clk_i, rst_ni)
  `AXL_ASSERT(a_head_oldest, !empty |-> head == out_seq_q, clk_i, rst_ni)
  `AXL_ASSERT(a_held_parts, held == stage_n + word_t'(u_dut.rd_pend_q) + word_t'(u_dut.ram_cnt_q),
              clk_i, rst_ni)
  `AXL_ASSERT(a_stage_range, stage_n + word_t'(u_dut.rd_pend_q) <= 4'd2, clk_i, rst_ni)
  `AXL_ASSERT(a_stage_first, u_dut.ram_cnt_q == '0 || stage_n + word_t'(u_dut.rd_pend_q) == 4'd2,
              clk_i, rst_ni)
  `AXL_ASSERT(a_pend_room, !u_dut.rd_pend_q || stage_n < 4'd2, clk_i, rst_ni)
  `AXL_ASSERT(a_stage1, stage_n == 4'd2 |-> u_dut.stage1_q == out_seq_q + 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_pend_word, u_dut.rd_pend_q |-> u_dut.ram_rdata == out_seq_q + stage_n, clk_i,
              rst_ni)
  `AXL_ASSERT(a_ram_ptrs, 2'(u_dut.ram_wptr_q - u_dut.ram_rptr_q) == 2'(u_dut.ram_cnt_q), clk_i,
              rst_ni)
  for (genvar i = 0; i < Depth; i++) begin : g_ring
    `AXL_ASSERT(a_ram_order,
                4'(i) < 4'(u_dut.ram_cnt_q) |->
                u_dut.u_ram.g_flops.g_col[0].mem_q[2'(u_dut.ram_rptr_q+i)] == ram_first + 4'(i),
                clk_i, rst_ni)
  end
`endif

endmodule
