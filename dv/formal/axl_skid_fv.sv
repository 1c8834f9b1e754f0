// -----------------------------------------------------------------------------------------------
// axl_skid_fv -- formal harness of axl_skid (SymbiYosys, make formal).
// Function : free valid and ready; the first cycle is in reset. The input word of each transfer
//            is its sequence number (the cell never looks at the data, so tagging the words is
//            enough to show what happens to any data). Immediate assertions: each output
//            transfer carries the next sequence number (no loss, no duplicate, order kept); at
//            most two words are held; a stalled output keeps valid and data; in_ready_o is
//            high whenever fewer than two words are held. Invariants on the registers (whitebox)
//            make the proof inductive. With FORMAL (make formal) the properties are
//            immediate assertions under assumptions; otherwise the same properties are
//            concurrent assertions, run by the unit testbench tb_axl_formal in Verilator.
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_skid_fv (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  input logic out_ready_i
);

  typedef logic [3:0] word_t;

  logic  in_ready;
  logic  out_valid;
  word_t out_data;
  word_t in_seq_q;   // sequence number of the next input transfer
  word_t out_seq_q;  // sequence number expected at the next output transfer

  axl_skid #(
    .T(word_t)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_seq_q),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data)
  );

  logic  stall_q;       // the output was valid and not taken in the previous cycle
  word_t stall_data_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
      stall_q   <= 1'b0;
    end else begin
      if (in_valid_i && in_ready) in_seq_q <= in_seq_q + 1'b1;
      if (out_valid && out_ready_i) out_seq_q <= out_seq_q + 1'b1;
      stall_q <= out_valid && !out_ready_i;
    end
  end
  always_ff @(posedge clk_i) stall_data_q <= out_data;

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
      if (out_valid) assert (out_data == out_seq_q);
      assert (held <= 4'd2);
      assert (out_valid == (held != '0));
      assert (in_ready == (held != 4'd2));
      if (stall_q) assert (out_valid && out_data == stall_data_q);
      // invariants: the skid word is the one after the output word
      assert (!u_dut.skid_valid_q || u_dut.out_valid_q);
      assert (held == 4'(u_dut.out_valid_q) + 4'(u_dut.skid_valid_q));
      if (u_dut.skid_valid_q) assert (u_dut.skid_data_q == out_seq_q + 1'b1);
    end
  end
`else
  `AXL_ASSERT(a_order, out_valid |-> out_data == out_seq_q, clk_i, rst_ni)
  `AXL_ASSERT(a_held_range, held <= 4'd2, clk_i, rst_ni)
  `AXL_ASSERT(a_valid, out_valid == (held != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_ready, in_ready == (held != 4'd2), clk_i, rst_ni)
  `AXL_ASSERT(a_stall, stall_q |-> out_valid && out_data == stall_data_q, clk_i, rst_ni)
  `AXL_ASSERT(a_skid_behind, !u_dut.skid_valid_q || u_dut.out_valid_q, clk_i, rst_ni)
  `AXL_ASSERT(a_held_regs, held == 4'(u_dut.out_valid_q) + 4'(u_dut.skid_valid_q), clk_i, rst_ni)
  `AXL_ASSERT(a_skid_next, u_dut.skid_valid_q |-> u_dut.skid_data_q == out_seq_q + 1'b1, clk_i,
              rst_ni)
`endif

endmodule
