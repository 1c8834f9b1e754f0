// -----------------------------------------------------------------------------------------------
// tb_axl_fifo -- self-checking test of axl_fifo (Depth 1, 2, 3, 8, 16, struct payload) and of
//                axl_fifo_ram (Depth 4 and 64, the latter tiled onto macros with AXL_ASAP7).
// Function : random push and pop, biased in phases towards full and towards empty, against a
//            queue model; every cycle checks empty, full, count and the head against the model.
//            Each configuration must have been seen full and empty several times.
// Result   : prints TEST PASSED tb_axl_fifo or TEST FAILED tb_axl_fifo: reason; a cycle
//            watchdog fails a hang.
// -----------------------------------------------------------------------------------------------
module tb_axl_fifo;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 60000;
  localparam int unsigned PhaseLen = 64;
  localparam int unsigned NumFifo = 5;
  localparam int unsigned NumRam = 2;
  localparam int unsigned FifoDepth[NumFifo] = '{1, 2, 3, 8, 16};
  localparam int unsigned RamDepth[NumRam] = '{4, 64};
  localparam int unsigned RamWidth = 72;

  typedef struct packed {
    logic [3:0]  tag;
    logic [18:0] value;
  } item_t;

  logic clk;
  logic rst_n;
  int   errors;
  int   done;
  longint unsigned cycle;

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR: %s", msg);
    end
  endtask

  // Push and pop probabilities in percent for the current phase.
  function automatic int unsigned push_pct(longint unsigned c);
    case ((c / longint'(PhaseLen)) % 4)
      0: return 80;   // towards full
      1: return 50;
      2: return 20;   // towards empty
      default: return 50;
    endcase
  endfunction

  // ----- axl_fifo instances -----
  for (genvar g = 0; g < NumFifo; g++) begin : g_fifo
    localparam int unsigned D = FifoDepth[g];
    logic                      push;
    logic                      pop;
    logic                      full;
    logic                      empty;
    item_t                     din;
    item_t                     dout;
    logic [$clog2(D+1)-1:0]    cnt;

    axl_fifo #(
      .T    (item_t),
      .Depth(D)
    ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push),
      .data_i (din),
      .full_o (full),
      .pop_i  (pop),
      .data_o (dout),
      .empty_o(empty),
      .count_o(cnt)
    );

    initial begin : stim
      item_t q[$];
      int    seen_full;
      int    seen_empty;
      push = 1'b0;
      pop  = 1'b0;
      din  = '0;
      seen_full  = 0;
      seen_empty = 0;
      @(posedge rst_n);
      for (longint unsigned c = 0; c < Cycles; c++) begin
        @(negedge clk);
        // outputs reflect the state after the last edge
        if (empty !== (q.size() == 0))
          fail($sformatf("fifo%0d empty %b model %0d", D, empty, q.size()));
        if (full !== (q.size() == D))
          fail($sformatf("fifo%0d full %b model %0d", D, full, q.size()));
        if (int'(cnt) != q.size()) fail($sformatf("fifo%0d count %0d model %0d", D, cnt, q.size()));
        if ((q.size() != 0) && (dout !== q[0])) begin
          fail($sformatf("fifo%0d head %h model %h", D, dout, q[0]));
        end
        if (q.size() == D) seen_full++;
        if (q.size() == 0) seen_empty++;
        // legal random operations
        push = (q.size() < D) && (($urandom % 100) < push_pct(c));
        pop  = (q.size() > 0) && (($urandom % 100) < (100 - push_pct(c)));
        din  = item_t'($urandom);
        if (pop) void'(q.pop_front());
        if (push) q.push_back(din);
      end
      @(negedge clk);
      push = 1'b0;
      pop  = 1'b0;
      if (seen_full < 10 || seen_empty < 10) begin
        fail($sformatf("fifo%0d coverage: full %0d empty %0d", D, seen_full, seen_empty));
      end
      done++;
    end
  end

  // ----- axl_fifo_ram instances -----
  for (genvar g = 0; g < NumRam; g++) begin : g_ram
    localparam int unsigned D = RamDepth[g];
    logic                      push;
    logic                      pop;
    logic                      full;
    logic                      empty;
    logic [RamWidth-1:0]       din;
    logic [RamWidth-1:0]       dout;
    logic [$clog2(D+1)-1:0]    cnt;

    axl_fifo_ram #(
      .Width(RamWidth),
      .Depth(D)
    ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push),
      .data_i (din),
      .full_o (full),
      .pop_i  (pop),
      .data_o (dout),
      .empty_o(empty),
      .count_o(cnt)
    );

    initial begin : stim
      logic [RamWidth-1:0] q[$];
      int    seen_full;
      int    seen_empty;
      int    both;
      push = 1'b0;
      pop  = 1'b0;
      din  = '0;
      seen_full  = 0;
      seen_empty = 0;
      both       = 0;
      @(posedge rst_n);
      for (longint unsigned c = 0; c < Cycles; c++) begin
        @(negedge clk);
        if (empty !== (q.size() == 0))
          fail($sformatf("ram%0d empty %b model %0d", D, empty, q.size()));
        if (full !== (q.size() == D))
          fail($sformatf("ram%0d full %b model %0d", D, full, q.size()));
        if (int'(cnt) != q.size()) fail($sformatf("ram%0d count %0d model %0d", D, cnt, q.size()));
        if ((q.size() != 0) && (dout !== q[0])) begin
          fail($sformatf("ram%0d head %h model %h", D, dout, q[0]));
        end
        if (q.size() == D) seen_full++;
        if (q.size() == 0) seen_empty++;
        // phase 3 pushes and pops every cycle when legal (full throughput)
        if (((c / longint'(PhaseLen)) % 4) == 3) begin
          push = (q.size() < D);
          pop  = (q.size() > 0);
        end else begin
          push = (q.size() < D) && (($urandom % 100) < push_pct(c));
          pop  = (q.size() > 0) && (($urandom % 100) < (100 - push_pct(c)));
        end
        din = RamWidth'({$urandom, $urandom, $urandom});
        if (push && pop) both++;
        if (pop) void'(q.pop_front());
        if (push) q.push_back(din);
      end
      @(negedge clk);
      push = 1'b0;
      pop  = 1'b0;
      if (seen_full < 10 || seen_empty < 10 || both < 100) begin
        fail($sformatf(
             "ram%0d coverage: full %0d empty %0d push+pop %0d", D, seen_full, seen_empty, both));
      end
      done++;
    end
  end

  initial begin : main
    errors = 0;
    done   = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (done == NumFifo + NumRam);
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_fifo");
    end else begin
      $display("TEST FAILED tb_axl_fifo: %0d mismatches", errors);
    end
    $finish;
  end

  initial begin : watchdog
    wait (cycle == longint'(Watchdog));
    $display("TEST FAILED tb_axl_fifo: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
