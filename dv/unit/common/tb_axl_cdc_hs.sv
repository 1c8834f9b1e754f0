// -----------------------------------------------------------------------------------------------
// tb_axl_cdc_hs -- self-checking test of axl_cdc_hs across two unrelated clocks.
// Function : two instances run at once: 2.0 ns source to 10.3 ns destination, and the reverse.
//            The source offers random words with random gaps and keeps each offered until it is
//            taken; the destination takes them with random ready. Besides the common reset at
//            the start, each instance gets short resets of its source side alone and of its
//            destination side alone, asserted at random times (never on a clock edge) and
//            released through a reset synchronizer of the side's clock, many during a
//            handshake. Expected, from the cell's specification: a word is taken on a source
//            edge with valid and ready and delivered on a destination edge with valid and ready;
//            a reset of either side drops every word taken and not yet delivered; every word
//            taken after it arrives once, in order, unchanged; while either reset is low
//            src_ready_o and dst_valid_o are low; the destination holds valid and data while not
//            ready (between resets). The model is a queue of the words taken and not delivered,
//            emptied at each reset.
// Result   : TEST PASSED tb_axl_cdc_hs / TEST FAILED tb_axl_cdc_hs: reason; watchdog on the
//            slow clock's cycles; a minimum number of resets of each side during a handshake.
// -----------------------------------------------------------------------------------------------
module tb_axl_cdc_hs;

  localparam int unsigned Width = 32;
  localparam int unsigned Words = 600;
  localparam int unsigned NumInst = 2;
  localparam int unsigned Watchdog = 100000;  // slow clock cycles
  localparam int unsigned MinBusyResets = 10;  // per side and instance, during a handshake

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
    logic             src_pulse_n;
    logic             dst_pulse_n;
    logic             src_rst_n;
    logic             dst_rst_n;
    logic             src_rst_half;
    logic             dst_rst_half;
    logic             src_valid;
    logic             src_ready;
    logic [Width-1:0] src_data;
    logic             dst_valid;
    logic             dst_ready;
    logic [Width-1:0] dst_data;
    logic [Width-1:0] sent[$];      // taken, not yet delivered
    int unsigned      resets;       // resets of either side so far
    int unsigned      busy_resets[2];  // [0] source, [1] destination, during a handshake
    int unsigned      received;
    int unsigned      dropped;
    bit               src_done;

    if (g == 0) begin : g_fast_to_slow
      assign src_clk = clk_fast;
      assign dst_clk = clk_slow;
    end else begin : g_slow_to_fast
      assign src_clk = clk_slow;
      assign dst_clk = clk_fast;
    end

    // Each side's reset as the cell gets it: asserted at once, released on its own clock
    axl_reset_sync u_rst_sync_src (
      .clk_i    (src_clk),
      .rst_ni   (rst_n && src_pulse_n),
      .test_en_i(1'b0),
      .rst_no   (src_rst_n)
    );

    axl_reset_sync u_rst_sync_dst (
      .clk_i    (dst_clk),
      .rst_ni   (rst_n && dst_pulse_n),
      .test_en_i(1'b0),
      .rst_no   (dst_rst_n)
    );

    axl_cdc_hs #(
      .Width(Width)
    ) u_dut (
      .test_en_i  (1'b0),
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_rst_no (src_rst_half),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_rst_no (dst_rst_half),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_o (dst_data)
    );

    // Resets of one side alone: every 150 to 600 ns, 0.5 to 30 ns long, at times of the form
    // n * 0.1 ns + 0.02 ns, which no clock edge has (fast edges at .37, slow at multiples of
    // 0.05 ns). At the assertion both halves go to reset: the words not delivered are dropped.
    initial begin : side_resets
      int unsigned side;
      src_pulse_n    = 1'b1;
      dst_pulse_n    = 1'b1;
      resets         = 0;
      busy_resets[0] = 0;
      busy_resets[1] = 0;
      dropped        = 0;
      @(posedge rst_n);
      #0.02ns;
      while (!src_done) begin
        #($urandom_range(1500, 6000) * 0.1ns);
        side = $urandom_range(1);
        if (sent.size() != 0 || u_dut.req_q || u_dut.ack_q) busy_resets[side]++;
        if (side == 0) src_pulse_n = 1'b0;
        else dst_pulse_n = 1'b0;
        resets++;
        dropped += sent.size();
        sent.delete();
        #1ps;
        if (src_ready || dst_valid) fail($sformatf("inst %0d: ready or valid in reset", g));
        #($urandom_range(5, 300) * 0.1ns);
        src_pulse_n = 1'b1;
        dst_pulse_n = 1'b1;
      end
    end

    // Both sides drive at the falling edge. A transfer is decided by the values after the
    // falling edge and happens at the next rising edge, unless a reset comes in between.
    initial begin : source
      int unsigned n;
      int unsigned r;
      src_valid = 1'b0;
      src_data  = '0;
      src_done  = 1'b0;
      n = 0;
      @(posedge rst_n);
      while (n < Words) begin
        @(negedge src_clk);
        if (!src_valid && (($urandom % 100) < 60)) begin
          src_valid = 1'b1;
          src_data  = $urandom;
        end
        #0.01ns;
        if (!(src_rst_n && dst_rst_n) && src_ready) fail($sformatf("inst %0d: ready in reset", g));
        if (src_valid && src_ready) begin
          r = resets;
          @(posedge src_clk);
          if (resets == r) begin
            sent.push_back(src_data);
            n++;
            #0.01ns;
            src_valid = 1'b0;
          end
        end
      end
      src_done = 1'b1;
    end

    initial begin : sink
      logic             held_valid;
      logic [Width-1:0] held_data;
      int unsigned      r;
      int unsigned      held_r;
      dst_ready  = 1'b0;
      received   = 0;
      held_valid = 1'b0;
      held_data  = '0;
      held_r     = 0;
      @(posedge rst_n);
      while (!src_done || sent.size() != 0) begin
        @(negedge dst_clk);
        #0.01ns;
        if (held_valid && resets == held_r && (!dst_valid || dst_data !== held_data)) begin
          fail($sformatf("inst %0d: valid or data dropped while not ready", g));
        end
        if (!(src_rst_n && dst_rst_n) && dst_valid) fail($sformatf("inst %0d: valid in reset", g));
        dst_ready  = (($urandom % 100) < 50);
        held_valid = 1'b0;
        #0.01ns;
        if (dst_valid && dst_ready) begin
          r = resets;
          @(posedge dst_clk);
          if (resets == r) begin
            if (sent.size() == 0) begin
              fail($sformatf(
                   "inst %0d: word %h arrived that was not taken since the reset", g, dst_data));
            end else begin
              logic [Width-1:0] exp_word;
              exp_word = sent.pop_front();
              if (dst_data !== exp_word) begin
                fail($sformatf(
                     "inst %0d: word %0d is %h, expected %h", g, received, dst_data, exp_word));
              end
            end
            received++;
          end
        end else begin
          held_valid = dst_valid;
          held_data  = dst_data;
          held_r     = resets;
        end
      end
      @(negedge dst_clk);
      dst_ready = 1'b1;
      // no extra word may follow
      repeat (40) begin
        @(negedge dst_clk);
        if (dst_valid) fail($sformatf("inst %0d: extra word %h", g, dst_data));
      end
      $display("tb_axl_cdc_hs: inst %0d: %0d taken, %0d delivered, %0d dropped by %0d resets", g,
               Words, received, dropped, resets);
      $display("tb_axl_cdc_hs: inst %0d: resets during a handshake: source %0d, destination %0d",
               g, busy_resets[0], busy_resets[1]);
      if (received + dropped != Words) begin
        fail($sformatf(
             "inst %0d: %0d delivered and %0d dropped of %0d taken", g, received, dropped, Words));
      end
      for (int s = 0; s < 2; s++) begin
        if (busy_resets[s] < MinBusyResets) begin
          fail($sformatf(
               "inst %0d: %0d %s resets during a handshake, minimum %0d",
               g,
               busy_resets[s],
               s == 0 ? "source" : "destination",
               MinBusyResets
               ));
        end
      end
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
