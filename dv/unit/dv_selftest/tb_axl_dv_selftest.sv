// -----------------------------------------------------------------------------------------------
// tb_axl_dv_selftest -- self-test of the verification environment's stimulus side, no design.
// Function : runs the loopback test at 128 and 64 bits (agent, DRAM model, AXI checker), the
//            atomic test of the agent, the planted AXI violations and the APB test, all at
//            once, and prints one final TEST PASSED or TEST FAILED line. A cycle watchdog fails
//            the test on a hang.
// Timing   : core clock 2 ns; the APB part runs its own 10.3 ns clock.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_axl_dv_selftest;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk;
  bit   done_128;
  bit   done_64;
  bit   done_atomic;
  bit   done_viol;
  bit   done_apb;
  int   fails_128;
  int   fails_64;
  int   fails_atomic;
  int   fails_viol;
  int   fails_apb;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  axl_dv_selftest_lb #(
    .DW(128)
  ) u_lb128 (
    .clk(clk),
    .done_o(done_128),
    .fails_o(fails_128)
  );
  axl_dv_selftest_lb #(
    .DW(64)
  ) u_lb64 (
    .clk(clk),
    .done_o(done_64),
    .fails_o(fails_64)
  );
  axl_dv_selftest_atomic u_atomic (
    .clk(clk),
    .done_o(done_atomic),
    .fails_o(fails_atomic)
  );
  axl_dv_selftest_viol u_viol (
    .clk(clk),
    .done_o(done_viol),
    .fails_o(fails_viol)
  );
  axl_dv_selftest_apb u_apb (
    .done_o(done_apb),
    .fails_o(fails_apb)
  );

  initial begin
    int total;
    for (int c = 0; c < WATCHDOG_CYCLES; c++) begin
      @(posedge clk);
      if (done_128 && done_64 && done_atomic && done_viol && done_apb) break;
    end
    if (!(done_128 && done_64 && done_atomic && done_viol && done_apb)) begin
      $display("TEST FAILED dv_selftest: watchdog after %0d cycles (done %0d%0d%0d%0d%0d)",
               WATCHDOG_CYCLES, done_128, done_64, done_atomic, done_viol, done_apb);
      $finish;
    end
    total = fails_128 + fails_64 + fails_atomic + fails_viol + fails_apb;
    if (total == 0) $display("TEST PASSED dv_selftest");
    else begin
      // one literal per format string: Verilator takes a concatenation as a number
      $write("TEST FAILED dv_selftest: %0d failures (128-bit %0d, 64-bit %0d, ", total, fails_128,
             fails_64);
      $display("atomic %0d, planted %0d, APB %0d)", fails_atomic, fails_viol, fails_apb);
    end
    $finish;
  end
endmodule
