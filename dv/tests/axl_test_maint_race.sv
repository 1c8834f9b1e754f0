// -----------------------------------------------------------------------------------------------
// axl_test_maint_race -- a range clean overlapping live writes (required race).
// Function : rounds, each on its own range of lines: every line of the range is made dirty by
//            whole-line writes; then every port writes into the range without a pause (random
//            lines, whole-line and partial writes, narrow and unaligned bursts, some reads),
//            and while it does, a clean (even rounds) or clean-and-invalidate (odd rounds) of
//            the range is pushed; short ranges (fewer lines than sets per bank: the engine walks
//            line addresses) alternate with long ones (more: it walks sets). The writers stop a
//            while after the completion interrupt. The DRAM image of the range, taken at the
//            interrupt, must hold every write whose B came before the push (or a racing or later
//            value); every line read through the ports returns the newest data (scoreboards).
//            Overlaps are counted: writes into the range with their AW handshake after the push
//            and before the interrupt; each round needs MIN_ROUND of them and the test MIN_TOTAL.
// Latency  : DRAM model latency 100 cycles.
// Handshake: APB through axl_maint_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_maint_race extends axl_test_maint_base;
  localparam bit [33:0] RACE_LA = 34'h00_0020_0000;  // ranges: line address base
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned MIN_ROUND = 32;  // overlapping writes required per round
  localparam int unsigned MIN_TOTAL = 512;  // and over the test
  localparam int unsigned TAIL = 200;  // cycles the writers go on after the interrupt

  bit          w_stop;
  int          w_done;
  axl_axi_txn  w_txns[$];  // writes of the current round
  bit [33:0]   r_lo;
  bit [33:0]   r_hi;
  int unsigned n_overlap;

  function new(axl_env e);
    super.new(e, "maint_race");
    max_cycles = 1500000;
    n_overlap = 0;
  endfunction

  // Writes into [r_lo, r_hi] until stopped (a read now and then)
  task writer(int p);
    axl_axi_txn t;
    bit [33:0]  la;
    bit [39:0]  a;
    while (!w_stop) begin
      la = r_lo + 34'($urandom_range(int'(r_hi - r_lo), 0));
      a = {la, 6'd0};
      if ($urandom_range(99, 0) < 40) begin
        t = mk_line(1'b1, p, $urandom_range(7, 0), a);
      end else begin
        wr_pct = 85;
        t = rand_txn(p, {a[39:12], 12'd0}, {a[39:12], 12'd0} + 40'h1000);
        if (t.addr[39:6] < r_lo || t.addr[39:6] > r_hi) t = mk_line(1'b1, p, 1, a);
      end
      t.user[2:0] = 3'd0;
      env.send_throttled(t, 14);
      if (t.kind == axl_axi_txn::AXL_WR) w_txns.push_back(t);
    end
    w_done++;
  endtask

  task round(int r);
    bit [33:0]           las[$];
    axl_maint_ctl::cmd_t c;
    bit                  ok;
    int                  n;
    int unsigned         ov;
    bit                  long_range;
    long_range = (r % 4) >= 2;
    n = long_range ? 2 * int'(DV_CFG.sets_per_bank) : int'(DV_CFG.sets_per_bank) / 2;
    r_lo = RACE_LA + 34'(r) * 34'h1_0000;
    r_hi = r_lo + 34'(n - 1);
    line_run(r_lo, n, las);
    write_lines(las, 5'd0);
    w_txns.delete();
    w_stop = 1'b0;
    w_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        writer(pp);
      join_none
    end
    env.wait_cycles(100);
    c = mctl.mk_range(
      (r % 2 == 0) ? axl_maint_ctl::K_CLEAN : axl_maint_ctl::K_CLEAN_INV,
      {
        r_lo, 6'd0
      },
      {
        r_hi, 6'd63
      }
    );
    run_cmd(c, ok, 1'b1);
    env.wait_cycles(TAIL);
    w_stop = 1'b1;
    wait (w_done == int'(NP));
    ports_idle();
    ov = 0;
    foreach (w_txns[i]) begin
      if (w_txns[i].t_addr > c.tq1 && w_txns[i].t_addr < t_irq) begin
        ov++;
        env.cov.sample_race(axl_coverage::RACE_CLEAN_OVER_WRITES);
      end
    end
    n_overlap += ov;
    $display("maint_race: round %0d (%s, %0d lines): %0d writes, %0d overlapping the command", r,
             mctl.cmd_str(c), n, w_txns.size(), ov);
    check(ov >= MIN_ROUND, $sformatf(
          "round %0d: %0d writes overlapped the command, at least %0d required", r, ov, MIN_ROUND));
    // newest data through the ports (scoreboards)
    foreach (las[i]) env.send_throttled(mk_line(1'b0, i % int'(NP), 9, {las[i], 6'd0}), 16);
    ports_idle();
  endtask

  virtual task body();
    set_backpressure(85, 70, 10);
    set_dram(100, 1'b1, 95);
    irq_setup();
    for (int r = 0; r < int'(ROUNDS); r++) round(r);
    env.wait_idle();
    $display("maint_race: %0d overlapping writes in %0d rounds, %0d image bytes compared",
             n_overlap, ROUNDS, mctl.n_img_bytes);
    check(n_overlap >= MIN_TOTAL, $sformatf(
          "%0d writes overlapped the cleans, at least %0d required", n_overlap, MIN_TOTAL));
  endtask
endclass
