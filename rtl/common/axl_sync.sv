// -----------------------------------------------------------------------------------------------
// axl_sync -- multi-flop synchronizer of one level signal into the clk_i domain.
// Function : Stages flops in series, asynchronously reset to ResetVal; the only place where a
//            signal of another clock domain (or an asynchronous input) is sampled. The input
//            must be a register output of its domain, and multi-bit values must not be sent
//            through parallel synchronizers (use axl_cdc_hs).
// Latency  : q_o follows d_i after Stages to Stages + 1 rising edges of clk_i.
// Handshake: none (level signal).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_sync #(
  parameter int unsigned Stages   = 2,
  parameter logic        ResetVal = 1'b0
) (
  // destination clock and reset
  input  logic clk_i,
  input  logic rst_ni,
  // level from another domain, synchronized level
  input  logic d_i,
  output logic q_o
);

  `AXL_ELAB_CHECK(g_chk_stages, Stages >= 2, "axl_sync: Stages must be at least 2")

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sync_regs
    if (!rst_ni) begin
      sync_q <= {Stages{ResetVal}};
    end else begin
      sync_q <= {sync_q[Stages-2:0], d_i};
    end
  end

  assign q_o = sync_q[Stages-1];

endmodule
