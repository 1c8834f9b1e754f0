// -----------------------------------------------------------------------------------------------
// axl_rr_arb -- round-robin arbiter over N requesters.
// Function : grants the first requester at or after the one following the last taken grant,
//            wrapping around. The grant is combinational from req_i and the registered
//            priority mask; the mask moves past the granted requester only with advance_i.
// Latency  : grant combinational; priority update at the edge after advance_i.
// Handshake: valid_o = any request. advance_i means the current grant was taken this cycle;
//            a grant that is not taken keeps the priority, so the same requester keeps winning
//            while it requests. gnt_o is one-hot (zero without requests), gnt_idx_o its index.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_rr_arb
  import axl_pkg::*;
#(
  parameter int unsigned N = 4
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // requests
  input  logic [N-1:0]        req_i,
  input  logic                advance_i,
  // grant
  output logic [N-1:0]        gnt_o,
  output logic [axl_w(N)-1:0] gnt_idx_o,
  output logic                valid_o
);

  `AXL_ELAB_CHECK(g_chk_n, N >= 1, "axl_rr_arb: N must be at least 1")

  // mask_q[i] is set for the requesters after the last taken grant (all set after reset).
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] req_hi;
  logic [N-1:0] gnt_hi;
  logic [N-1:0] gnt_lo;

  assign req_hi = req_i & mask_q;
  assign gnt_hi = req_hi & (~req_hi + 1'b1);
  assign gnt_lo = req_i & (~req_i + 1'b1);
  assign gnt_o  = (|req_hi) ? gnt_hi : gnt_lo;
  assign valid_o = |req_i;

  axl_onehot_enc #(
    .N(N)
  ) u_enc (
    .onehot_i(gnt_o),
    .idx_o   (gnt_idx_o)
  );

  // Requesters strictly above the granted one: ~((gnt << 1) - 1) restricted to N bits. The
  // shift is done one bit wider so that N = 1 does not shift out of its operand.
  logic [N:0]   gnt_up;
  logic [N-1:0] at_or_below;
  assign gnt_up      = {1'b0, gnt_o} << 1;
  assign at_or_below = N'(gnt_up - 1'b1);  // bit N of the difference is always zero

  always_comb begin : mask_next
    mask_d = mask_q;
    if (advance_i && valid_o) begin
      mask_d = ~at_or_below;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : mask_reg
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt_o, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_to_req, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_if_req, valid_o == (gnt_o != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_idx, !valid_o || gnt_o[gnt_idx_o], clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {req_i, advance_i}, clk_i, rst_ni)

`ifndef SYNTHESIS
  // No starvation: while a requester requests, fewer than N grants are taken by the others
  // before its own (each taken grant moves the mask past the winner, towards the waiter).
  // The counters exist for the assertion only.
  localparam int unsigned WaitW = axl_w(N + 1);
  localparam logic [WaitW-1:0] WaitLimit = WaitW'(N);
  logic [N-1:0][WaitW-1:0] waited_q;
  for (genvar i = 0; i < N; i++) begin : g_waited
    always_ff @(posedge clk_i or negedge rst_ni) begin : waited_reg
      if (!rst_ni) begin
        waited_q[i] <= '0;
      end else if (!req_i[i] || (advance_i && gnt_o[i])) begin
        waited_q[i] <= '0;
      end else if (advance_i && valid_o) begin
        waited_q[i] <= waited_q[i] + 1'b1;
      end
    end
    `AXL_ASSERT(a_no_starve, waited_q[i] < WaitLimit, clk_i, rst_ni)
  end
`endif

endmodule
