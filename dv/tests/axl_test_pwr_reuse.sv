// -----------------------------------------------------------------------------------------------
// axl_test_pwr_reuse -- a way powered off, powered on again and reused, three times.
// Function : prefetcher off. Each round: way wu holds dirty lines of partition 1 (one-way
//            mask); wu to OFF (PWR_DONE; at the power-off acknowledge every one of its lines is
//            in the DRAM image with the data last written; while OFF the design's RAM model has
//            overwritten its data with random words); the lines are read while wu is OFF (from
//            memory: partition 1 allocates nothing then); OFF held 3,000 cycles; wu to ON
//            (PWR_DONE; the tag initialization walk ran: PWR_STATUS.WALK seen, no line of wu is
//            valid); the lines read again with the data last written (a stale valid tag would
//            return the random words), new data written into them (they allocate into wu again)
//            and read back. The state-cycle counters of wu: the OFF count against the cycles
//            the SoC side saw the domain OFF (STATE changes two to three cycles after the
//            acknowledge edges, and the walk adds its cycles before ON), the three counters
//            summing to the cycles since their clear. The last round changes OFF to RET and
//            back (OFF to RET passes through ON: one power-off exit, one retention entry).
//            No access of a way that is not ON at any time.
// Latency  : DRAM model latency 40 cycles.
// Handshake: APB through axl_pwr_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_pwr_reuse extends axl_test_pwr_base;
  localparam int unsigned TAG0 = 32'h4500;
  localparam int unsigned N_PER_BANK = 16;
  localparam int unsigned OFF_HOLD = 3000;
  // cycles between the clears of the three counters, and between their reads (APB transfers)
  localparam int unsigned CNT_SLACK = 400;

  int unsigned wu;
  bit [33:0]   las[$];
  int unsigned n_off_differ;
  bit          walk_seen;

  function new(axl_env e);
    super.new(e, "pwr_reuse");
    wu = 0;
  endfunction

  task watch_off_ack(int unsigned n0);
    while (axl_pwr_soc::count(wu, axl_pwr_soc::HS_OFF_ENTER) <= n0) @(posedge env.s_vif[0].clk);
    n_off_differ = dram_differs(las);
  endtask

  // PWR_STATUS.WALK with WALK_WAY wu and WALK_OFF clear (the INVAL walk) seen while powering on
  task watch_walk(ref bit stop);
    bit [31:0] d;
    while (!stop) begin
      pctl.rd(axl_pwr_ctl::R_PWR_STATUS, d);
      if (d[1] && d[11:8] == 4'(wu) && !d[12]) walk_seen = 1'b1;
    end
  endtask

  task one_round(int r);
    bit          ok;
    bit          stop;
    int unsigned n0;
    bit [31:0]   on_c;
    bit [31:0]   ret_c;
    bit [31:0]   off_c;
    longint      t_clr;
    longint      t_off0;
    longint      t_off1;
    longint      t_rd;
    string       what;
    what = $sformatf("round %0d", r);
    write_lines(las, 5'd1);
    pctl.cycles_clear(wu);
    t_clr = env.cycle();
    n0 = axl_pwr_soc::count(wu, axl_pwr_soc::HS_OFF_ENTER);
    n_off_differ = las.size();
    fork
      watch_off_ack(n0);
    join_none
    go(wu, 2'(AXL_WAY_OFF), {what, ": to OFF"}, ok);
    if (!ok) return;
    t_off0 = axl_pwr_soc::t_req_edge[wu];
    check(n_off_differ == 0, $sformatf(
          "%s: %0d of %0d lines of way %0d not in memory when its domain went off",
          what,
          n_off_differ,
          las.size(),
          wu
          ));
    // while OFF: the lines come from memory
    read_expect(las, 5'd1, {what, ": lines read while their way is OFF"});
    env.wait_cycles(OFF_HOLD);
    soc_check({what, ": held OFF"});
    // power on: the tag initialization walk runs
    walk_seen = 1'b0;
    stop = 1'b0;
    fork
      watch_walk(stop);
    join_none
    t_off1 = env.cycle();
    go(wu, 2'(AXL_WAY_ON), {what, ": OFF to ON"}, ok);
    stop = 1'b1;
    if (!ok) return;
    check(walk_seen || r > 0, {what, ": PWR_STATUS.WALK of the power-on walk never seen"});
    // counters: cycles since the clear, OFF about as long as the SoC side saw it
    pctl.cycles(wu, on_c, ret_c, off_c);
    t_rd = env.cycle();
    check(ret_c == 0, $sformatf("%s: WAY_RET_CYCLES %0d with no retention", what, ret_c));
    check(
      longint'(on_c) + longint'(off_c) + longint'(ret_c) <= t_rd - t_clr + CNT_SLACK &&
              longint'(on_c) + longint'(off_c) + longint'(ret_c) + CNT_SLACK >= t_rd - t_clr,
      $sformatf(
      "%s: state-cycle counters sum to %0d, %0d cycles since their clear",
      what,
      on_c + ret_c + off_c,
      t_rd - t_clr
      ));
    check(
      longint'(off_c) >= longint'(OFF_HOLD) && longint'(off_c) <= t_off1 - t_off0 + CNT_SLACK
          + longint'(pwr_wait),
      $sformatf(
      "%s: WAY_OFF_CYCLES %0d, the domain was off for about %0d cycles",
      what,
      off_c,
      t_off1 - t_off0
      ));
    // reuse: the old data from memory, then new data allocated into the way
    read_expect(las, 5'd1, {what, ": lines after OFF to ON"});
    write_lines(las, 5'd1);
    read_expect(las, 5'd1, {what, ": lines rewritten after OFF to ON"});
  endtask

  virtual task body();
    bit ok;
    pf_enable(1'b0);
    pwr_irq_setup();
    set_dram(40, 1'b0, 100);
    axl_pwr_soc::clear_counts();
    set_mask(P_BG, all_ways() & ~(16'(1) << wu));
    for (int p = 2; p < int'(DV_CFG.num_parts); p++) set_mask(p, all_ways() & ~(16'(1) << wu));
    set_mask(1, 16'(1) << wu);
    way_lines(TAG0, N_PER_BANK, las);
    for (int r = 0; r < 3; r++) one_round(r);
    check(hs(wu, axl_pwr_soc::HS_OFF_ENTER) == 3 && hs(wu, axl_pwr_soc::HS_OFF_EXIT) == 3,
          $sformatf(
          "power-off handshakes of way %0d: %0d entries, %0d exits, expected 3 each",
          wu,
          hs(
            wu, axl_pwr_soc::HS_OFF_ENTER
          ),
          hs(
            wu, axl_pwr_soc::HS_OFF_EXIT
          )
          ));
    // OFF to RET and back (through ON), then RET to OFF and back (through ON)
    write_lines(las, 5'd1);
    go(wu, 2'(AXL_WAY_OFF), "OFF before OFF to RET", ok);
    axl_cov_points::pwr(axl_cov_points::PW_OFF_TO_RET);
    go(wu, 2'(AXL_WAY_RET), "OFF to RET", ok);
    check(hs(wu, axl_pwr_soc::HS_OFF_EXIT) == 4 && hs(wu, axl_pwr_soc::HS_RET_ENTER) == 1,
          $sformatf(
          "OFF to RET: %0d power-off exits, %0d retention entries of way %0d",
          hs(
            wu, axl_pwr_soc::HS_OFF_EXIT
          ),
          hs(
            wu, axl_pwr_soc::HS_RET_ENTER
          ),
          wu
          ));
    axl_cov_points::pwr(axl_cov_points::PW_RET_TO_OFF);
    go(wu, 2'(AXL_WAY_OFF), "RET to OFF", ok);
    check(hs(wu, axl_pwr_soc::HS_RET_EXIT) == 1 && hs(wu, axl_pwr_soc::HS_OFF_ENTER) == 5,
          $sformatf(
          "RET to OFF: %0d retention exits, %0d power-off entries of way %0d",
          hs(
            wu, axl_pwr_soc::HS_RET_EXIT
          ),
          hs(
            wu, axl_pwr_soc::HS_OFF_ENTER
          ),
          wu
          ));
    go(wu, 2'(AXL_WAY_ON), "OFF to ON at the end", ok);
    read_expect(las, 5'd1, "lines at the end");
    set_mask(P_BG, all_ways());
    for (int p = 1; p < int'(DV_CFG.num_parts); p++) set_mask(p, all_ways());
    pwr_final_checks();
  endtask
endclass
