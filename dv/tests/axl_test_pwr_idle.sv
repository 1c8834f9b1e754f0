// -----------------------------------------------------------------------------------------------
// axl_test_pwr_idle -- the idle timers (IDLE_LIMIT; Way power gating chapter, Idle timer).
// Function : prefetcher off; background traffic of partition 0 on every port, its mask
//            excluding ways wi and wk. Way wi holds lines of partition 1 and nothing touches
//            them: with IDLE_LIMIT = L its REQ becomes RET and the domain enters retention; the
//            retention request rises no sooner than L cycles after the way's last data array
//            access (power controller model's probe, within the two cycles the chapter allows)
//            and no later than L + SLACK; PWR_DONE, REQ and STATE RET. A read of one of its lines
//            then wakes it (data checked, REQ ON), and with no further access it enters RET
//            again after L idle cycles. Way wk holds lines of partition 2 (partition 1 on a
//            two-partition configuration, confined to wk for those lines) that are read every
//            L/4 cycles: it never leaves ON. Way w0 (timer 0, off) is never accessed and never
//            leaves ON. Writing IDLE_LIMIT again clears the count: rewritten every L/2 cycles,
//            a timer never expires. Protected ways: with one scratchpad way and its IDLE_LIMIT
//            set, the way stays ON. Timers back to 0 at the end, every way ON.
// Latency  : DRAM model latency 40 cycles.
// Handshake: APB through axl_pwr_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_pwr_idle extends axl_test_pwr_base;
  localparam int unsigned TAG_I = 32'h4600;
  localparam int unsigned TAG_K = 32'h4700;
  localparam int unsigned N_PER_BANK = 4;
  localparam int unsigned L = 1500;  // idle limit
  localparam int unsigned SLACK = 40;  // settle count, drain and handshake start
  localparam int unsigned EARLY = 2;  // the timer may count from up to two cycles after

  int unsigned wi;
  int unsigned wk;
  int unsigned w0;
  bit [33:0]   las_i[$];
  bit [33:0]   las_k[$];
  bit          keep_stop;
  int unsigned pk;  // partition of way wk's lines

  function new(axl_env e);
    super.new(e, "pwr_idle");
    wi = 1;
    wk = 2 % DV_CFG.num_ways;
    w0 = 0;
  endfunction

  // Reads of way wk's lines every L/4 cycles until stopped
  task keep_busy();
    axl_axi_txn t;
    int         i;
    i = 0;
    while (!keep_stop) begin
      t = mk_line(1'b0, 0, 28, {las_k[i%las_k.size()], 6'd0});
      t.user = 5'(pk);
      env.send(t);
      i++;
      env.wait_cycles(L / 4);
    end
  endtask

  // Wait for the retention request of wi (SoC side) to rise; checks its time against the
  // later of the way's last access and the IDLE_LIMIT write (between t_set_lo and t_set_hi:
  // the write clears the count); ok = 0 on time-out
  task wait_idle_ret(string what, longint t_set_lo, longint t_set_hi, output bit ok);
    longint t0;
    longint t_lo;
    longint t_hi;
    t0 = env.cycle();
    ok = 1'b0;
    while (env.cycle() - t0 < longint'(4 * L)) begin
      if (axl_pwr_soc::state[wi] != axl_pwr_soc::SOC_ON) begin
        ok = 1'b1;
        break;
      end
      @(posedge env.s_vif[0].clk);
    end
    check(ok, $sformatf("%s: way %0d never left ON with IDLE_LIMIT %0d", what, wi, L));
    if (!ok) return;
    t_lo = (axl_pwr_soc::t_last_acc[wi] > t_set_lo) ? axl_pwr_soc::t_last_acc[wi] : t_set_lo;
    t_hi = (axl_pwr_soc::t_last_acc[wi] > t_set_hi) ? axl_pwr_soc::t_last_acc[wi] : t_set_hi;
    check(
      env.cycle() - t_lo + longint'(EARLY) >= longint'(L) &&
              env.cycle() - t_hi <= longint'(L + SLACK),
      $sformatf(
      "%s: retention request of way %0d %0d cycles after its last access or timer write %s",
      what,
      wi,
      env.cycle() - t_hi,
      $sformatf(
        "(%0d to %0d), limit %0d", t_lo, t_hi, L
      )
      ));
    axl_cov_points::pwr(axl_cov_points::PW_IDLE_RET);
  endtask

  // The idle entry of wi completed: PWR_DONE, REQ and STATE RET
  task idle_done(string what);
    bit ok;
    wait_pwr_done(pwr_wait, ok);
    check(ok, {what, ": no PWR_DONE after the idle entry"});
    pctl.asked[wi] = 2'(AXL_WAY_RET);  // hardware set REQ to RET
    env.model.set_way_pwr(wi, 2'(AXL_WAY_RET));
    axl_pwr_soc::sw_req[wi] = 2'(AXL_WAY_RET);
    state_check(what);
    soc_check(what);
    pwr_irq_ack(what);
  endtask

  virtual task body();
    bit          ok;
    bit          err;
    bit [1:0]    req;
    bit [1:0]    cur;
    bit          busy;
    bit          wake;
    longint      t0;
    longint      t_set_lo;
    longint      t_set_hi;
    axl_axi_txn  t;
    pf_enable(1'b0);
    pwr_irq_setup();
    set_dram(40, 1'b0, 100);
    axl_pwr_soc::clear_counts();
    pk = (DV_CFG.num_parts > 2) ? 2 : 1;
    set_mask(P_BG, all_ways() & ~(16'(1) << wi) & ~(16'(1) << wk) & ~(16'(1) << w0));
    for (int p = 1; p < int'(DV_CFG.num_parts); p++) set_mask(p, 16'(1) << wi);
    way_lines(TAG_I, N_PER_BANK, las_i);
    write_lines(las_i, 5'd1);
    set_mask(pk, 16'(1) << wk);
    if (pk == 1) set_mask(1, 16'(1) << wk);
    way_lines(TAG_K, N_PER_BANK, las_k);
    write_lines(las_k, 5'(pk));
    bg_start();
    keep_stop = 1'b0;
    fork
      keep_busy();
    join_none
    // timers of wi and wk; w0's stays 0
    pctl.idle_set(wk, L);
    t_set_lo = env.cycle();
    pctl.idle_set(wi, L);
    t_set_hi = env.cycle();
    wait_idle_ret("first idle entry", t_set_lo, t_set_hi, ok);
    if (ok) idle_done("first idle entry");
    // a demand read wakes it, then it returns to RET after L idle cycles
    t = mk_line(1'b0, 1 % int'(NP), 29, {las_i[0], 6'd0});
    t.user = 5'd1;
    env.send(t);
    wait (t.closed);
    read_expect(las_i[0:0], 5'd1, "the line that woke the way");
    pctl.state(wi, req, cur, busy, wake);
    check(req == 2'(AXL_WAY_ON) && cur == 2'(AXL_WAY_ON), $sformatf(
          "after the wake: way %0d REQ %s STATE %s",
          wi,
          axl_pwr_ctl::st_name(
            req
          ),
          axl_pwr_ctl::st_name(
            cur
          )
          ));
    pctl.asked[wi] = 2'(AXL_WAY_ON);
    env.model.set_way_pwr(wi, 2'(AXL_WAY_ON));
    axl_pwr_soc::sw_req[wi] = 2'(AXL_WAY_ON);
    pctl.wait_settled(pwr_wait, ok);
    reg_write(R_IRQ_CLEAR, IRQ_PWR_DONE);
    wait_idle_ret("second idle entry", 0, 0, ok);
    if (ok) idle_done("second idle entry");
    // wk kept busy and w0 without a timer: both ON throughout
    check(axl_pwr_soc::state[wk] == axl_pwr_soc::SOC_ON && hs(wk, axl_pwr_soc::HS_RET_ENTER) == 0,
          $sformatf("way %0d, accessed every %0d cycles, left ON", wk, L / 4));
    check(axl_pwr_soc::state[w0] == axl_pwr_soc::SOC_ON && hs(w0, axl_pwr_soc::HS_RET_ENTER) == 0,
          $sformatf("way %0d, idle limit 0, left ON", w0));
    keep_stop = 1'b1;
    // back to ON; a timer rewritten every L/2 cycles never expires
    go(wi, 2'(AXL_WAY_ON), "way back to ON", ok);
    pctl.idle_set(wk, 0);
    t0 = env.cycle();
    while (env.cycle() - t0 < longint'(4 * L)) begin
      pctl.idle_set(wi, L);
      env.wait_cycles(L / 2);
    end
    check(axl_pwr_soc::state[wi] == axl_pwr_soc::SOC_ON, $sformatf(
          "way %0d entered RET although its IDLE_LIMIT was rewritten every %0d cycles", wi, L / 2));
    pctl.idle_set(wi, 0);
    bg_end();
    ports_idle();
    // a protected way: the top way in the scratchpad, its timer set, stays ON
    if (DV_CFG.num_ways >= 4) begin
      mctl.sp_change(1, 400000, err, ok);
      check(!err && ok, "SP_WAYS = 1 not completed");
      reg_write(R_IRQ_CLEAR, axl_maint_ctl::IRQ_MAINT);
      pctl.idle_set(DV_CFG.num_ways - 1, 200);
      env.wait_cycles(2000);
      check(axl_pwr_soc::state[DV_CFG.num_ways-1] == axl_pwr_soc::SOC_ON, $sformatf(
            "scratchpad way %0d with IDLE_LIMIT 200 left ON", DV_CFG.num_ways - 1));
      pctl.idle_set(DV_CFG.num_ways - 1, 0);
      mctl.sp_change(0, 400000, err, ok);
      check(!err && ok, "SP_WAYS = 0 not completed");
      reg_write(R_IRQ_CLEAR, axl_maint_ctl::IRQ_MAINT);
    end
    all_on("end");
    set_mask(P_BG, all_ways());
    for (int p = 1; p < int'(DV_CFG.num_parts); p++) set_mask(p, all_ways());
    pwr_final_checks();
  endtask
endclass
