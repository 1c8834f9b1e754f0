// -----------------------------------------------------------------------------------------------
// tb_axl_skid -- self-checking test of axl_skid with a 16-bit payload, with the cell's assertions
// on.
// Function : 20,000 cycles of random input valid and output ready, in phases of a fast and a
//            slow consumer and of both every cycle; the words are random and kept in a queue
//            model at the input transfer. Every output transfer must carry the model's oldest
//            word (no loss, no duplicate, order kept), a stalled output must keep valid and
//            data, and in_ready_o must be high while fewer than two words are held. At the end
//            every word sent must have come out, and full throughput must have been reached.
// Result   : TEST PASSED tb_axl_skid / TEST FAILED tb_axl_skid: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_skid;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 100000;
  typedef logic [15:0] word_t;

  logic            clk;
  logic            rst_n;
  logic            in_valid;
  logic            in_ready;
  word_t           in_data;
  logic            out_valid;
  logic            out_ready;
  word_t           out_data;
  int              errors;
  longint unsigned cycle;
  word_t           model [$];
  int unsigned     sent;
  int unsigned     recv;
  int unsigned     run;      // consecutive cycles with a transfer on both sides
  int unsigned     max_run;

  axl_skid #(
    .T(word_t)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data)
  );

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  initial begin : main
    int unsigned phase;
    logic        stalled;
    word_t       stall_word;
    errors   = 0;
    cycle    = 0;
    sent     = 0;
    recv     = 0;
    run      = 0;
    max_run  = 0;
    stalled  = 1'b0;
    stall_word = '0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_data  = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles + 40; c++) begin
      phase     = (c / 1000) % 3;
      in_valid  = (c < Cycles) && (phase == 2 || $urandom_range(0, 3) != 0);
      in_data   = word_t'($urandom);
      out_ready = (phase == 2) || ($urandom_range(0, 9) < (phase == 0 ? 8 : 3)) || (c >= Cycles);
      #0.1ns;
      if (stalled && !(out_valid && out_data == stall_word)) begin
        fail("stalled output changed");
      end
      if (in_ready !== (model.size() < 2)) begin
        fail($sformatf("in_ready %b with %0d words held", in_ready, model.size()));
      end
      if (out_valid !== (model.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d words held", out_valid, model.size()));
      end
      stalled    = out_valid && !out_ready;
      stall_word = out_data;
      @(posedge clk);
      if (out_valid && out_ready) begin
        if (model.size() == 0) fail("output transfer with no word held");
        else if (out_data != model[0]) fail($sformatf("out %h, expected %h", out_data, model[0]));
        if (model.size() != 0) void'(model.pop_front());
        recv++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        sent++;
      end
      run = (in_valid && in_ready && out_valid && out_ready) ? run + 1 : 0;
      if (run > max_run) max_run = run;
      @(negedge clk);
    end
    if (sent != recv || model.size() != 0) fail($sformatf("sent %0d, received %0d", sent, recv));
    if (max_run < 500) fail($sformatf("longest full-rate run %0d cycles", max_run));
    if (errors == 0) $display("TEST PASSED tb_axl_skid");
    else $display("TEST FAILED tb_axl_skid: %0d mismatches", errors);
    $finish;
  end

  initial begin : watchdog
    wait (cycle == longint'(Watchdog));
    $display("TEST FAILED tb_axl_skid: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
