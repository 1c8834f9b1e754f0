// -----------------------------------------------------------------------------------------------
// axl_test_xbar_aging -- a low-QoS port beside high-QoS ports on one bank under a small
//            AGING_LIMIT: its queue head must win within a few grants once aged.
// Function : N_LINES lines of one bank are made resident (whole-line writes), the prefetcher is
//            off, AGING_LIMIT is written (+AGING_LIMIT, default 1). For WINDOW cycles every port
//            but the highest keeps HIGH_OPEN one-line reads of those lines open at AxQOS 15,
//            14, 13 (port p at 15 - p), and the highest port keeps LOW_OPEN at AxQOS 0; no
//            backpressure. Checks: data by the scoreboards; the worst read latency (AR handshake
//            to last R beat) of the low port's reads sent in the window against the bound
//            (its terms are derived below, from the Registers chapter, AGING_LIMIT, the
//            Crossbars chapter and the Bank pipeline chapter); its reads completed in the window
//            at least 2 x (WINDOW / (bound + RESEND) - 1), what two reads open, each within the
//            bound, complete.
// Latency  : the reads are hits; no memory traffic in the window.
// Handshake: transactions through the environment; AGING_LIMIT and CTRL through the APB agent.
// -----------------------------------------------------------------------------------------------
class axl_test_xbar_aging extends axl_test_base;
  localparam bit [11:0] R_CTRL = 12'h018;  // CTRL.PF_ENABLE in bit 0
  localparam bit [11:0] R_AGING_LIMIT = 12'h02C;
  localparam int unsigned WINDOW = 2500;  // cycles of contention measured
  localparam int unsigned N_LINES = 64;  // resident lines of the bank, one a set
  localparam int unsigned HIGH_OPEN = 16;  // reads open on each high-QoS port
  localparam int unsigned LOW_OPEN = 2;  // reads open on the low-QoS port
  localparam int unsigned BANK = 0;
  localparam int unsigned LINE_TAG = 32'h1A0;
  // Terms of the bound, with L the limit and N the ports competing (AGING_LIMIT: cycles a
  // crossbar queue head may wait before it wins its bank's arbitration regardless of QoS):
  //   head wait H = L + 1 + (N - 1) x G: aged after L + 1 cycles of waiting, it wins within one
  //     grant to each other requester (each may have aged before it), G = 2 cycles a grant: the
  //     bank's response link carries a half line a cycle, so a line read takes two of its cycles;
  //   own queueing 2 x H: the port's other read to the bank may be the head before it;
  //   the bank's queues ahead of it: (input queue 2 + read data queue 8) x G;
  //   the unloaded hit path: 9 cycles to the first R beat, the line's other beats, and the beats
  //     of the port's other read on R before its own.
  localparam int unsigned GRANT_CYCLES = 2;  // response link cycles of one line
  localparam int unsigned BANK_IQ = 2;  // bank demand input queue entries
  localparam int unsigned BANK_RDQ = 8;  // bank read data queue lines
  localparam int unsigned HIT_FIRST = 9;  // unloaded read hit, AR to first R beat
  localparam int unsigned RESEND = 4;  // cycles from a read's last R beat to the next one's AR
  localparam int unsigned LOW_PORT = NP - 1;

  int unsigned limit = 1;
  int unsigned bound;
  bit          stop;
  bit [33:0]   lines[N_LINES];
  axl_axi_txn  sent[NP][$];  // reads sent per port

  function new(axl_env e);
    super.new("xbar_aging", e);
    max_cycles = 100000;
  endfunction

  function bit [3:0] qos_of(int p);
    return (p == int'(LOW_PORT)) ? 4'd0 : 4'(15 - p);
  endfunction

  // Reads of random resident lines on port p, open reads kept at n, until stop
  task reader(int p, int unsigned n);
    axl_axi_txn  t;
    int unsigned k;
    k = 0;
    while (!stop) begin
      t = mk_line(1'b0, p, int'(k % 8), {lines[$urandom_range(N_LINES - 1, 0)], 6'd0});
      t.qos = qos_of(p);
      while (!stop && env.sb[p].outstanding() >= n) @(posedge env.s_vif[0].clk);
      if (stop) break;
      env.send(t);
      sent[p].push_back(t);
      k++;
    end
  endtask

  virtual task body();
    int unsigned n;
    int unsigned beats;
    int unsigned head_wait;
    int unsigned min_low;
    int unsigned done_in[NP];
    longint      t0;
    longint      t1;
    longint      lat;
    longint      worst;
    longint      worst_hi[NP];
    bit [31:0]   v;
    int          n_done;
    if ($value$plusargs("AGING_LIMIT=%d", n)) limit = n;
    set_backpressure(100, 100, 0);
    set_dram(30, 1'b0, 100);
    reg_write(R_CTRL, 32'h0);
    // Bound (header)
    beats = AXL_LINE_BYTES / PBYTES;
    head_wait = limit + 1 + (NP - 1) * GRANT_CYCLES;
    bound = 2 * head_wait + (BANK_IQ + BANK_RDQ) * GRANT_CYCLES + HIT_FIRST + (beats - 1) + beats;
    min_low = 2 * (WINDOW / (bound + RESEND) - 1);
    // Resident lines of one bank, one a set
    foreach (lines[i]) lines[i] = line_at(BANK, i % DV_CFG.sets_per_bank, LINE_TAG);
    foreach (lines[i]) begin
      check(bank_of(lines[i]) == BANK, $sformatf("line %09h not in bank %0d", lines[i], BANK));
      env.send_throttled(mk_line(1'b1, i % int'(NP), i % 8, {lines[i], 6'd0}), 8);
    end
    env.wait_idle();
    reg_write(R_AGING_LIMIT, limit);
    reg_read(R_AGING_LIMIT, v);
    check(v == limit, $sformatf("AGING_LIMIT reads %0d after writing %0d", v, limit));
    $display("xbar_aging: AGING_LIMIT %0d, bank %0d, %0d ports: %0d reads open at QoS 15 down, %s",
             limit, BANK, NP, HIGH_OPEN,
             $sformatf("port %0d %0d at QoS 0; bound %0d cycles, at least %0d reads in %0d cycles",
                       LOW_PORT, LOW_OPEN, bound, min_low, WINDOW));
    // Contention window
    stop = 1'b0;
    n_done = 0;
    t0 = env.cycle();
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          reader(pp, (pp == int'(LOW_PORT)) ? LOW_OPEN : HIGH_OPEN);
          n_done++;
        end
      join_none
    end
    env.wait_cycles(WINDOW);
    t1 = env.cycle();
    stop = 1'b1;
    wait (n_done == int'(NP));
    env.wait_idle();
    // Figures
    worst = 0;
    foreach (done_in[p]) begin
      done_in[p] = 0;
      worst_hi[p] = 0;
      for (int i = 0; i < sent[p].size(); i++) begin
        if (sent[p][i].t_done < t1) done_in[p]++;
        lat = sent[p][i].t_done - sent[p][i].t_addr;
        if (lat > worst_hi[p]) worst_hi[p] = lat;
      end
    end
    worst = worst_hi[LOW_PORT];
    foreach (done_in[p]) begin
      $display("xbar_aging: port %0d (QoS %0d): %0d reads completed in %0d cycles, worst %0d %s",
               p, qos_of(p), done_in[p], t1 - t0, worst_hi[p], "cycles AR to last R");
    end
    $display("PERF xbar_aging: AGING_LIMIT %0d: port %0d worst read %0d cycles (bound %0d), %s",
             limit, LOW_PORT, worst, bound, $sformatf("%0d reads completed (at least %0d)",
                                                      done_in[LOW_PORT], min_low));
    check(worst <= longint'(bound), $sformatf(
          "AGING_LIMIT %0d: a read of port %0d at QoS 0 took %0d cycles, bound %0d",
          limit,
          LOW_PORT,
          worst,
          bound
          ));
    check(done_in[LOW_PORT] >= min_low, $sformatf(
          "AGING_LIMIT %0d: port %0d completed %0d reads in %0d cycles, at least %0d expected",
          limit,
          LOW_PORT,
          done_in[LOW_PORT],
          t1 - t0,
          min_low
          ));
    for (int p = 0; p < int'(NP); p++) begin
      check(done_in[p] > 0, $sformatf("port %0d completed no read in the window", p));
    end
  endtask
endclass
