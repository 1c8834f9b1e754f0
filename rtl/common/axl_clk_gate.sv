// -----------------------------------------------------------------------------------------------
// axl_clk_gate -- integrated clock gate.
// Function : clk_o = clk_i while the enable, sampled by a latch that is transparent while clk_i
//            is low, is high; en_i OR test_en_i is the enable, so test mode opens every gate.
//            The latch keeps the enable stable through the high phase, so clk_o has no glitch.
//            With AXL_ASAP7 defined the ASAP7 gate ICGx1_ASAP7_75t_R is instantiated (ENA =
//            en_i, SE = test_en_i); otherwise a behavioral latch and AND gate.
// Latency  : en_i changes in cycle n take effect on the rising edge that ends cycle n.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
module axl_clk_gate (
  // clock and enables
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  // gated clock
  output logic clk_o
);

`ifdef AXL_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (en_i),
    .SE  (test_en_i),
    .GCLK(clk_o)
  );
`else
  logic en_latch;

  // Intended latch: transparent while the clock is low, as in a standard clock-gating cell.
  always_latch begin : en_lat
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;
`endif

endmodule
