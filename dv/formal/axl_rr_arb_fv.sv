// -----------------------------------------------------------------------------------------------
// axl_rr_arb_fv -- formal harness of axl_rr_arb (SymbiYosys, make formal).
// Function : free requests and advances; the first cycle is in reset. Immediate assertions:
//            grant one-hot, only to a requester, present whenever there is a request, index
//            of the grant; no starvation: while a requester requests, fewer than N grants are
//            taken by the others before its own (the specification's round-robin order).
//            Strengthening invariants on the arbiter's mask (whitebox) make the proof
//            inductive: the mask is a run of ones from some position to the top, and a waiter
//            has seen at most as many grants as requesters lay between the pointer and it.
//            With FORMAL (make formal) the properties are immediate assertions under
//            assumptions; otherwise the same properties are concurrent assertions, run by the
//            unit testbench tb_axl_formal in Verilator.
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_rr_arb_fv
  import axl_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic [3:0]   req_i,
  input logic         advance_i
);

  localparam int unsigned N = 4;
  localparam int unsigned IdxW = axl_w(N);

  logic [N-1:0]    gnt;
  logic [IdxW-1:0] gnt_idx;
  logic            valid;

  axl_rr_arb #(
    .N(N)
  ) u_dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (valid)
  );

  // Taken grants of the others while requester i waits
  logic [N-1:0][2:0] waited_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req_i[i] || (advance_i && gnt[i])) waited_q[i] <= '0;
        else if (advance_i && valid) waited_q[i] <= waited_q[i] + 1'b1;
      end
    end
  end

  // Pointer: position of the lowest set mask bit (0 when the mask is empty or full).
  logic [IdxW:0] ptr;
  always_comb begin
    ptr = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (u_dut.mask_q[k]) ptr = (IdxW + 1)'(k);
    end
  end

`ifdef FORMAL
  // The first cycle is in reset.
  logic init_q = 1'b0;
  always_ff @(posedge clk_i) init_q <= 1'b1;
  always_comb begin
    if (!init_q) assume (!rst_ni);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      assert (valid == (req_i != '0));
      assert (valid == (gnt != '0));
      assert (!valid || gnt[gnt_idx]);
      for (int i = 0; i < N; i++) begin
        assert (waited_q[i] < 3'(N));
        // invariants: mask shape and the waiter's distance from the pointer
        assert (waited_q[i] + 3'((i - ptr) & (N - 1)) <= 3'(N - 1));
      end
      assert (u_dut.mask_q == '0 || u_dut.mask_q == ({N{1'b1}} << ptr));
    end
  end
`else
  `AXL_ASSERT(a_gnt_onehot, (gnt & (gnt - 1'b1)) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_req, (gnt & ~req_i) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_valid_req, valid == (req_i != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_valid_gnt, valid == (gnt != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_idx, !valid || gnt[gnt_idx], clk_i, rst_ni)
  for (genvar i = 0; i < N; i++) begin : g_wait
    `AXL_ASSERT(a_no_starve, waited_q[i] < 3'(N), clk_i, rst_ni)
    `AXL_ASSERT(a_wait_dist, waited_q[i] + 3'((i - ptr) & (N - 1)) <= 3'(N - 1), clk_i, rst_ni)
  end
  `AXL_ASSERT(a_mask_shape, u_dut.mask_q == '0 || u_dut.mask_q == ({N{1'b1}} << ptr), clk_i, rst_ni)
`endif

endmodule
