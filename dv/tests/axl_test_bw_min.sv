// -----------------------------------------------------------------------------------------------
// axl_test_bw_min -- minimum of a partition's memory lines per regulation window.
// Function : 100-cycle memory, no backpressure. Port 0 (partition N = 1) and every other port
//            (partition 0, unregulated) send whole-line reads of random never-touched lines,
//            32 open each. Phase A, no regulation: N's lines per window are printed (its share
//            among the ports). Phase B: N gets MIN above that share and within what one port
//            can take (the smallest of 0.6 of all manager ports' miss share, 1.5 times the
//            share of one port among all, 0.7 of one port's 32 reads over the miss time).
//            Over the windows after warm-up (windows from the win_start pulses, lines from the
//            AR and AW handshakes of the manager ports by AxUSER), every window of N must reach
//            95% of MIN (the figure). BW_STATUS must show BOOST of N, and never HOLD or DEMOTE;
//            BW_CHARGED of every partition equals the manager ports' lines.
// Latency  : DRAM model latency 100 cycles.
// Handshake: data checked by the scoreboards; registers through the APB agent.
// -----------------------------------------------------------------------------------------------
class axl_test_bw_min extends axl_test_bw_base;
  localparam real FIG_MIN = 0.95;  // of MIN, every window
  localparam int unsigned BASE_WINS = 3;
  localparam int unsigned WARMUP_WINS = 2;
  localparam int unsigned MEAS_WINS = 8;
  localparam int unsigned POLL = 97;

  int          part_n;
  int unsigned min_n;
  bit          saw_boost;
  bit          saw_limit;
  bit          polling;

  function new(axl_env e);
    super.new("bw_min", e);
    part_n = 1;
    max_cycles = 600000;
    do_readback = 1'b0;
  endfunction

  function real min_rate();
    real r;
    real a;
    r = 0.75 * total_share();
    a = 1.6 * total_share() / real'(NP);
    if (a < r) r = a;
    a = 0.75 * port_share();
    if (a < r) r = a;
    return r;
  endfunction

  task poll_status();
    bit [31:0] st;
    while (polling) begin
      reg_read(R_BW_STATUS, st);
      if (st[16+part_n]) saw_boost = 1'b1;
      if (st[part_n] || st[8+part_n]) saw_limit = 1'b1;
      env.wait_cycles(POLL);
    end
  endtask

  // Lines of partition N in the windows that start in [t0, t1)
  function void measure(longint t0, longint t1, string what, output real avg,
                        output int unsigned n_low);
    longint      starts[$];
    int unsigned nl[$];
    windows_in(t0, t1 - longint'(win_len), starts);
    lines_per_window(part_n, starts, nl);
    avg = 0.0;
    n_low = 0;
    foreach (nl[i]) begin
      $display("%s: %s: window at cycle %0d: partition %0d %0d lines", name, what, starts[i],
               part_n, nl[i]);
      avg += real'(nl[i]);
      if (real'(nl[i]) < FIG_MIN * real'(min_n)) n_low++;
    end
    if (nl.size() > 0) avg /= real'(nl.size());
    check(nl.size() > 0, $sformatf("%s: no whole regulation window measured", what));
  endfunction

  virtual task body();
    longint      t0;
    int unsigned n_low;
    int unsigned n_low_a;
    real         avg_a;
    real         avg_b;
    int          n_done;
    set_backpressure(100, 100, 0);
    set_dram(MEM_LAT, 1'b0, 100);
    foreach (env.dram[m]) env.dram[m].b_delay_max = 0;
    start_monitor();
    win_len = test_window();
    min_n = int'(min_rate() * real'(win_len) + 0.5);
    set_window(win_len);
    env.wait_cycles(8);
    clear_counts();
    $display("%s: window %0d cycles, MIN %0d lines for partition %0d against %0d %s", name,
             win_len, min_n, part_n, NP - 1, "ports of unregulated misses");
    stop_traffic = 1'b0;
    polling = 1'b1;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          miss_reads(pp, (pp == 0) ? part_n : 0, 1 << 30);
          n_done++;
        end
      join_none
    end
    // phase A: no regulation
    env.wait_cycles(int'(win_len));
    t0 = g_cycle;
    env.wait_cycles(int'(BASE_WINS * win_len) + 8);
    measure(t0, g_cycle, "without MIN", avg_a, n_low_a);
    // phase B: the minimum
    fork
      poll_status();
    join_none
    set_limit(part_n, UNLIMITED, min_n);
    env.wait_cycles(int'(WARMUP_WINS * win_len));
    t0 = g_cycle;
    env.wait_cycles(int'(MEAS_WINS * win_len) + 8);
    measure(t0, g_cycle, "with MIN", avg_b, n_low);
    stop_traffic = 1'b1;
    wait (n_done == int'(NP));
    polling = 1'b0;
    env.wait_idle();
    env.wait_cycles(2 * POLL);
    $display("PERF bw_min: partition %0d without MIN %0.1f lines per window (%0d windows %s",
             part_n, avg_a, BASE_WINS, "measured)");
    $display("PERF bw_min: partition %0d with MIN %0d: %0.1f lines per window, %0d of %0d %s",
             part_n, min_n, avg_b, n_low, MEAS_WINS, "windows below 95% (target: none)");
    check(avg_a < FIG_MIN * real'(min_n), $sformatf(
          "without MIN partition %0d already has %0.1f lines per window, MIN %0d: no test",
          part_n,
          avg_a,
          min_n
          ));
    check(n_low == 0, $sformatf(
          "%0d windows of the boosted partition below 95%% of MIN %0d (average %0.1f)",
          n_low,
          min_n,
          avg_b
          ));
    check(saw_boost, "BW_STATUS never showed BOOST of the partition under its minimum");
    check(!saw_limit, "BW_STATUS showed HOLD or DEMOTE of a partition without a maximum");
    check_charged();
    set_limit(part_n, UNLIMITED, 0);
  endtask
endclass
