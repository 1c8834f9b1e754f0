// -----------------------------------------------------------------------------------------------
// axl_test_maint_miss -- demand misses beside a whole-cache clean of a dirty cache
// (requirements, Maintenance engine: it runs beside live traffic; Architecture, Flow control and
// deadlock freedom: no request waits on a resource held by a younger one; Bank chapter,
// Maintenance operations: maintenance has a guaranteed share, not strict priority).
// Function : partition 0 gets the lower half of the ways, and full-line writes to 5% more lines
//            than they hold leave them all dirty. Port 1 keeps RD_OUT one-beat reads of
//            never-touched lines outstanding, first alone (figure printed), then beside a CLEAN
//            of the whole cache; the window runs from the push to the maintenance interrupt, or
//            with +MAINT_MISS_WR_PCT=n (n < 100) the memory's AW and W channels are ready n% of
//            the cycles for SLOW_WINDOW cycles. Checks: data (scoreboards, final image); the
//            clean completes within its budget (interrupt, IRQ_STATUS.MAINT, MAINT_STATUS idle,
//            DONE_COUNT advanced); every read of the window completes within miss_bound cycles
//            (an open read counts with its age), and at least min_done complete. miss_bound is
//            the worst-case schedule of the Test plan (maint_miss), which does not grow with the
//            clean.
// Latency  : DRAM model latency 100 cycles, B delay up to b_delay_max.
// Handshake: the maintenance driver (registers), the interrupt level from the top.
// -----------------------------------------------------------------------------------------------
class axl_test_maint_miss extends axl_test_base;
  localparam bit [11:0] R_PART_WAY_MASK0 = 12'h040;
  localparam bit [11:0] R_IRQ_STATUS = 12'h120;
  localparam bit [11:0] R_IRQ_ENABLE = 12'h124;
  localparam bit [31:0] IRQ_MAINT = 32'h0000_0002;
  localparam bit [4:0] USER_NOPF = 5'b01_000;  // AxUSER: hint 1 (no prefetch), partition 0
  localparam int unsigned MEM_LAT = 100;
  localparam int unsigned MISS_FIGURE = 20;  // unloaded miss: memory latency plus 20 cycles
  localparam int unsigned FIGURE_HALF_BEATS = 2;  // beats of the figure's critical half (128 bit)
  // Pipeline edges of the eviction entry schedule (Test plan, maint_miss): S2 grant to the first
  // W beat read (S3, S4 writes the entry, its request from registers, the first beat two cycles
  // after the handshake); B handshake to the release event (B registered and steered); release
  // event to S2 of the woken operation (S0 the next cycle, S1, S2)
  localparam int unsigned WB_W_START = 5;
  localparam int unsigned WB_B_STEER = 1;
  localparam int unsigned WB_WAKE_S2 = 3;
  localparam int unsigned MAX_WB_TRK = 16;  // tracker entries: twice the data slots, at most 16
  localparam int unsigned RD_PORT = 1;
  localparam int unsigned RD_OUT = 4;
  localparam int unsigned N_UNLOADED = 48;  // reads before the clean
  localparam int unsigned SLOW_WINDOW = 12000;
  localparam bit [39:0] WR_BASE = 40'h06_0000_0000;
  localparam bit [39:0] RD_BASE = 40'h07_0000_0000;
  localparam int unsigned RD_SPAN_LINES = 1 << 20;  // 64 MiB of never-touched lines

  int unsigned wr_pct;
  int unsigned miss_bound;
  int unsigned min_done;
  bit          rd_stop;
  int unsigned rd_sent;
  axl_axi_txn  rd_txn[$];
  bit          rd_used[bit [33:0]];
  int unsigned aw_at[longint];  // AW handshakes of all manager ports by the end of each cycle
  bit          aw_stop;

  function new(axl_env e);
    super.new("maint_miss", e);
    max_cycles = 160000;
    do_readback = 1'b0;
  endfunction

  function bit [39:0] fresh_line();
    bit [33:0] la;
    do la = RD_BASE[39:6] + 34'($urandom_range(RD_SPAN_LINES - 1, 0)); while (rd_used.exists(la));
    rd_used[la] = 1'b1;
    return {la, 6'd0};
  endfunction

  task reader();
    axl_axi_txn t;
    rd_sent = 0;
    while (!rd_stop) begin
      t = mk(1'b0, RD_PORT, int'(rd_sent % 16), fresh_line(), 0, max_size, AXL_BURST_INCR);
      t.user = USER_NOPF;
      env.send_throttled(t, RD_OUT);
      rd_txn.push_back(t);
      rd_sent++;
    end
  endtask

  // AW handshakes of the manager ports, every cycle from the push until the last read is done
  task aw_sampler();
    int unsigned n;
    while (!aw_stop) begin
      n = 0;
      foreach (env.dram[m]) n += env.dram[m].n_aw;
      aw_at[env.cycle()] = n;
      env.wait_cycles(1);
    end
  endtask

  // Diagnosis of the slowest read issued in cycles [a, b], once all have completed: the
  // write-backs issued during its wait (each an eviction entry granted) and the younger reads
  // that completed before it, of them those slower than no_wait (which waited for something)
  function void show_worst(longint a, longint b, int unsigned no_wait);
    longint      l;
    longint      worst;
    int          wi;
    int unsigned n_young;
    int unsigned n_young_slow;
    worst = -1;
    wi = -1;
    foreach (rd_txn[i]) begin
      if (rd_txn[i].t_issue < a || rd_txn[i].t_issue > b || !rd_txn[i].closed) continue;
      l = rd_txn[i].t_first - rd_txn[i].t_issue;
      if (l > worst) begin
        worst = l;
        wi = i;
      end
    end
    if (wi < 0 || !aw_at.exists(rd_txn[wi].t_issue) || !aw_at.exists(rd_txn[wi].t_first)) begin
      $display("maint_miss: no slowest read with sampled write-backs to show");
      return;
    end
    n_young = 0;
    n_young_slow = 0;
    for (int i = wi + 1; i < rd_txn.size(); i++) begin
      if (!rd_txn[i].closed || rd_txn[i].t_first >= rd_txn[wi].t_first) continue;
      n_young++;
      if (rd_txn[i].t_first - rd_txn[i].t_issue > longint'(no_wait)) n_young_slow++;
    end
    $display("maint_miss: slowest read issued at %0d, %0d cycles: %0d write-backs issued %s",
             rd_txn[wi].t_issue, worst, aw_at[rd_txn[wi].t_first] - aw_at[rd_txn[wi].t_issue],
             $sformatf("meanwhile, %0d younger reads done before it (%0d over %0d cycles)",
                       n_young, n_young_slow, no_wait));
  endfunction

  // Reads issued in [a, now]: completed ones in it, and the worst of their latencies (issue to
  // first R beat) and of the ages of those still open
  function void window(longint a, output int unsigned n_done, output longint worst,
                       output int unsigned n_open);
    longint now;
    longint l;
    now = env.cycle();
    n_done = 0;
    n_open = 0;
    worst = 0;
    foreach (rd_txn[i]) begin
      if (rd_txn[i].t_issue < a) continue;
      if (rd_txn[i].closed) begin
        n_done++;
        l = rd_txn[i].t_first - rd_txn[i].t_issue;
      end else begin
        n_open++;
        l = now - rd_txn[i].t_issue;
      end
      if (l > worst) worst = l;
    end
  endfunction

  // Worst-case schedule of one bank's eviction entries while the clean and RD_OUT misses all want
  // them (Test plan, maint_miss): the latest S2 grant, counted from the park of a miss whose
  // victim is dirty, by which the bank has made n_grant grants. Grant j takes a tracker entry
  // once the entry of grant j - n_trk has its B (tracker entries free in allocation order) and a
  // data slot once the entry of grant j - n_slot has sent its last W beat (W leaves in allocation
  // order); entries 1 - n_trk to 0 are those held at the park, the n_slot newest still sending
  // their W beats. line_w: W cycles of one line of the bank, with the lines of the other banks of
  // its manager port that round-robin puts between two of them; wake: release event to S2.
  function real entry_schedule(int n_grant, int n_trk, int n_slot, real line_w, real b_rtt,
                               real wake);
    real w_end[];  // last W beat of entry j, at index j + n_trk - 1
    real rel[];  // release event of its tracker entry
    real g;
    real t;
    w_end = new[n_trk + n_grant];
    rel = new[n_trk + n_grant];
    for (int k = 0; k < n_trk; k++) begin
      if (k < n_trk - n_slot) w_end[k] = -1.0;
      else w_end[k] = real'(WB_W_START) + real'(k - (n_trk - n_slot) + 1) * line_w;
      rel[k] = w_end[k] + b_rtt;
    end
    g = 0.0;
    for (int j = 1; j <= n_grant; j++) begin
      int e;
      e = j + n_trk - 1;  // index of grant j
      // the tracker entry of grant j - n_trk and the data slot of grant j - n_slot
      g = rel[e-n_trk];
      t = w_end[e-n_slot] + 1.0;
      if (t > g) g = t;
      g += wake;
      // its own W beats, or those after the previous entry's
      w_end[e] = g + real'(WB_W_START) + line_w;
      t = w_end[e-1] + line_w;
      if (t > w_end[e]) w_end[e] = t;
      rel[e] = w_end[e] + b_rtt;
    end
    return g;
  endfunction

  // Wait for the maintenance interrupt to rise past n0 rises, at most budget cycles
  task wait_irq(int n0, longint budget, output bit ok);
    longint t0;
    t0 = env.cycle();
    ok = 1'b0;
    while (env.cycle() - t0 < budget) begin
      if (g_irq_maint_rises > n0) begin
        ok = 1'b1;
        break;
      end
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    int unsigned   half;
    int unsigned   n_lines;
    int unsigned   bpm;
    int unsigned   beats;
    int unsigned   n_trk;
    real           line_w;
    real           wait_entry;
    int unsigned   n_done;
    int unsigned   n_open;
    int unsigned   done0;
    int unsigned   done1;
    longint        worst;
    longint        t_push;
    longint        t_end;
    longint        budget;
    longint        t_busy;
    bit            ok;
    bit            err;
    int            irq0;
    bit [31:0]     d;
    axl_maint_ctl::cmd_t c;
    axl_axi_txn    t;
    wr_pct = 100;
    void'($value$plusargs("MAINT_MISS_WR_PCT=%d", wr_pct));
    if (wr_pct == 0 || wr_pct > 100) wr_pct = 100;
    set_backpressure(100, 100, 0);
    set_dram(MEM_LAT, 1'b0, 100);
    half = DV_CFG.num_ways / 2;
    n_lines = int'(DV_CAPACITY / 64 / 2);
    n_lines += n_lines / 20;
    // The bound (Test plan, maint_miss): the unloaded miss, corrected for the beats of a critical
    // half; the refill bursts of the port's other misses ahead on R; the wait for the grant of an
    // eviction entry: 2 x RD_OUT grants, the miss and the older misses each after at most one
    // maintenance grant. Each miss holds an MSHR, so the MSHRs never run short.
    check(RD_OUT <= DV_CFG.num_mshr, $sformatf(
          "%0d reads outstanding but %0d MSHRs a bank", RD_OUT, DV_CFG.num_mshr));
    bpm = DV_CFG.num_banks / NM;
    beats = axl_mem_beats(DV_CFG);
    n_trk = (2 * DV_CFG.num_wb > MAX_WB_TRK) ? MAX_WB_TRK : 2 * DV_CFG.num_wb;
    line_w = real'(bpm * beats) * 100.0 / real'(wr_pct);
    wait_entry = entry_schedule(int'(2 * RD_OUT), int'(n_trk), int'(DV_CFG.num_wb), line_w,
                                real'(MEM_LAT + env.dram[0].b_delay_max + WB_B_STEER),
                                real'(WB_WAKE_S2 + 2 * RD_OUT - 1));
    miss_bound = MEM_LAT + MISS_FIGURE + beats / 2 - FIGURE_HALF_BEATS + (RD_OUT - 1) * beats +
      int'($ceil(wait_entry));
    $display("maint_miss: bound %0d cycles, of them %0.1f for %0d eviction entry grants (%0d %s",
             miss_bound, wait_entry, 2 * RD_OUT, n_trk,
             $sformatf("tracker entries, %0d data slots, %0.1f W cycles a line)", DV_CFG.num_wb,
                       line_w));
    // dirty: partition 0 in the lower half of the ways, every line written whole
    reg_write(R_PART_WAY_MASK0, (32'd1 << half) - 1);
    for (int i = 0; i < int'(n_lines); i++) begin
      t = mk_line(1'b1, i % int'(NP), i % 16, WR_BASE + 40'(i) * 64);
      t.user = USER_NOPF;
      env.send_throttled(t, 16);
    end
    env.wait_idle();
    wait_dram_idle(20000, ok);
    check(ok, "DRAM models still busy after the writes");
    $display("maint_miss: %0d full-line writes of partition 0 (ways mask 0x%0h) done at %0d",
             n_lines, (32'd1 << half) - 1, env.cycle());
    // unloaded: the reads alone
    reg_write(R_IRQ_ENABLE, IRQ_MAINT);
    rd_stop = 1'b0;
    fork
      reader();
    join_none
    while (rd_sent < N_UNLOADED) env.wait_cycles(1);
    window(0, n_done, worst, n_open);
    $display("maint_miss: without the clean, %0d reads done, worst %0d cycles", n_done, worst);
    // the clean beside the reads
    mctl.read_done(done0);
    irq0 = g_irq_maint_rises;
    if (wr_pct < 100) foreach (env.dram[m]) env.dram[m].wr_ready_pct = int'(wr_pct);
    aw_stop = 1'b0;
    fork
      aw_sampler();
    join_none
    c = mctl.mk_all(axl_maint_ctl::K_CLEAN);
    mctl.push(c, err);
    check(!err, "MAINT_CMD push of the whole-cache clean answered PSLVERR");
    t_push = c.tq0;
    budget = 2 * longint'(half) * longint'(DV_CAPACITY / 64) / longint'(DV_CFG.num_ways) *
      longint'(axl_mem_beats(DV_CFG)) / longint'(NM) + 8000;
    if (wr_pct < 100) begin
      env.wait_cycles(SLOW_WINDOW);
      t_end = env.cycle();
      window(t_push, n_done, worst, n_open);
      foreach (env.dram[m]) env.dram[m].wr_ready_pct = -1;
      wait_irq(irq0, budget, ok);
    end else begin
      wait_irq(irq0, budget, ok);
      t_end = env.cycle();
      window(t_push, n_done, worst, n_open);
    end
    min_done = RD_OUT * int'((t_end - t_push) / longint'(miss_bound));
    min_done = (min_done > RD_OUT) ? min_done - RD_OUT : 1;
    $display("PERF maint_miss: write channel %0d%%, window %0d cycles (push at %0d): %0d %s",
             wr_pct, t_end - t_push, t_push, n_done,
             $sformatf("reads done, %0d open, worst %0d cycles (bound %0d, at least %0d reads)",
                       n_open, worst, miss_bound, min_done));
    check(ok, $sformatf(
          "the whole-cache clean did not complete within %0d cycles (no interrupt)", budget));
    check(worst <= longint'(miss_bound), $sformatf(
          "a miss beside the clean waited %0d cycles, bound %0d", worst, miss_bound));
    check(n_done >= min_done, $sformatf(
          "%0d misses completed beside the clean in %0d cycles, at least %0d expected",
          n_done,
          t_end - t_push,
          min_done
          ));
    rd_stop = 1'b1;
    env.wait_idle();
    aw_stop = 1'b1;
    show_worst(t_push, t_end, miss_bound - int'($ceil(wait_entry)));
    $display("maint_miss: clean done at %0d (%0d cycles after the push)", env.cycle(),
             env.cycle() - t_push);
    reg_read(R_IRQ_STATUS, d);
    check((d & IRQ_MAINT) != 0, $sformatf("IRQ_STATUS 0x%08h after the clean: MAINT not set", d));
    mctl.wait_done(longint'(budget), ok, t_busy);
    check(ok, "MAINT_STATUS still busy after the interrupt");
    mctl.read_done(done1);
    check(((done1 - done0) & 32'hFF) == 1, $sformatf(
          "MAINT_STATUS.DONE_COUNT advanced by %0d, expected 1", (done1 - done0) & 32'hFF));
  endtask
endclass
