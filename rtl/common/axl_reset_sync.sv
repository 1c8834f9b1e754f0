// -----------------------------------------------------------------------------------------------
// axl_reset_sync -- reset synchronizer: asynchronous assertion, synchronous release.
// Function : rst_ni low clears two flops at once (rst_no low without a clock); after rst_ni
//            rises, a one shifts through the two flops, so rst_no rises on a clk_i edge. With
//            test_en_i high rst_no is rst_ni directly, so a tester controls the reset.
// Latency  : assertion combinational through the flops' asynchronous clear; release two rising
//            edges of clk_i after rst_ni rises.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_reset_sync (
  // clock of the domain, asynchronous reset, test mode
  input  logic clk_i,
  input  logic rst_ni,
  input  logic test_en_i,
  // reset of the domain, released on a clk_i edge
  output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic rst_sync;

  axl_sync #(
    .Stages  (Stages),
    .ResetVal(1'b0)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (1'b1),
    .q_o   (rst_sync)
  );

  assign rst_no = test_en_i ? rst_ni : rst_sync;

  // An unknown test enable would leave the released reset unknown.
  `AXL_ASSERT_KNOWN(a_test_en_known, test_en_i, clk_i, rst_ni)

endmodule
