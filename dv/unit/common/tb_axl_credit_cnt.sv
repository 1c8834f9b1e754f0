// -----------------------------------------------------------------------------------------------
// tb_axl_credit_cnt -- self-checking test of axl_credit_cnt at Max 1, 3 and 6, with the cell's
// assertions on.
// Function : a sender spends credits on random sends while one is available; a receiver queue
//            model holds the sent entries and returns a credit when it pops one (random pops,
//            phases biased towards a full and towards an empty receiver, take and give in the
//            same cycle). Every cycle count_o must equal Max minus the entries held by the
//            receiver and avail_o must be high exactly when the count is above zero. Each
//            counter must have reached zero and Max at least ten times.
// Result   : TEST PASSED tb_axl_credit_cnt / TEST FAILED tb_axl_credit_cnt: reason; watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_credit_cnt;

  localparam int unsigned NumCnt = 3;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned MaxOf[NumCnt] = '{1, 3, 6};

  logic            clk;
  logic            rst_n;
  logic [NumCnt-1:0] take;
  logic [NumCnt-1:0] give;
  logic [NumCnt-1:0] avail;
  logic [2:0]      count [NumCnt];
  int              errors;
  longint unsigned cycle;
  int unsigned     held [NumCnt];   // model: entries in the receiver queue
  int unsigned     at_zero [NumCnt];
  int unsigned     at_max [NumCnt];

  for (genvar g = 0; g < NumCnt; g++) begin : g_cnt
    localparam int unsigned Max = MaxOf[g];
    localparam int unsigned CntW = $clog2(Max + 1);
    logic [CntW-1:0] cnt;
    axl_credit_cnt #(
      .Max(Max)
    ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .take_i (take[g]),
      .give_i (give[g]),
      .avail_o(avail[g]),
      .count_o(cnt)
    );
    assign count[g] = 3'(cnt);
  end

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
    int unsigned bias;
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    take   = '0;
    give   = '0;
    for (int g = 0; g < NumCnt; g++) begin
      held[g]    = 0;
      at_zero[g] = 0;
      at_max[g]  = 0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      bias = (c / 1000) % 3;  // 0: towards full receiver, 1: towards empty, 2: even
      #0.1ns;
      for (int g = 0; g < NumCnt; g++) begin
        if (int'(count[g]) != int'(MaxOf[g] - held[g])) begin
          fail($sformatf("counter %0d: count %0d, expected %0d", g, count[g], MaxOf[g] - held[g]));
        end
        if (avail[g] !== (count[g] != 0))
          fail($sformatf("counter %0d: avail %b at count %0d", g, avail[g], count[g]));
        if (held[g] == MaxOf[g]) at_zero[g]++;
        if (held[g] == 0) at_max[g]++;
        take[g] = avail[g] && ($urandom_range(0, 9) < (bias == 0 ? 8 : bias == 1 ? 2 : 5));
        give[g] = (held[g] != 0) && ($urandom_range(0, 9) < (bias == 0 ? 2 : bias == 1 ? 8 : 5));
      end
      @(posedge clk);
      for (int g = 0; g < NumCnt; g++) begin
        held[g] = held[g] + (take[g] ? 1 : 0) - (give[g] ? 1 : 0);
      end
      @(negedge clk);
    end
    for (int g = 0; g < NumCnt; g++) begin
      if (at_zero[g] < 10 || at_max[g] < 10) begin
        fail($sformatf("counter %0d: at zero %0d times, at Max %0d times", g, at_zero[g], at_max[g]
             ));
      end
    end
    if (errors == 0) $display("TEST PASSED tb_axl_credit_cnt");
    else $display("TEST FAILED tb_axl_credit_cnt: %0d mismatches", errors);
    $finish;
  end

  initial begin : watchdog
    wait (cycle == longint'(Watchdog));
    $display("TEST FAILED tb_axl_credit_cnt: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
