// -----------------------------------------------------------------------------------------------
// tb_axl_wrr_arb_age -- self-checking test of the aging counters of axl_wrr_arb (N = 3) over
//                       waits far longer than the largest aging limit, from the Common cells
//                       chapter: a counter counts the cycles a request has waited without a
//                       taken grant, nine bits, saturating; a request is aged when it exceeds
//                       the limit, and the aged requester that has waited longest wins (ties:
//                       lowest index), also past the counters' range.
// Function : limits 255, 0 and 200; requesters 0 (QoS 1) and 1 (QoS 9) request for 1,500 cycles
//            while no grant is taken (advance low), so both wait past the nine-bit range:
//            requester 1 wins until both are aged, then requester 0 (equal wait, lower index)
//            must win in every later cycle (a counter that wrapped instead of saturating would
//            let requester 1 win again). Then one grant of requester 0 is taken: its wait
//            restarts and requester 1 (aged, waiting longer) must win in each of the next 1,500
//            cycles, also once requester 0's counter has saturated again. Requester 2 never
//            requests and is never granted. Every cycle is compared with the test's own wait
//            counts (unbounded) and the rule.
// Result   : TEST PASSED tb_axl_wrr_arb_age / TEST FAILED tb_axl_wrr_arb_age: reason; cycle
//            watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_wrr_arb_age;

  localparam int unsigned N = 3;
  localparam int unsigned QosW = 4;
  localparam int unsigned Wait = 1500;  // cycles without a taken grant, beyond 2^9
  localparam int unsigned Watchdog = 100000;

  logic                   clk;
  logic                   rst_n;
  logic [N-1:0]           req;
  logic [N-1:0][QosW-1:0] qos;
  logic [N-1:0][3:0]      weight;
  logic [7:0]             aging_limit;
  logic                   advance;
  logic [N-1:0]           gnt;
  logic [1:0]             gnt_idx;
  logic                   valid;
  int                     errors;
  longint unsigned        cycle;
  int unsigned            wait_cnt [N];  // model: cycles waited without a taken grant
  int unsigned            wins [N];      // grants shown per requester in the current check

  // Every requester competes here; old_o is checked by tb_axl_wrr_arb.
  logic [N-1:0]           old;

  axl_wrr_arb #(
    .N(N)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_i        (req),
    .pend_i       (req),
    .qos_i        (qos),
    .weight_i     (weight),
    .aging_limit_i(aging_limit),
    .advance_i    (advance),
    .gnt_o        (gnt),
    .gnt_idx_o    (gnt_idx),
    .valid_o      (valid),
    .old_o        (old)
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

  // Expected winner: the aged requester that has waited longest (ties: lowest index), else the
  // requester of the highest QoS (the test gives the requesters different QoS levels, so the
  // round-robin order does not matter).
  function automatic int expected();
    int best;
    best = -1;
    for (int i = 0; i < int'(N); i++) begin
      if (req[i] && (wait_cnt[i] > aging_limit) && ((best < 0) || (wait_cnt[i] > wait_cnt[best])))
        best = i;
    end
    if (best >= 0) return best;
    for (int i = 0; i < int'(N); i++) begin
      if (req[i] && ((best < 0) || (qos[i] > qos[best]))) best = i;
    end
    return best;
  endfunction

  // One cycle: check the grant before the edge, then advance the model at the edge.
  task automatic cycle_check(bit take);
    int idx;
    int exp;
    advance = take;
    #0.1ns;
    idx = -1;
    for (int i = 0; i < int'(N); i++) if (gnt[i]) idx = i;
    exp = expected();
    if (!$onehot0(gnt)) fail($sformatf("grant %b not one-hot", gnt));
    if (valid !== (req != '0)) fail($sformatf("valid %b with requests %b", valid, req));
    if (idx != exp) begin
      fail($sformatf(
           "grant %0d, expected %0d (waits %0d %0d, limit %0d)",
           idx,
           exp,
           wait_cnt[0],
           wait_cnt[1],
           aging_limit
           ));
    end
    if ((idx >= 0) && (int'(gnt_idx) != idx)) fail($sformatf("gnt_idx %0d for %b", gnt_idx, gnt));
    if (idx >= 0) wins[idx]++;
    @(posedge clk);
    for (int i = 0; i < int'(N); i++) begin
      if (!req[i] || (take && (idx == i))) wait_cnt[i] = 0;
      else wait_cnt[i]++;
    end
    @(negedge clk);
  endtask

  task automatic run_limit(logic [7:0] limit);
    aging_limit = limit;
    req = 3'b011;
    for (int i = 0; i < int'(N); i++) wins[i] = 0;
    // both wait, no grant taken, well past the counters' nine-bit range
    for (int unsigned c = 0; c < Wait; c++) cycle_check(1'b0);
    if (wins[1] != int'(limit) + 1) begin
      fail($sformatf(
           "limit %0d: requester 1 won %0d cycles before aging, expected %0d",
           limit,
           wins[1],
           int'(limit) + 1
           ));
    end
    if (wins[0] != Wait - int'(limit) - 1) begin
      fail($sformatf(
           "limit %0d: aged requester 0 won %0d cycles, expected %0d",
           limit,
           wins[0],
           Wait - int'(limit) - 1
           ));
    end
    if (wins[2] != 0) fail("requester 2 granted without a request");
    // one taken grant of requester 0: its wait restarts, requester 1 stays aged and older
    cycle_check(1'b1);
    for (int i = 0; i < int'(N); i++) wins[i] = 0;
    for (int unsigned c = 0; c < Wait; c++) cycle_check(1'b0);
    if (wins[1] != Wait) begin
      fail($sformatf(
           "limit %0d: aged requester 1 won %0d cycles after a taken grant, not %0d",
           limit,
           wins[1],
           Wait
           ));
    end
    // both requests drop: the counters clear
    req = '0;
    cycle_check(1'b0);
  endtask

  initial begin : main
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    req = '0;
    qos = '0;
    qos[0] = QosW'(1);
    qos[1] = QosW'(9);
    weight = '0;
    aging_limit = 8'd255;
    advance = 1'b0;
    for (int i = 0; i < int'(N); i++) wait_cnt[i] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run_limit(8'd255);
    run_limit(8'd0);
    run_limit(8'd200);
    if (errors == 0) $display("TEST PASSED tb_axl_wrr_arb_age");
    else $display("TEST FAILED tb_axl_wrr_arb_age: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    #(Watchdog * 2ns);
    $display("TEST FAILED tb_axl_wrr_arb_age: watchdog");
    $finish;
  end

endmodule
