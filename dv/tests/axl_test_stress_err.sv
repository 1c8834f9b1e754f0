// -----------------------------------------------------------------------------------------------
// axl_test_stress_err -- the stress test with the error cases that change what a port sees.
// Function : stress plus atomics on the DRAM error lines in its last phase (an atomic whose
//            refill fails answers the refill's error, as a read does) and, at random times in
//            every phase, an uncorrectable word:
//            one bank is kept free of random traffic and prefetches until idle; a line of one
//            of its conflict sets (out of random traffic) is written whole, two data bits are
//            armed and one whole word is written. Until a whole-line write the line is poisoned:
//            a read of the word and an atomic answer SLVERR (the model's read-error range of
//            the line); reads of other tags evict it (uncorrectable word on a dirty victim,
//            written back with poison); the refill of the poisoned memory answers SLVERR; a
//            whole-line write makes it good (read back after the phase). +STRESS_POISON_LINE=1
//            also reads the other words; +STRESS_UE_CLEAN=1 injects into a clean line's fill
//            and expects OKAY (refetched): features not on the design yet. Requires an
//            injection and an uncorrectable word found on a dirty victim at eviction.
// Latency  : quiet windows of a few hundred cycles in one bank at a time.
// Handshake: as axl_test_stress.
// -----------------------------------------------------------------------------------------------
class axl_test_stress_err extends axl_test_stress;
  localparam int unsigned QUIET_TIMEOUT = 20000;
  localparam int unsigned SETTLE = 40;  // cycles for a fill, a merge buffer drain

  bit          poison_line;
  bit          ue_clean;
  int unsigned n_evicted;
  int unsigned spare_next[AXL_MAX_BANKS];

  function new(axl_env e, string test_name = "stress_err");
    super.new(e, test_name);
    en_ue = 1'b1;
    ue_allowed = 1'b1;
  endfunction

  // Next unused tag of a conflict set of bank b (never touched by random traffic)
  function bit [33:0] spare_line(int b);
    bit [33:0] la;
    la = cf_spare[b][spare_next[b]%cf_spare[b].size()];
    spare_next[b]++;
    return la;
  endfunction

  // Keep random traffic and prefetches out of bank b until nothing of it is in flight
  task quiet_start(int b, output bit ok);
    longint t0;
    quiet_bank[b] = 1'b1;
    reg_write(R_CTRL, 32'h0);  // prefetcher off: no prefetch fill in the bank
    t0 = env.cycle();
    ok = 1'b0;
    while (env.cycle() - t0 < longint'(QUIET_TIMEOUT)) begin
      if (open_in_bank(b) == 0 && dram_reads_in_bank(b) == 0) begin
        env.wait_cycles(SETTLE);
        if (open_in_bank(b) == 0 && dram_reads_in_bank(b) == 0) begin
          ok = 1'b1;
          break;
        end
      end
      env.wait_cycles(8);
    end
    check(ok, $sformatf("bank %0d never became idle for the injection", b));
  endtask

  task quiet_end(int b);
    quiet_bank[b] = 1'b0;
    reg_write(R_CTRL, 32'h1);
  endtask

  task send_wait_t(axl_axi_txn t);
    send_t(t);
    wait (t.closed);
    env.wait_cycles(1);
  endtask

  // An 8-byte read of word w of line la
  function axl_axi_txn word_read(int p, bit [33:0] la, int w);
    axl_axi_txn t;
    t = mk(1'b0, p, 7, {la, 6'd0} + 40'(8 * w), 0, 3, AXL_BURST_INCR);
    return t;
  endfunction

  // Uncorrectable word 0 of a dirty line of bank b
  task ue_dirty_case();
    int         b;
    int         p;
    bit [33:0]  la;
    bit [39:0]  a;
    bit         ok;
    axl_axi_txn t;
    b = $urandom_range(DV_CFG.num_banks - 1, 0);
    p = $urandom_range(NP - 1, 0);
    la = spare_line(b);
    a = {la, 6'd0};
    quarantine[la] = la;
    quiet_start(b, ok);
    if (!ok) begin
      quiet_end(b);
      return;
    end
    send_wait_t(mk_line(1'b1, p, 6, a));  // resident and dirty (partition 0 allocates)
    env.wait_cycles(SETTLE);  // its fill writes the line before the injection is armed
    reg_write(R_ERR_INJ, {26'd0, 2'(b), 2'd2, 2'd0});
    t = mk(1'b1, p, 6, a, 0, 3, AXL_BURST_INCR);  // word 0, whole: a data array write
    send_wait_t(t);
    wait_inj(32'h0000_000C, ok);
    quiet_end(b);
    if (!ok) begin
      fail($sformatf("double-bit injection in bank %0d not taken by the write of line %09h", b, la
           ));
      return;
    end
    n_ue_inj++;
    axl_cov_points::injected(1'b1, 1'b0, 1'b1);
    env.model.add_dram_error(a, a + 40'd63, 2'b10);  // poisoned: SLVERR until rewritten
    // reads and an atomic of the word
    send_wait_t(word_read((p + 1) % NP, la, 0));
    if (poison_line) send_wait_t(mk_line(1'b0, p, 7, a));
    // an atomic on the poisoned word (last phase, with the atomics on error lines: once random
    // traffic has evicted the line, the atomic's refill fails like theirs)
    if (at_on_er) send_wait_t(mk_atomic(p, 5, a, 3, atop_of(2, 0, 1'b0), 64'h1));
    // evict it: reads of other tags of its set, more than the ways, in partition 0 with
    // every way allowed
    reg_write(R_PART_MASK0, 32'((1 << DV_CFG.num_ways) - 1));
    part_mask[0] = (1 << DV_CFG.num_ways) - 1;
    for (int k = 0; k < int'(DV_CFG.num_ways) + 2; k++) begin
      t = mk_line(1'b0, k % NP, 7, {spare_line(b), 6'd0});
      send_t(t);
    end
    env.wait_cycles(400);
    n_evicted++;
    // the refill of poisoned memory
    send_wait_t(word_read(p, la, 0));
    if (poison_line) send_wait_t(mk_line(1'b0, (p + 1) % NP, 7, a));
    // good again after a whole-line write (not read before the phase ends: the model keeps the
    // read-error range until the design is idle)
    send_wait_t(mk_line(1'b1, p, 6, a));
  endtask

  // Uncorrectable word in a clean line (its fill): served again from memory (+STRESS_UE_CLEAN)
  task ue_clean_case();
    int         b;
    int         p;
    bit [33:0]  la;
    bit         ok;
    b = $urandom_range(DV_CFG.num_banks - 1, 0);
    p = $urandom_range(NP - 1, 0);
    la = spare_line(b);
    quarantine[la] = la;
    quiet_start(b, ok);
    if (!ok) begin
      quiet_end(b);
      return;
    end
    reg_write(R_ERR_INJ, {26'd0, 2'(b), 2'd2, 2'd0});
    send_wait_t(mk_line(1'b0, p, 7, {la, 6'd0}));  // miss: the fill writes the line
    wait_inj(32'h0000_000C, ok);
    quiet_end(b);
    if (!ok) return;
    n_ue_inj++;
    axl_cov_points::injected(1'b1, 1'b0, 1'b0);
    send_wait_t(mk_line(1'b0, (p + 1) % NP, 7, {la, 6'd0}));  // OKAY, the memory's data
  endtask

  virtual task one_event();
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < 35) begin
      if (ue_clean && $urandom_range(1, 0) != 0) ue_clean_case();
      else ue_dirty_case();
    end else begin
      super.one_event();
    end
  endtask

  // Atomics on the DRAM error lines in the last phase only, after the uncorrectable cases of
  // the earlier phases
  virtual task phase_start(int ph);
    at_on_er = (ph == int'(n_phases) - 1);
    super.phase_start(ph);
  endtask

  virtual task phase_end(int ph);
    super.phase_end(ph);
    quarantine.delete();
  endtask

  virtual function void required_counts();
    super.required_counts();
    check(n_ue_inj > 0, "no uncorrectable error was injected");
    check(axl_cov_points::c_race[axl_cov_points::CR_UE_DIRTY_VICTIM] > 0,
          "no uncorrectable word was found on a dirty victim at eviction");
  endfunction

  virtual task body();
    int unsigned v;
    v = 0;
    void'($value$plusargs("STRESS_POISON_LINE=%d", v));
    poison_line = (v != 0);
    v = 0;
    void'($value$plusargs("STRESS_UE_CLEAN=%d", v));
    ue_clean = (v != 0);
    foreach (spare_next[b]) spare_next[b] = 0;
    n_evicted = 0;
    super.body();
  endtask
endclass
