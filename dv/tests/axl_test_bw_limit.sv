// -----------------------------------------------------------------------------------------------
// axl_test_bw_limit -- maximum of a partition's memory lines per regulation window.
// Function : 100-cycle memory, no backpressure. Port 0 (partition L = 1) and port 1 (partition
//            O = 0) send whole-line reads of random never-touched lines, 32 open each. L has
//            MAX = a quarter of one manager port's miss share per window, hard limit (+BW_SOFT=1:
//            soft); O is unregulated. With three ports or more, port 2 (partition 2 where it
//            exists) reads resident lines. Lines per window (AR and AW handshakes on the
//            manager ports by AxUSER, windows from the win_start pulses) over the windows after
//            warm-up. Hard: every window of L within 5% of MAX (the figure) and within MAX plus
//            the chapter's overshoot bound; O at least 0.8 of a manager port's share (or of what
//            the limit leaves, if less); the hitting port at least 0.85 beats a cycle (Gateway,
//            the figure of hits beside misses; printed elsewhere); BW_STATUS shows HOLD of L
//            and no DEMOTE. Soft: L above MAX by more than 5% on average (it is
//            only demoted), BW_STATUS shows DEMOTE and never HOLD of L. Both: BW_CHARGED of
//            every partition equals the manager ports' lines, BW_THROTTLED of L above 0 and of O
//            0, BW_WIN_COUNT advances by the windows seen, BW_WINDOW below 64 refused.
// Latency  : DRAM model latency 100 cycles.
// Handshake: data checked by the scoreboards; registers through the APB agent.
// -----------------------------------------------------------------------------------------------
class axl_test_bw_limit extends axl_test_bw_base;
  localparam real FIG_TOL = 0.05;  // the limited partition within 5% of its maximum
  localparam real OTHER_MIN = 0.8;  // of a manager port's share for the other partition
  localparam real HIT_MIN = 0.85;  // beats a cycle of the hitting port beside the misses
  localparam int unsigned WARMUP_WINS = 2;
  localparam int unsigned MEAS_WINS = 8;
  localparam int unsigned N_RES = 256;  // resident lines of the hitting port
  localparam int unsigned POLL = 97;  // cycles between BW_STATUS reads

  int          part_l;
  int          part_o;
  int          part_h;
  bit          soft_lim;
  int unsigned max_l;
  bit [39:0]   hit_base = 40'h00_0A00_0000;
  bit          saw_hold;
  bit          saw_demote;
  bit          polling;

  function new(axl_env e);
    super.new("bw_limit", e);
    part_l = 1;
    part_o = 0;
    part_h = (DV_CFG.num_parts > 2) ? 2 : 0;
    max_cycles = 400000;
    do_readback = 1'b0;
  endfunction

  task hit_reads(int p);
    int i;
    i = 0;
    while (!stop_traffic) begin
      env.send_throttled(mk_part_read(
                         p, i % 16, 34'(hit_base >> 6) + 34'($urandom_range(N_RES - 1, 0)), part_h),
                         32);
      i++;
    end
  endtask

  task poll_status();
    bit [31:0] st;
    while (polling) begin
      reg_read(R_BW_STATUS, st);
      if (st[part_l]) saw_hold = 1'b1;
      if (st[8+part_l]) saw_demote = 1'b1;
      check(!st[part_o] && !st[8+part_o], $sformatf(
            "BW_STATUS 0x%08h: the unregulated partition %0d is held or demoted", st, part_o));
      env.wait_cycles(POLL);
    end
  endtask

  // BW_WINDOW: a value below the specification's 64 cycles is refused and changes nothing
  task check_window_reg();
    bit [31:0] v;
    bit        err;
    reg_read(R_BW_WINDOW, v);
    check(v == 32'd4096, $sformatf("BW_WINDOW reads 0x%08h after reset, expected 4096", v));
    env.apb.write(R_BW_WINDOW, 32'd63, 4'hF, err);
    check(err, "BW_WINDOW write of 63 accepted (below the shortest window)");
    reg_read(R_BW_WINDOW, v);
    check(v == 32'd4096, $sformatf("BW_WINDOW reads 0x%08h after a refused write", v));
  endtask

  virtual task body();
    longint          t0;
    longint          t1;
    longint          tw;
    string           tag;
    longint          starts[$];
    int unsigned     nl[$];
    int unsigned     no[$];
    longint unsigned h0;
    real             avg_l;
    real             rate_o;
    real             need_o;
    real             hit_bw;
    int unsigned     bound;
    int unsigned     n_out;
    bit [31:0]       wc0;
    bit [31:0]       wc1;
    bit [31:0]       v;
    int              n_done;
    void'($value$plusargs("BW_SOFT=%d", soft_lim));
    tag = soft_lim ? " soft" : "";
    set_backpressure(100, 100, 0);
    set_dram(MEM_LAT, 1'b0, 100);
    foreach (env.dram[m]) env.dram[m].b_delay_max = 0;
    start_monitor();
    check_window_reg();
    // resident lines of the hitting port
    if (NP >= 3) begin
      for (int i = 0; i < int'(N_RES); i++) begin
        env.send_throttled(mk_part_read(2, i % 16, 34'(hit_base >> 6) + 34'(i), part_h), 16);
      end
      env.wait_idle();
    end
    // window and limit
    win_len = test_window();
    max_l = int'(0.25 * mport_share() * real'(win_len) + 0.5);
    bound = 2 * DV_CFG.num_banks * DV_CFG.num_mshr;
    set_window(win_len);
    set_part(part_l, !soft_lim, DV_CFG.num_mshr);
    set_limit(part_l, max_l, 0);
    env.wait_cycles(8);
    clear_counts();
    reg_read(R_BW_WIN_COUNT, wc0);
    tw = g_cycle;
    $display("%s: window %0d cycles, MAX %0d lines for partition %0d (%s limit), %s %0.4f", name,
             win_len, max_l, part_l, soft_lim ? "soft" : "hard", "manager port share lines/cycle",
             mport_share());
    // traffic
    stop_traffic = 1'b0;
    polling = 1'b1;
    n_done = 0;
    fork
      begin
        miss_reads(0, part_l, 1 << 30);
        n_done++;
      end
      begin
        miss_reads(1, part_o, 1 << 30);
        n_done++;
      end
      begin
        if (NP >= 3) hit_reads(2);
        n_done++;
      end
      poll_status();
    join_none
    env.wait_cycles(int'(WARMUP_WINS * win_len));
    t0 = g_cycle;
    h0 = (NP >= 3) ? env.s_rbeats[2] : 0;
    env.wait_cycles(int'(MEAS_WINS * win_len) + 8);
    t1 = g_cycle;
    hit_bw = (NP >= 3) ? real'(env.s_rbeats[2] - h0) / real'(t1 - t0) : 0.0;
    stop_traffic = 1'b1;
    wait (n_done == 3);
    polling = 1'b0;
    env.wait_idle();
    env.wait_cycles(2 * POLL);
    // lines per window
    windows_in(t0, t1 - longint'(win_len), starts);
    check(starts.size() >= MEAS_WINS - 1, $sformatf(
          "%0d regulation windows seen in %0d cycles of %0d-cycle windows",
          starts.size(),
          t1 - t0,
          win_len
          ));
    lines_per_window(part_l, starts, nl);
    lines_per_window(part_o, starts, no);
    avg_l = 0.0;
    rate_o = 0.0;
    n_out = 0;
    foreach (nl[i]) begin
      $display("%s: window at cycle %0d: partition %0d %0d lines, partition %0d %0d lines", name,
               starts[i], part_l, nl[i], part_o, no[i]);
      avg_l += real'(nl[i]);
      rate_o += real'(no[i]);
      if (!soft_lim && (real'(nl[i]) > (1.0 + FIG_TOL) * real'(max_l)
                    || real'(nl[i]) < (1.0 - FIG_TOL) * real'(max_l))) begin
        n_out++;
      end
      if (!soft_lim) begin
        check(nl[i] <= max_l + bound, $sformatf(
              "window at cycle %0d: %0d lines of the hard-limited partition, MAX %0d plus %s %0d",
              starts[i],
              nl[i],
              max_l,
              "the chapter's overshoot bound",
              bound
              ));
      end
    end
    if (nl.size() > 0) begin
      avg_l /= real'(nl.size());
      rate_o /= real'(nl.size() * win_len);
    end
    need_o = total_share() - real'(max_l) / real'(win_len);
    if (need_o > mport_share()) need_o = mport_share();
    need_o *= OTHER_MIN;
    $display("PERF bw_limit%s: limited partition %0.1f lines per window (MAX %0d, %0d of %0d %s",
             tag, avg_l, max_l, n_out, nl.size(), "windows outside 5%)");
    $display("PERF bw_limit%s: other partition %0.4f lines per cycle (target >= %0.4f)", tag,
             rate_o, need_o);
    if (NP >= 3) begin
      $display("PERF bw_limit%s: hitting port %0.3f R beats per cycle (target >= %0.2f)", tag,
               hit_bw, HIT_MIN);
    end
    if (!soft_lim) begin
      check(n_out == 0, $sformatf(
            "%0d of %0d windows of the limited partition outside %0.0f%% of MAX %0d (%s %0.1f)",
            n_out,
            nl.size(),
            100.0 * FIG_TOL,
            max_l,
            "average",
            avg_l
            ));
      check(
        rate_o >= need_o, $sformatf(
        "other partition %0.4f lines per cycle beside the limited one, target %0.4f", rate_o, need_o
        ));
      // the hitting-port figure is the Gateway specification's (hits beside misses)
      if (NP >= 3 && PRESET_NAME == "gateway") begin
        check(hit_bw >= HIT_MIN, $sformatf(
              "hitting port %0.3f beats per cycle beside the held partition, target %0.2f",
              hit_bw,
              HIT_MIN
              ));
      end
      check(saw_hold, "BW_STATUS never showed HOLD of the hard-limited partition");
      check(!saw_demote, "BW_STATUS showed DEMOTE of the hard-limited partition");
    end else begin
      check(avg_l > (1.0 + FIG_TOL) * real'(max_l), $sformatf(
            "soft-limited partition %0.1f lines per window, not above MAX %0d: held, not demoted",
            avg_l,
            max_l
            ));
      check(saw_demote, "BW_STATUS never showed DEMOTE of the soft-limited partition");
      check(!saw_hold, "BW_STATUS showed HOLD of the soft-limited partition");
    end
    // registers against the manager ports
    check_charged();
    read_throttled(part_l, v);
    check(v > 0, "BW_THROTTLED of the limited partition is 0");
    read_throttled(part_o, v);
    check(v == 0, $sformatf("BW_THROTTLED of the unregulated partition is %0d", v));
    reg_read(R_BW_WIN_COUNT, wc1);
    tw = g_cycle - tw;
    check(wc1 - wc0 >= 32'(tw / longint'(win_len)) && wc1 - wc0 <= 32'(tw / longint'(win_len) + 2),
          $sformatf(
          "BW_WIN_COUNT advanced by %0d in %0d cycles of %0d-cycle windows", wc1 - wc0, tw, win_len
          ));
    // limits off again for the end of the test
    set_limit(part_l, UNLIMITED, 0);
  endtask
endclass
