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
//            (an open read counts with its age), and at least min_done complete. miss_bound does
//            not grow with the clean (Test plan, maint_miss).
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
    int unsigned   drain;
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
    bpm = DV_CFG.num_banks / NM;
    drain = MEM_LAT + env.dram[0].b_delay_max +
      (DV_CFG.num_wb * bpm * axl_mem_beats(DV_CFG) * 100 + wr_pct - 1) / wr_pct;
    miss_bound = 2 * (MEM_LAT + MISS_FIGURE) + drain;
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
