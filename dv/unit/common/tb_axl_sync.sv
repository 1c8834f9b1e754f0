// -----------------------------------------------------------------------------------------------
// tb_axl_sync -- self-checking test of axl_sync (Stages 2 and 3, reset values 0 and 1) and
//                axl_reset_sync, written from the Common cells chapter.
// Function : axl_sync: a level from another clock (3.7 ns against 2 ns) toggling at random;
//            every destination edge the output must equal the input as sampled Stages edges
//            before (the test's own shift register of samples); a reset in the middle of the
//            run must drive the output to the reset value at once, without a clock edge.
//            axl_reset_sync: rst_no must fall with rst_ni without a clock edge, stay low at the
//            first clk_i edge after rst_ni rises and rise at the second; with test_en_i high
//            rst_no must follow rst_ni directly, with no edge. Ten resets of random length and
//            phase.
// Result   : TEST PASSED tb_axl_sync / TEST FAILED tb_axl_sync: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_sync;

  localparam int unsigned Cycles = 4000;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned Depth = 4;  // samples kept by the model (at least the largest Stages)

  logic            clk;
  logic            src_clk;
  logic            rst_n;
  logic            d;
  logic            q2;
  logic            q3;
  logic            q3_one;
  logic            rs_rst_n;
  logic            rs_test_en;
  logic            rs_out;
  int              errors;
  longint unsigned cycle;
  logic [Depth-1:0] hist;  // d as sampled at the last edges of clk, newest in bit 0
  int unsigned     hist_n;  // valid samples in hist since the last reset
  int unsigned     toggles;
  bit              sync_on;  // the sampling model runs

  axl_sync #(
    .Stages  (2),
    .ResetVal(1'b0)
  ) u_sync2 (
    .clk_i (clk),
    .rst_ni(rst_n),
    .d_i   (d),
    .q_o   (q2)
  );

  axl_sync #(
    .Stages  (3),
    .ResetVal(1'b0)
  ) u_sync3 (
    .clk_i (clk),
    .rst_ni(rst_n),
    .d_i   (d),
    .q_o   (q3)
  );

  axl_sync #(
    .Stages  (3),
    .ResetVal(1'b1)
  ) u_sync3_one (
    .clk_i (clk),
    .rst_ni(rst_n),
    .d_i   (d),
    .q_o   (q3_one)
  );

  axl_reset_sync u_rsync (
    .clk_i    (clk),
    .rst_ni   (rs_rst_n),
    .test_en_i(rs_test_en),
    .rst_no   (rs_out)
  );

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin : source_clock
    src_clk = 1'b0;
    #0.3ns;
    forever #1.85ns src_clk = ~src_clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // The level comes from a register of the source domain and toggles at random.
  always @(posedge src_clk) begin
    if (($urandom % 100) < 30) begin
      d <= !d;
      toggles++;
    end
  end

  // Expected output of a synchronizer of s stages: the input sampled s edges ago, or the reset
  // value while fewer than s samples were taken since the reset.
  function automatic logic expect_q(int unsigned s, logic reset_val);
    return (hist_n >= s) ? hist[s-1] : reset_val;
  endfunction

  // Checked just after each edge, once the flops have taken their new values.
  always @(posedge clk) begin
    if (sync_on) begin
      if (!rst_n) begin
        hist_n = 0;
      end else begin
        hist   = {hist[Depth-2:0], d};
        hist_n = (hist_n < Depth) ? hist_n + 1 : hist_n;
      end
      #0.1ns;
      if (q2 !== expect_q(2, 1'b0))
        fail($sformatf("Stages 2: q %b, expected %b", q2, expect_q(2, 1'b0)));
      if (q3 !== expect_q(3, 1'b0))
        fail($sformatf("Stages 3: q %b, expected %b", q3, expect_q(3, 1'b0)));
      if (q3_one !== expect_q(3, 1'b1)) begin
        fail($sformatf("Stages 3, reset value 1: q %b, expected %b", q3_one, expect_q(3, 1'b1)));
      end
    end
  end

  task automatic sync_test();
    repeat (Cycles / 2) @(negedge clk);
    // asynchronous reset between edges: the outputs take the reset value without an edge
    #0.4ns;
    rst_n = 1'b0;
    #0.1ns;
    if (q2 !== 1'b0 || q3 !== 1'b0 || q3_one !== 1'b1) begin
      fail($sformatf("outputs %b %b %b not at the reset values without an edge", q2, q3, q3_one));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    sync_on = 1'b0;
    if (toggles < 200) fail($sformatf("the input toggled only %0d times", toggles));
  endtask

  task automatic reset_sync_test();
    for (int n = 0; n < 10; n++) begin
      rs_test_en = 1'b0;
      // assertion at a random point of the cycle: rst_no falls at once
      @(posedge clk);
      repeat ($urandom_range(1, 9)) #0.1ns;
      rs_rst_n = 1'b0;
      #0.05ns;
      if (rs_out !== 1'b0) fail("rst_no did not fall with rst_ni");
      repeat ($urandom_range(1, 4)) @(posedge clk);
      repeat ($urandom_range(1, 9)) #0.1ns;
      if (rs_out !== 1'b0) fail("rst_no rose while rst_ni was low");
      rs_rst_n = 1'b1;
      #0.05ns;
      if (rs_out !== 1'b0) fail("rst_no rose without a clock edge");
      @(posedge clk);
      #0.1ns;
      if (rs_out !== 1'b0) fail("rst_no rose at the first edge after rst_ni rose");
      @(posedge clk);
      #0.1ns;
      if (rs_out !== 1'b1) fail("rst_no not released at the second edge after rst_ni rose");
      repeat (3) @(posedge clk);
      #0.1ns;
      if (rs_out !== 1'b1) fail("rst_no fell without rst_ni");
      // test mode: rst_no is rst_ni, without a clock
      rs_test_en = 1'b1;
      #0.2ns;
      rs_rst_n = 1'b0;
      #0.05ns;
      if (rs_out !== 1'b0) fail("test mode: rst_no does not follow rst_ni low");
      @(posedge clk);
      #0.3ns;
      rs_rst_n = 1'b1;
      #0.05ns;
      if (rs_out !== 1'b1) fail("test mode: rst_no does not follow rst_ni high at once");
      @(posedge clk);
    end
    rs_test_en = 1'b0;
  endtask

  initial begin : main
    errors = 0;
    cycle = 0;
    toggles = 0;
    sync_on = 1'b0;
    hist = '0;
    hist_n = 0;
    d = 1'b0;
    rst_n = 1'b0;
    rs_rst_n = 1'b0;
    rs_test_en = 1'b0;
    sync_on = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    rs_rst_n = 1'b1;
    repeat (3) @(negedge clk);
    sync_test();
    reset_sync_test();
    if (errors == 0) $display("TEST PASSED tb_axl_sync (%0d input toggles)", toggles);
    else $display("TEST FAILED tb_axl_sync: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    #(Watchdog * 2ns);
    $display("TEST FAILED tb_axl_sync: watchdog");
    $finish;
  end

endmodule
