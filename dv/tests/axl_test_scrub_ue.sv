// -----------------------------------------------------------------------------------------------
// axl_test_scrub_ue -- uncorrectable lines found by the patrol scrubber: each counted once.
// Function : in the last bank. Phase 1, a poisoned line: two data bits of a dirty line (ERR_INJ
//            on a whole-word write of word 0); the scrubber finds the word and poisons the line
//            (one uncorrectable error counted). With the log cleared, two reads of the line
//            answer SLVERR and two more whole passes go over it: nothing may be counted (ERR_COUNT
//            0: the error was counted when the line was poisoned). A whole-line write then makes
//            it good again. Phase 2, more uncorrectable lines than follow-up entries: a set is
//            filled with clean lines whose last two carry two flipped data bits each (injected
//            into their refills), and the first lines of the next set too, so that the scrubber
//            (SCRUB_INTERVAL 1) meets them in consecutive steps while the follow-ups of the
//            first ones still wait or run. After three passes ERR_COUNT must hold exactly one
//            uncorrectable error per line (each found once and invalidated in the pass that
//            found it, none left to be found again), and a read of every line must refill it
//            with correct data (scoreboard) and count nothing. Rules: bank chapter, ECC handling
//            (a poisoned line's words are not reported again) and Scrub operations (a step waits
//            for a free follow-up entry); Partition control chapter, Patrol scrubber.
// Latency  : a pass takes ways x sets-per-bank steps; DRAM model latency 30 cycles.
// Handshake: APB through the register helpers; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_scrub_ue extends axl_test_scrub;
  localparam int unsigned FIX_SET = 40;  // set of phase 2 (and FIX_SET + 1)
  localparam int unsigned POISON_SET = 20;  // set of phase 1
  localparam bit [39:0] SUE_BASE = 40'h00_0D80_0000;

  function new(axl_env e);
    super.new(e);
    name = "scrub_ue";
    max_cycles = 4000000;
  endfunction

  task interval(int unsigned n, string what);
    wr(R_SCRUB_INTERVAL, 32'(n), 4'hF, 1'b0, {what, ": SCRUB_INTERVAL"});
  endtask

  // Phase 1: the poisoned line's error is counted once, not at each read or pass
  task poisoned_once(int unsigned b);
    bit [33:0] la;
    int        p;
    bit        ok;
    bit [31:0] cnt;
    string     what;
    la = line_at(b, POISON_SET, 32'h7200);
    used.push_back(la);
    p = pick_port();
    what = $sformatf("poisoned line bank %0d line %09h", b, la);
    interval(0, what);
    line_write(la, p);
    env.wait_cycles(SETTLE);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    env.send(mk(1'b1, p, 5, {la, 6'd0}, 0, 3, AXL_BURST_INCR));  // word 0, written whole
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    clear_log(what);
    interval(INTERVAL, what);
    wait_ue_count(1, what, ok, cnt);
    if (!ok) return;
    wait_passes(1, what, ok);
    rd_check(R_ERR_COUNT, 32'h0001_0000, '1, {what, ": ERR_COUNT after the pass that found it"});
    clear_log(what);
    env.model.add_dram_error({la, 6'd0}, {la, 6'd63}, SLVERR);
    line_read(la, p);  // poisoned: SLVERR on every beat (scoreboard)
    line_read(la, (p + 1) % int'(NP));
    wait_passes(2, what, ok);
    interval(0, what);
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_COUNT, 32'h0, '1, {
             what, ": ERR_COUNT after two reads and two passes over the poisoned line"});
    rd_check(R_ERR_STATUS, 32'h0, ST_VALID, {what, ": ERR_STATUS after the reads and passes"});
    line_write(la, p);
    void'(env.model.rd_err.pop_back());
    line_read(la, p);
    irq_err_clear(what);
    n_cases++;
  endtask

  // One clean line of bank b, read (allocated) with two data bits injected into its refill
  task bad_clean_line(bit [33:0] la, int unsigned b, string what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    line_read(la, pick_port());
    wait_injected(INJ_DATA_MASK, what);
  endtask

  // Phase 2: more uncorrectable lines in consecutive scrub steps than follow-up entries
  task follow_up_full(int unsigned b);
    bit [33:0]   bad[$];
    bit [33:0]   la;
    int unsigned k_next;
    bit          ok;
    bit [31:0]   cnt;
    bit [31:0]   cnt2;
    string       what;
    what = $sformatf("follow-ups bank %0d sets %0d, %0d", b, FIX_SET, FIX_SET + 1);
    interval(0, what);
    k_next = (DV_CFG.num_ways < 4) ? DV_CFG.num_ways : 4;
    // the set is filled in way order (lowest invalid way first): its last two ways are bad
    for (int unsigned w = 0; w < DV_CFG.num_ways && inj_ok; w++) begin
      la = line_at(b, FIX_SET, 32'h7300 + w);
      used.push_back(la);
      if (w + 2 >= DV_CFG.num_ways) begin
        bad_clean_line(la, b, what);
        bad.push_back(la);
      end else begin
        line_read(la, pick_port());
      end
    end
    // the first ways of the next set, the steps right after
    for (int unsigned w = 0; w < k_next && inj_ok; w++) begin
      la = line_at(b, FIX_SET + 1, 32'h7400 + w);
      used.push_back(la);
      bad_clean_line(la, b, what);
      bad.push_back(la);
    end
    if (!inj_ok) return;
    env.wait_cycles(SETTLE);
    clear_log(what);
    interval(1, what);
    wait_passes(3, what, ok);
    interval(0, what);
    env.wait_cycles(SETTLE);
    rd(R_ERR_COUNT, cnt);
    check(cnt == (32'(bad.size()) << 16), $sformatf(
          "%s: ERR_COUNT 0x%08h after three passes, expected %0d uncorrectable errors (each line found once) and no correctable one",
          what,
          cnt,
          bad.size()
          ));
    foreach (bad[i]) line_read(bad[i], pick_port());
    env.wait_cycles(SETTLE);
    rd(R_ERR_COUNT, cnt2);
    check(cnt2 == cnt, $sformatf(
          "%s: ERR_COUNT 0x%08h after reading the lines, 0x%08h before (a line was not invalidated)",
          what,
          cnt2,
          cnt
          ));
    irq_err_clear(what);
    n_cases++;
  endtask

  virtual task body();
    int unsigned b;
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    next_port = 0;
    cursor = SUE_BASE[39:6];
    b = DV_CFG.num_banks - 1;
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    poisoned_once(b);
    if (inj_ok) follow_up_full(b);
    check(inj_ok, "an injection was not applied; cases skipped");
    check(n_cases == 2, $sformatf("%0d cases run, expected 2", n_cases));
    $display("scrub_ue: %0d cases", n_cases);
  endtask
endclass
