// -----------------------------------------------------------------------------------------------
// axl_cdc_hs_fv -- formal harness of axl_cdc_hs (SymbiYosys multiclock, make formal).
// Function : two free-running clocks of arbitrary relative phase and rate (SymbiYosys
//            multiclock), free source valid and destination ready; both resets applied
//            together in the first cycle. The word of each source transfer is its sequence
//            number (the cell never looks at the data). Immediate assertions: each destination
//            transfer carries the next sequence number (no loss, no duplicate, order kept); at
//            most one word is in flight; the source register is stable while the request is
//            high; the destination holds valid and data until taken. Invariants on the
//            handshake flops (whitebox: request, acknowledge and their synchronizers step like
//            a Johnson counter) make the proof inductive. With FORMAL (make formal) the
//            properties are immediate assertions under assumptions; otherwise the same
//            properties are concurrent assertions sampled at every edge of either clock (the
//            state changes only there), run by the unit testbench tb_axl_formal in Verilator.
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_cdc_hs_fv (
  input logic src_clk_i,
  input logic dst_clk_i,
  input logic rst_ni,
  input logic src_valid_i,
  input logic dst_ready_i
);

  typedef logic [3:0] word_t;

  logic  src_ready;
  logic  dst_valid;
  word_t dst_data;
  word_t src_seq_q;
  word_t dst_seq_q;

  axl_cdc_hs #(
    .Width($bits(word_t))
  ) u_dut (
    .src_clk_i  (src_clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready),
    .src_data_i (src_seq_q),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (rst_ni),
    .dst_valid_o(dst_valid),
    .dst_ready_i(dst_ready_i),
    .dst_data_o (dst_data)
  );

  logic  stall_q;
  word_t stall_data_q;
  always_ff @(posedge src_clk_i or negedge rst_ni) begin
    if (!rst_ni) src_seq_q <= '0;
    else if (src_valid_i && src_ready) src_seq_q <= src_seq_q + 1'b1;
  end
  always_ff @(posedge dst_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_seq_q <= '0;
      stall_q   <= 1'b0;
    end else begin
      if (dst_valid && dst_ready_i) dst_seq_q <= dst_seq_q + 1'b1;
      stall_q <= dst_valid && !dst_ready_i;
    end
  end
  always_ff @(posedge dst_clk_i) stall_data_q <= dst_data;

  word_t held;
  logic [1:0] rs;  // request synchronizer, destination side
  logic [1:0] as;  // acknowledge synchronizer, source side
  logic [5:0] ring;
  logic       johnson;
  assign held = src_seq_q - dst_seq_q;
  assign ring = {u_dut.req_q, rs[0], rs[1], u_dut.ack_q, as[0], as[1]};
  always_comb begin
    johnson = 1'b0;
    for (int k = 0; k <= 6; k++) begin
      if (ring == 6'(6'h3f << (6 - k)) || ring == 6'(6'h3f >> k)) johnson = 1'b1;
    end
  end
  assign rs   = u_dut.u_sync_req.sync_q;
  assign as   = u_dut.u_sync_ack.sync_q;

`ifdef FORMAL
  logic init_q = 1'b0;
  always_ff @(posedge src_clk_i) init_q <= 1'b1;
  always_comb begin
    if (!init_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni) begin
      assert (held <= 4'd1);
      if (dst_valid) assert (dst_data == dst_seq_q && held == 4'd1);
      if (stall_q) assert (dst_valid && dst_data == stall_data_q);
      // invariants: request, its synchronizer, acknowledge and its synchronizer step like a
      // six-bit Johnson counter (ones fill in from the request, then zeros); a word is in
      // flight exactly from the request until the acknowledge, held in the source register
      assert (johnson);
      assert ((held == 4'd1) == (u_dut.req_q && !u_dut.ack_q));
      if (held == 4'd1) assert (u_dut.data_q == dst_seq_q);
    end
  end
`else
  `AXL_ASSERT(a_held_range_src, held <= 4'd1, src_clk_i, rst_ni)
  `AXL_ASSERT(a_dst_word_src, dst_valid |-> dst_data == dst_seq_q && held == 4'd1, src_clk_i,
              rst_ni)
  `AXL_ASSERT(a_dst_stall_src, stall_q |-> dst_valid && dst_data == stall_data_q, src_clk_i, rst_ni)
  `AXL_ASSERT(a_johnson_src, johnson, src_clk_i, rst_ni)
  `AXL_ASSERT(a_in_flight_src, (held == 4'd1) == (u_dut.req_q && !u_dut.ack_q), src_clk_i, rst_ni)
  `AXL_ASSERT(a_src_word_src, held == 4'd1 |-> u_dut.data_q == dst_seq_q, src_clk_i, rst_ni)
  `AXL_ASSERT(a_held_range_dst, held <= 4'd1, dst_clk_i, rst_ni)
  `AXL_ASSERT(a_dst_word_dst, dst_valid |-> dst_data == dst_seq_q && held == 4'd1, dst_clk_i,
              rst_ni)
  `AXL_ASSERT(a_dst_stall_dst, stall_q |-> dst_valid && dst_data == stall_data_q, dst_clk_i, rst_ni)
  `AXL_ASSERT(a_johnson_dst, johnson, dst_clk_i, rst_ni)
  `AXL_ASSERT(a_in_flight_dst, (held == 4'd1) == (u_dut.req_q && !u_dut.ack_q), dst_clk_i, rst_ni)
  `AXL_ASSERT(a_src_word_dst, held == 4'd1 |-> u_dut.data_q == dst_seq_q, dst_clk_i, rst_ni)
`endif

endmodule
