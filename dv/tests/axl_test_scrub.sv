// -----------------------------------------------------------------------------------------------
// axl_test_scrub -- patrol scrubber: injected errors found and handled without any access.
// Function : SCRUB_PASS_COUNT stays 0 with the scrubber off, advances with SCRUB_INTERVAL 2 and
//            stops again at 0. ERR_INJ cases, each with the log cleared before and no port
//            access from the injection until the log is checked two whole passes later: one
//            data bit of a dirty line in every bank (correctable; one more pass counts nothing:
//            corrected in place), two data bits of a clean line (uncorrectable, error
//            interrupt; invalidated: the next read refills it), two data bits of a dirty line
//            (poisoned: SLVERR until a whole-line write), one tag bit of a written line
//            (correctable), two tag bits of a clean line, made by the tag write of a clean
//            (uncorrectable tag: the way is invalidated and refilled on the next read); two
//            uncorrectable lines (clean, dirty) in neighbouring ways of one set, both handled
//            in the pass that finds them; one data bit in an open scratchpad way, logged with
//            its window line address. Log kind, bank, set, line address, counts. Reads are
//            checked by the scoreboards; the test ends with the read-back and the whole-cache
//            clean and image compare.
// Latency  : a pass takes ways x sets-per-bank steps of at least SCRUB_INTERVAL cycles.
// Handshake: APB through the register helpers; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_scrub extends axl_test_ecc;
  localparam bit [11:0] R_SCRUB_PASS = 12'h08C;  // SCRUB_PASS_COUNT
  localparam bit [2:0] KIND_TAG_UE = 3'd3;
  localparam int unsigned INTERVAL = 2;  // SCRUB_INTERVAL of the test
  localparam bit [39:0] SCRUB_BASE = 40'h00_0D00_0000;

  longint pass_cycles;  // lower bound of a pass in cycles
  int     n_cases;

  function new(axl_env e);
    super.new(e);
    name = "scrub";
    max_cycles = 3000000;
    pass_cycles = longint'(DV_CFG.num_ways) * longint'(DV_CFG.sets_per_bank) * INTERVAL;
    n_cases = 0;
  endfunction

  task pass_count(output int unsigned n);
    bit [31:0] d;
    rd(R_SCRUB_PASS, d);
    n = int'(d[15:0]);
  endtask

  // Wait until k more passes have completed (ok = 0 on time-out)
  task wait_passes(int unsigned k, string what, output bit ok);
    int unsigned p0;
    int unsigned p;
    longint      t0;
    longint      limit;
    pass_count(p0);
    t0 = env.cycle();
    limit = 4 * longint'(k + 1) * pass_cycles + 20000;
    ok = 1'b0;
    forever begin
      env.wait_cycles(int'(pass_cycles / 8) + 16);
      pass_count(p);
      if (((p - p0) & 32'hFFFF) >= k) begin
        ok = 1'b1;
        break;
      end
      if (env.cycle() - t0 > limit) break;
    end
    check(ok, $sformatf(
          "%s: SCRUB_PASS_COUNT did not advance by %0d within %0d cycles", what, k, limit));
  endtask

  // One more pass: nothing more is counted
  task check_no_more(bit [31:0] count, string what);
    bit ok;
    wait_passes(1, what, ok);
    rd_check(R_ERR_COUNT, count, '1, {what, ": ERR_COUNT after one more pass (found again)"});
  endtask

  // An uncorrectable error of kind k logged for line la of bank b, with the error interrupt;
  // returns the count register
  task check_ue_log(bit [2:0] k, int unsigned b, bit [33:0] la, bit with_la, string what,
                    output bit [31:0] count);
    rd_check(R_ERR_STATUS, ST_VALID | (32'(k) << ST_KIND_LSB), ST_VALID | ST_KIND_MASK, {
             what, ": ERR_STATUS"});
    rd_check(R_ERR_LOC, 32'(axl_fuse_cfg::pbank_of(b)) | (32'(line_set(la)) << LOC_SET_LSB),
             LOC_BANK_MASK | LOC_SET_MASK, {what, ": ERR_LOC bank and set"});
    if (with_la) begin
      rd_check(R_ERR_LA_LO, la[31:0], '1, {what, ": ERR_LA_LO"});
      rd_check(R_ERR_LA_HI, 32'(la[33:32]), 32'h3, {what, ": ERR_LA_HI"});
    end
    rd(R_ERR_COUNT, count);
    check(count[31:16] >= 16'd1 && count[15:0] == 16'd0, $sformatf(
          "%s: ERR_COUNT 0x%08h, expected uncorrectable >= 1 and correctable 0", what, count));
    rd_check(R_IRQ_STATUS, IRQ_ERR, IRQ_ERR, {what, ": IRQ_STATUS.ERR"});
    env.wait_cycles(4);
    check(g_irq_err, {what, ": irq_err_o low after an enabled uncorrectable error"});
  endtask

  task irq_err_clear(string what);
    wr(R_IRQ_CLEAR, IRQ_ERR, 4'hF, 1'b0, {what, ": IRQ_CLEAR"});
    clear_log(what);
  endtask

  // One data bit of a dirty line
  task data_ce(int unsigned b);
    bit [33:0] la;
    int        p;
    bit        ok;
    string     what;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("scrub data CE bank %0d line %09h", b, la);
    clear_log(what);
    arm(2'd0, 2'd1, b, what);
    if (!inj_ok) return;
    line_write(la, p);
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    wait_passes(2, what, ok);
    check_ce_log(KIND_DATA_CE, b, la, 1'b1, what);
    check_no_more(COUNT_ONE_CE, what);
    line_read(la, p);
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_COUNT, COUNT_ONE_CE, '1, {what, ": ERR_COUNT after the read"});
    n_cases++;
  endtask

  // Two data bits of a clean line: invalidated, refilled on the next read
  task data_ue_clean(int unsigned b);
    bit [33:0] la;
    int        p;
    bit        ok;
    bit [31:0] cnt;
    string     what;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("scrub data UE clean bank %0d line %09h", b, la);
    clear_log(what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    line_read(la, p);  // read miss: the refill writes the data words
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    wait_passes(2, what, ok);
    check_ue_log(KIND_DATA_UE, b, la, 1'b1, what, cnt);
    check_no_more(cnt, what);
    line_read(la, (p + 1) % int'(NP));
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_COUNT, cnt, '1, {what, ": ERR_COUNT after the read"});
    irq_err_clear(what);
    n_cases++;
  endtask

  // Two data bits of a dirty line: poisoned until a whole-line write
  task data_ue_dirty(int unsigned b);
    bit [33:0] la;
    int        p;
    bit        ok;
    bit [31:0] cnt;
    string     what;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("scrub data UE dirty bank %0d line %09h", b, la);
    line_write(la, p);
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    env.send(mk(1'b1, p, 5, {la, 6'd0}, 0, 3, AXL_BURST_INCR));  // word 0, written whole
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    wait_passes(2, what, ok);
    check_ue_log(KIND_DATA_UE, b, la, 1'b1, what, cnt);
    env.model.add_dram_error({la, 6'd0}, {la, 6'd63}, SLVERR);
    line_read(la, p);  // poisoned: SLVERR on every beat
    line_write(la, p);
    void'(env.model.rd_err.pop_back());
    line_read(la, p);
    irq_err_clear(what);
    n_cases++;
  endtask

  // One tag bit: the tag write that sets dirty on a write hit of a clean line
  task tag_ce(int unsigned b);
    bit [33:0] la;
    int        p;
    bit        ok;
    string     what;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("scrub tag CE bank %0d line %09h", b, la);
    line_read(la, p);
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd1, 2'd0, b, what);
    if (!inj_ok) return;
    line_write(la, p);
    wait_injected(INJ_TAG_MASK, what);
    if (!inj_ok) return;
    wait_passes(2, what, ok);
    check_ce_log(KIND_TAG_CE, b, la, 1'b0, what);
    check_no_more(COUNT_ONE_CE, what);
    line_read(la, p);
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_COUNT, COUNT_ONE_CE, '1, {what, ": ERR_COUNT after the read"});
    n_cases++;
  endtask

  // Scrubber stopped or started at the test's interval
  task scrub_run(bit on, string what);
    wr(R_SCRUB_INTERVAL, on ? INTERVAL : 32'h0, 4'hF, 1'b0, {what, ": SCRUB_INTERVAL"});
  endtask

  // Poll ERR_COUNT until it holds n uncorrectable errors (ok = 0 after two passes)
  task wait_ue_count(int unsigned n, string what, output bit ok, output bit [31:0] d);
    longint t0;
    t0 = env.cycle();
    ok = 1'b0;
    forever begin
      rd(R_ERR_COUNT, d);
      if (int'(d[31:16]) >= int'(n)) begin
        ok = 1'b1;
        break;
      end
      if (env.cycle() - t0 > 2 * pass_cycles + 20000) break;
      env.wait_cycles(8);
    end
    check(ok, $sformatf(
          "%s: ERR_COUNT 0x%08h, %0d uncorrectable errors not found within two passes", what, d, n
          ));
  endtask

  // Two uncorrectable lines of one set (the only valid lines there, in neighbouring ways, so
  // the scrub finds the second while the first one's follow-up runs): a clean one and a dirty
  // one. Both must be handled in the pass that finds them (Partition control chapter, patrol
  // scrubber): the clean line invalidated (its next read is a miss that logs nothing) and the
  // dirty line poisoned (a clean then writes every word back with poison, not only the
  // uncorrectable one).
  task ue_pair(int unsigned b);
    bit [33:0]           la_c;
    bit [33:0]           la_d;
    int                  p;
    bit                  ok;
    bit                  err;
    bit [31:0]           cnt;
    bit [31:0]           cnt2;
    longint              t_busy;
    int unsigned         n_pois;
    bit [39:0]           a;
    string               what;
    axl_maint_ctl::cmd_t c;
    la_c = line_at(b, 40, 32'h7100);
    la_d = line_at(b, 40, 32'h7101);
    used.push_back(la_c);
    used.push_back(la_d);
    p = pick_port();
    what = $sformatf("scrub UE pair bank %0d lines %09h (clean), %09h (dirty)", b, la_c, la_d);
    // no scrub between the injections: both lines are found in one pass
    scrub_run(1'b0, what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    line_read(la_c, p);  // read miss: the refill writes the data words
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    line_write(la_d, p);  // resident and dirty
    env.wait_cycles(SETTLE);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    env.send(mk(1'b1, p, 5, {la_d, 6'd0}, 0, 3, AXL_BURST_INCR));  // word 0, written whole
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    clear_log(what);
    scrub_run(1'b1, what);
    wait_ue_count(2, what, ok, cnt);
    scrub_run(1'b0, what);
    if (!ok) return;
    env.wait_cycles(SETTLE);
    rd(R_ERR_COUNT, cnt);
    // the clean line was invalidated in the pass: its read refills it and finds no error
    line_read(la_c, (p + 1) % int'(NP));
    env.wait_cycles(SETTLE);
    rd(R_ERR_COUNT, cnt2);
    check(cnt2 == cnt, $sformatf(
          "%s: ERR_COUNT 0x%08h after the read of the clean line, 0x%08h before (not invalidated)",
          what,
          cnt2,
          cnt
          ));
    // the dirty line was poisoned in the pass: a clean writes every word back with poison
    env.model.add_dram_error({la_d, 6'd0}, {la_d, 6'd63}, SLVERR);
    c = mctl.mk_range(axl_maint_ctl::K_CLEAN, {la_d, 6'd0}, {la_d, 6'd63});
    mctl.push(c, err);
    check(!err, {what, ": MAINT_CMD push answered PSLVERR"});
    mctl.wait_done(100000, ok, t_busy);
    check(ok, {what, ": the clean did not complete"});
    n_pois = 0;
    for (int i = 0; i < 64; i++) begin
      a = {la_d, 6'(i)};
      foreach (env.dram[m]) if (env.dram[m].poison.exists(a)) n_pois++;
    end
    check(n_pois == 64, $sformatf(
          "%s: %0d of 64 bytes of the dirty line written back poisoned (not poisoned in the pass)",
          what,
          n_pois
          ));
    line_read(la_d, p);  // poisoned: SLVERR on every beat
    line_write(la_d, p);
    void'(env.model.rd_err.pop_back());
    line_read(la_d, p);
    irq_err_clear(what);
    scrub_run(1'b1, what);
    n_cases++;
  endtask

  // One data bit in a word of an open scratchpad way: the scrub logs it with the window address
  // of its line, computed here from the specification's mapping (architecture, Address map: an
  // offset o of the window maps, with L = o >> 6, to bank L[b-1:0], set L[b+s-1:b] and way
  // (ways-1) - (L >> (b+s))).
  task sp_ce();
    int unsigned b;
    int unsigned set;
    int unsigned way;
    int unsigned bb;
    int unsigned sb;
    bit [39:0]   a;
    bit [33:0]   la;
    bit [31:0]   d;
    bit          err;
    bit          ok;
    longint      l;
    string       what;
    b = DV_CFG.num_banks - 1;
    set = 5;
    way = DV_CFG.num_ways - 2;  // the lower of two scratchpad ways
    bb = axl_fuse_cfg::bank_bits();
    sb = axl_set_bits(DV_CFG);
    l = (longint'(DV_CFG.num_ways - 1 - way) << (bb + sb)) | (longint'(set) << bb) | longint'(b);
    a = env.model.sp_base + 40'(l * 64) + 40'd24;  // word 3 of the line
    la = a[39:6];
    what = $sformatf("scrub scratchpad CE bank %0d set %0d way %0d window line %09h", b, set, way,
                     la);
    mctl.sp_change(2, 200000, err, ok);
    check(!err && ok, {what, ": SP_WAYS = 2 did not complete"});
    if (err || !ok) return;
    clear_log(what);
    arm(2'd0, 2'd1, b, what);
    if (!inj_ok) return;
    env.send(mk(1'b1, pick_port(), 5, a, 0, 3, AXL_BURST_INCR));  // the word, written whole
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    wait_passes(2, what, ok);
    check_ce_log(KIND_DATA_CE, b, la, 1'b1, what);
    rd(R_ERR_LOC, d);
    check(d[19:16] == 4'(way) && d[26:24] == 3'd3, $sformatf(
          "%s: ERR_LOC 0x%08h, expected way %0d word 3", what, d, way));
    env.send(mk(1'b0, pick_port(), 6, a, 0, 3, AXL_BURST_INCR));  // corrected in place
    env.wait_idle();
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_COUNT, COUNT_ONE_CE, '1, {what, ": ERR_COUNT after the read"});
    mctl.sp_change(0, 200000, err, ok);
    check(!err && ok, {what, ": SP_WAYS = 0 did not complete"});
    n_cases++;
  endtask

  // Two tag bits of a clean line: the tag write of a clean of the dirty line (valid and dirty
  // bits flipped); the way is invalidated, the line refilled on the next read
  task tag_ue(int unsigned b);
    bit [33:0]           la;
    int                  p;
    bit                  ok;
    bit                  err;
    bit [31:0]           cnt;
    longint              t_busy;
    string               what;
    axl_maint_ctl::cmd_t c;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("scrub tag UE bank %0d line %09h", b, la);
    line_write(la, p);
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd2, 2'd0, b, what);
    if (!inj_ok) return;
    c = mctl.mk_range(axl_maint_ctl::K_CLEAN, {la, 6'd0}, {la, 6'd63});
    mctl.push(c, err);
    check(!err, {what, ": MAINT_CMD push answered PSLVERR"});
    mctl.wait_done(100000, ok, t_busy);
    check(ok, {what, ": the clean did not complete"});
    wait_injected(INJ_TAG_MASK, what);
    if (!inj_ok) return;
    wait_passes(2, what, ok);
    check_ue_log(KIND_TAG_UE, b, la, 1'b0, what, cnt);
    check_no_more(cnt, what);
    line_read(la, p);
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_COUNT, cnt, '1, {what, ": ERR_COUNT after the read"});
    irq_err_clear(what);
    n_cases++;
  endtask

  virtual task body();
    int unsigned p0;
    int unsigned p1;
    bit          ok;
    int unsigned nb;
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    next_port = 0;
    cursor = SCRUB_BASE[39:6];
    nb = DV_CFG.num_banks;
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_IRQ_ENABLE, IRQ_ERR, 4'hF, 1'b0, "IRQ_ENABLE");
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    rd_check(R_SCRUB_INTERVAL, 32'h0, '1, "SCRUB_INTERVAL reset value");
    pass_count(p0);
    env.wait_cycles(int'(pass_cycles) + 100);
    pass_count(p1);
    check(p0 == 0 && p1 == 0, $sformatf("SCRUB_PASS_COUNT %0d, %0d with the scrubber off", p0, p1));
    wr(R_SCRUB_INTERVAL, INTERVAL, 4'hF, 1'b0, "SCRUB_INTERVAL");
    rd_check(R_SCRUB_INTERVAL, INTERVAL, 32'hFFFF, "SCRUB_INTERVAL read back");
    wait_passes(2, "scrubber on", ok);
    for (int b = 0; b < int'(nb) && inj_ok; b++) data_ce(b);
    if (inj_ok) data_ue_clean(0);
    if (inj_ok) data_ue_dirty(1 % nb);
    if (inj_ok) tag_ce(2 % nb);
    if (inj_ok) tag_ue(3 % nb);
    if (inj_ok) ue_pair(nb - 1);
    if (inj_ok) sp_ce();
    wr(R_SCRUB_INTERVAL, 32'h0, 4'hF, 1'b0, "SCRUB_INTERVAL off");
    env.wait_cycles(INTERVAL * 8);
    pass_count(p0);
    env.wait_cycles(2 * int'(pass_cycles) + 100);
    pass_count(p1);
    check(p0 == p1, $sformatf(
          "SCRUB_PASS_COUNT went on from %0d to %0d with the scrubber off", p0, p1));
    check(inj_ok, "an injection was not applied; cases skipped");
    $display("scrub: %0d cases, pass %0d cycles at least, final pass count %0d", n_cases,
             pass_cycles, p1);
  endtask
endclass
