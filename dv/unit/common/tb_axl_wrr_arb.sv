// -----------------------------------------------------------------------------------------------
// tb_axl_wrr_arb -- self-checking test of axl_wrr_arb, N = 4.
// Function : phase 1, random requests, QoS and advance: every cycle the grant is one-hot, only
//            to a requester, valid_o = any request, and gnt_idx_o matches; with the test's own
//            wait counters (cycles a request waited without a taken grant) the grant goes to the
//            aged requester that has waited longest (ties: lowest index) when one has waited
//            more than the aging limit, else to a requester of the highest QoS; requesters
//            masked at random (waiting, pend_i, without a request) count their waits and do not
//            win, old_o is every wait past the limit. Phase 2:
//            continuous requests at one QoS with weights (including 0), shares counted over many
//            cycles must match weight / sum, and every run of consecutive grants must be the
//            requester's weight. Phase 3: QoS starvation without aging, then aging promotion of
//            the low-QoS requesters. Phase 4: limits 0, 1, 2 and 4, four requesters always
//            requesting at distinct QoS: with every grant taken no wait exceeds the limit plus
//            N cycles; with grants taken at random no aged request sees more than N - 1 taken
//            grants of others; every requester is granted.
// Result   : TEST PASSED tb_axl_wrr_arb / TEST FAILED tb_axl_wrr_arb: reason; cycle watchdog.
// -----------------------------------------------------------------------------------------------
module tb_axl_wrr_arb;

  localparam int unsigned N = 4;
  localparam int unsigned QosW = 4;
  localparam int unsigned Watchdog = 200000;
  localparam logic [7:0] BoundLimits[4] = '{8'd0, 8'd1, 8'd2, 8'd4};

  logic                     clk;
  logic                     rst_n;
  logic [N-1:0]             req;
  logic [N-1:0]             mask;    // waiting requesters masked outside the arbiter
  logic [N-1:0]             pend;
  logic [N-1:0]             old;
  logic [N-1:0][QosW-1:0]   qos;
  logic [N-1:0][3:0]        weight;
  logic [7:0]               aging_limit;
  logic                     advance;
  logic [N-1:0]             gnt;
  logic [1:0]               gnt_idx;
  logic                     valid;
  int                       errors;
  longint unsigned          cycle;
  int unsigned              wait_cnt [N];  // model: cycles waited without a taken grant

  axl_wrr_arb #(
    .N(N)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_i        (req),
    .pend_i       (pend),
    .qos_i        (qos),
    .weight_i     (weight),
    .aging_limit_i(aging_limit),
    .advance_i    (advance),
    .gnt_o        (gnt),
    .gnt_idx_o    (gnt_idx),
    .valid_o      (valid),
    .old_o        (old)
  );

  assign pend = req | mask;

  initial begin : clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  // Checks of one cycle (inputs applied, before the edge); returns the granted index or -1.
  task automatic check_cycle(output int idx);
    int          max_q;
    int          aged_idx;
    idx = -1;
    #0.1ns;
    if (!$onehot0(gnt)) fail($sformatf("grant %b not one-hot", gnt));
    if ((gnt & ~req) != '0) fail($sformatf("grant %b without request %b", gnt, req));
    if (valid !== (req != '0)) fail($sformatf("valid %b with requests %b", valid, req));
    if ((req != '0) && (gnt == '0)) fail("requests but no grant");
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) idx = i;
    end
    if ((idx >= 0) && (int'(gnt_idx) != idx)) fail($sformatf("gnt_idx %0d grant %b", gnt_idx, gnt));
    for (int i = 0; i < N; i++) begin
      if (old[i] !== (wait_cnt[i] > aging_limit))
        fail($sformatf("old %b, requester %0d waited %0d", old, i, wait_cnt[i]));
    end
    // model: the aged requester that has waited longest first, ties by lowest index
    aged_idx = -1;
    for (int i = 0; i < N; i++) begin
      if (req[i] && (wait_cnt[i] > aging_limit)
          && ((aged_idx < 0) || (wait_cnt[i] > wait_cnt[aged_idx])))
        aged_idx = i;
    end
    max_q = 0;
    for (int i = 0; i < N; i++) begin
      if (req[i] && (int'(qos[i]) > max_q)) max_q = int'(qos[i]);
    end
    if (aged_idx >= 0) begin
      if (idx != aged_idx)
        fail($sformatf(
             "aged %0d (waited %0d) not granted, grant %0d", aged_idx, wait_cnt[aged_idx], idx));
    end else if (idx >= 0) begin
      if (int'(qos[idx]) != max_q)
        fail($sformatf("grant %0d qos %0d below max %0d", idx, qos[idx], max_q));
    end
  endtask

  // Advances the model's wait counters at the edge.
  task automatic step(input int idx);
    @(posedge clk);
    for (int i = 0; i < N; i++) begin
      if (!pend[i] || (advance && (idx == i))) wait_cnt[i] = 0;
      else wait_cnt[i]++;
    end
    @(negedge clk);
  endtask

  task automatic phase_random(int unsigned cycles);
    int idx;
    int unsigned promoted;
    int unsigned masked_aged;
    promoted = 0;
    masked_aged = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      if ((c % 2000) == 0) aging_limit = 8'($urandom_range(0, 40));
      for (int i = 0; i < N; i++) begin
        // requests persist until granted most of the time (as queue heads do)
        if (!req[i] || (($urandom % 100) < 10)) req[i] = (($urandom % 100) < 60);
        if (($urandom % 100) < 5) qos[i] = QosW'($urandom_range(0, 3));
        if (($urandom % 100) < 2) weight[i] = 4'($urandom);
        // a masked requester (a request held back outside the arbiter) keeps waiting
        mask[i] = !req[i] && (wait_cnt[i] > 0) && (($urandom % 100) < 60);
      end
      advance = (($urandom % 100) < 70);
      check_cycle(idx);
      for (int i = 0; i < N; i++) begin
        if (req[i] && (wait_cnt[i] > aging_limit)) promoted++;
        if (mask[i] && (wait_cnt[i] > aging_limit)) masked_aged++;
      end
      step(idx);
      if (advance && idx >= 0) req[idx] = (($urandom % 100) < 50);
    end
    mask = '0;
    if (promoted < 50) fail($sformatf("random phase: only %0d aged cycles", promoted));
    if (masked_aged < 50) fail($sformatf("random phase: only %0d masked aged cycles", masked_aged));
  endtask

  // All request at one QoS; grants counted per requester and per run.
  task automatic phase_shares(logic [N-1:0][3:0] w, int unsigned cycles);
    int unsigned count [N];
    int unsigned eff [N];
    int unsigned sum;
    int          idx;
    int          prev;
    int unsigned run;
    weight      = w;
    qos         = '0;
    req         = '1;
    advance     = 1'b1;
    aging_limit = 8'd255;
    sum  = 0;
    prev = -1;
    run  = 0;
    for (int i = 0; i < N; i++) begin
      count[i] = 0;
      eff[i]   = (w[i] == 0) ? 1 : int'(w[i]);
      sum += eff[i];
    end
    // settle: the first run may be a partial one
    for (int unsigned c = 0; c < 2 * sum; c++) begin
      check_cycle(idx);
      step(idx);
    end
    for (int unsigned c = 0; c < cycles; c++) begin
      check_cycle(idx);
      if (idx < 0) begin
        fail("no grant with all requesting");
      end else begin
        count[idx]++;
        if (idx == prev) begin
          run++;
        end else begin
          if ((prev >= 0) && (run != eff[prev]) && (c > sum)) begin
            fail($sformatf("requester %0d kept grant %0d times, weight %0d", prev, run, eff[prev]));
          end
          if ((prev >= 0) && (idx != (prev + 1) % N)) begin
            fail($sformatf("pointer moved from %0d to %0d", prev, idx));
          end
          run = 1;
        end
        prev = idx;
      end
      step(idx);
    end
    for (int i = 0; i < N; i++) begin
      real share;
      real expect_share;
      share        = real'(count[i]) / real'(cycles);
      expect_share = real'(eff[i]) / real'(sum);
      if ((share < expect_share - 0.01) || (share > expect_share + 0.01)) begin
        fail($sformatf("requester %0d share %f expected %f", i, share, expect_share));
      end
    end
  endtask

  // 0 and 1 at QoS 3, 2 and 3 at QoS 1: without aging the low ones never win; with a limit of
  // 10 each is granted after waiting 11 cycles.
  task automatic phase_qos();
    int          idx;
    int unsigned low_grants;
    weight      = {4'd1, 4'd1, 4'd2, 4'd1};
    qos         = {4'd1, 4'd1, 4'd3, 4'd3};
    req         = '1;
    advance     = 1'b1;
    aging_limit = 8'd255;
    low_grants  = 0;
    for (int unsigned c = 0; c < 200; c++) begin
      check_cycle(idx);
      if (idx >= 2) low_grants++;
      step(idx);
    end
    if (low_grants != 0) fail($sformatf("low QoS granted %0d times without aging", low_grants));
    aging_limit = 8'd10;
    low_grants  = 0;
    for (int unsigned c = 0; c < 1200; c++) begin
      check_cycle(idx);
      if (idx >= 2) begin
        low_grants++;
        // the first grants after the switch go to requests that waited the whole first part
        if ((c >= 20) && (wait_cnt[idx] != 11))
          fail($sformatf("low QoS %0d granted after %0d cycles", idx, wait_cnt[idx]));
      end
      step(idx);
    end
    if (low_grants < 150) fail($sformatf("aging promoted only %0d grants", low_grants));
  endtask

  // Four requesters always requesting at QoS 15, 14, 13 and 0 with one aging limit: the wait
  // of every request is bounded by the aging rule (Common cells chapter): once aged, only older
  // aged requests go first, so with every grant taken none waits more than limit + N cycles, and
  // with grants taken at random an aged request sees at most N - 1 taken grants of others.
  task automatic phase_bound(logic [7:0] limit, bit random_take, int unsigned cycles);
    int          idx;
    int unsigned worst [N];
    int unsigned passed [N];   // taken grants of others since the request became aged
    int unsigned grants [N];
    weight      = '0;
    qos         = {4'd0, 4'd13, 4'd14, 4'd15};
    req         = '1;
    aging_limit = limit;
    for (int i = 0; i < N; i++) begin
      worst[i]  = 0;
      passed[i] = 0;
      grants[i] = 0;
    end
    for (int unsigned c = 0; c < cycles; c++) begin
      advance = !random_take || (($urandom % 100) < 50);
      check_cycle(idx);
      for (int i = 0; i < N; i++) begin
        if (wait_cnt[i] > worst[i]) worst[i] = wait_cnt[i];
        if ((wait_cnt[i] > limit) && advance && (idx >= 0) && (idx != i)) passed[i]++;
        if (passed[i] > N - 1) begin
          fail($sformatf("limit %0d: aged %0d passed by %0d grants", limit, i, passed[i]));
          passed[i] = 0;
        end
      end
      if (advance && (idx >= 0)) begin
        grants[idx]++;
        passed[idx] = 0;
      end
      step(idx);
    end
    for (int i = 0; i < N; i++) begin
      if (grants[i] == 0) fail($sformatf("limit %0d: requester %0d never granted", limit, i));
      if (!random_take && (worst[i] > int'(limit) + N))
        fail($sformatf("limit %0d: requester %0d waited %0d cycles", limit, i, worst[i]));
    end
    $display("bound: limit %0d, %s grants: grants %0d %0d %0d %0d, worst waits %0d %0d %0d %0d",
             limit, random_take ? "random" : "all taken", grants[0], grants[1], grants[2],
             grants[3], worst[0], worst[1], worst[2], worst[3]);
    req = '0;
    step(-1);
  endtask

  initial begin : main
    errors      = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    req         = '0;
    mask        = '0;
    qos         = '0;
    weight      = '0;
    aging_limit = 8'd255;
    advance     = 1'b0;
    for (int i = 0; i < N; i++) wait_cnt[i] = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    phase_random(20000);
    req = '0;
    step(-1);
    phase_shares({4'd4, 4'd3, 4'd2, 4'd1}, 10000);
    phase_shares({4'd5, 4'd2, 4'd1, 4'd0}, 10000);
    phase_shares({4'd15, 4'd1, 4'd15, 4'd7}, 10000);
    req = '0;
    step(-1);
    phase_qos();
    req = '0;
    step(-1);
    foreach (BoundLimits[k]) begin
      phase_bound(BoundLimits[k], 1'b0, 2000);
      phase_bound(BoundLimits[k], 1'b1, 2000);
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_wrr_arb");
    end else begin
      $display("TEST FAILED tb_axl_wrr_arb: %0d mismatches", errors);
    end
    $finish;
  end

  initial begin : watchdog
    wait (cycle == longint'(Watchdog));
    $display("TEST FAILED tb_axl_wrr_arb: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
