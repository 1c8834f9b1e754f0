// -----------------------------------------------------------------------------------------------
// tb_axl_cdc_hs -- self-checking test of axl_cdc_hs across two unrelated clocks.
// Function : two instances run at once: 2.0 ns source to 10.3 ns destination, and the reverse.
//            The source offers random words with random gaps and keeps them stable until
//            accepted; the destination takes them with random ready. A queue of the accepted
//            words is the model: every word must arrive once, in order, unchanged, and the
//            destination must hold valid and data while not ready.
// Result   : TEST PASSED tb_axl_cdc_hs / TEST FAILED tb_axl_cdc_hs: reason; watchdog on the
//            slow clock's cycles.
// -----------------------------------------------------------------------------------------------
module tb_axl_cdc_hs;

  localparam int unsigned Width = 32;
  localparam int unsigned Words = 400;
  localparam int unsigned NumInst = 2;
  localparam int unsigned Watchdog = 100000;  // slow clock cycles

  logic clk_fast;
  logic clk_slow;
  logic rst_n;
  int   errors;
  int   done;
  longint unsigned slow_cycles;

  initial begin : clock_fast
    clk_fast = 1'b0;
    #0.37ns;
    forever #1.0ns clk_fast = ~clk_fast;
  end

  initial begin : clock_slow
    clk_slow = 1'b0;
    forever #5.15ns clk_slow = ~clk_slow;
  end

  always @(posedge clk_slow) slow_cycles <= slow_cycles + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR: %s", msg);
    end
  endtask

  for (genvar g = 0; g < NumInst; g++) begin : g_inst
    logic             src_clk;
    logic             dst_clk;
    logic             src_valid;
    logic             src_ready;
    logic [Width-1:0] src_data;
    logic             dst_valid;
    logic             dst_ready;
    logic [Width-1:0] dst_data;
    logic [Width-1:0] sent[$];
    int unsigned      received;

    if (g == 0) begin : g_fast_to_slow
      assign src_clk = clk_fast;
      assign dst_clk = clk_slow;
    end else begin : g_slow_to_fast
      assign src_clk = clk_slow;
      assign dst_clk = clk_fast;
    end

    axl_cdc_hs #(
      .Width(Width)
    ) u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_o (dst_data)
    );

    // Both sides drive at the falling edge. src_ready and dst_valid come from registers of
    // their own clock, so their value after the falling edge is the one the next rising edge
    // samples: a transfer is decided there.
    initial begin : source
      int unsigned n;
      src_valid = 1'b0;
      src_data  = '0;
      n = 0;
      @(posedge rst_n);
      while (n < Words) begin
        @(negedge src_clk);
        if (!src_valid && (($urandom % 100) < 60)) begin
          src_valid = 1'b1;
          src_data  = $urandom;
        end
        #0.01ns;
        if (src_valid && src_ready) begin
          sent.push_back(src_data);
          n++;
          @(posedge src_clk);
          #0.01ns;
          src_valid = 1'b0;
        end
      end
    end

    initial begin : sink
      logic             held_valid;
      logic [Width-1:0] held_data;
      dst_ready  = 1'b0;
      received   = 0;
      held_valid = 1'b0;
      held_data  = '0;
      @(posedge rst_n);
      while (received < Words) begin
        @(negedge dst_clk);
        #0.01ns;
        if (held_valid && (!dst_valid || dst_data !== held_data)) begin
          fail($sformatf("inst %0d: valid or data dropped while not ready", g));
        end
        dst_ready = (($urandom % 100) < 50);
        #0.01ns;
        if (dst_valid && dst_ready) begin
          if (sent.size() == 0) begin
            fail($sformatf("inst %0d: word %h arrived that was never sent", g, dst_data));
          end else begin
            logic [Width-1:0] exp_word;
            exp_word = sent.pop_front();
            if (dst_data !== exp_word) begin
              fail($sformatf(
                   "inst %0d: word %0d is %h, expected %h", g, received, dst_data, exp_word));
            end
          end
          received++;
          held_valid = 1'b0;
        end else begin
          held_valid = dst_valid;
          held_data  = dst_data;
        end
      end
      @(negedge dst_clk);
      dst_ready = 1'b1;
      // no extra word may follow
      repeat (40) begin
        @(negedge dst_clk);
        if (dst_valid) fail($sformatf("inst %0d: extra word %h", g, dst_data));
      end
      if (sent.size() != 0) fail($sformatf("inst %0d: %0d words lost", g, sent.size()));
      done++;
    end
  end

  initial begin : main
    errors      = 0;
    done        = 0;
    slow_cycles = 0;
    rst_n       = 1'b0;
    #33ns;
    rst_n = 1'b1;
    wait (done == NumInst);
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_cdc_hs");
    end else begin
      $display("TEST FAILED tb_axl_cdc_hs: %0d mismatches", errors);
    end
    $finish;
  end

  initial begin : watchdog
    wait (slow_cycles == longint'(Watchdog));
    $display("TEST FAILED tb_axl_cdc_hs: watchdog after %0d slow cycles", Watchdog);
    $finish;
  end

endmodule
