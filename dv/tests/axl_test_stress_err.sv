// -----------------------------------------------------------------------------------------------
// axl_test_stress_err -- the stress test with the error cases that change what a port sees.
// Function : stress plus atomics on the DRAM error lines in its last phase (an atomic whose
//            refill fails answers the refill's error, as a read does) and, at random times in
//            every phase, an uncorrectable word in a line of a quiet bank (ue_dirty_case
//            below): poisoned until a whole-line write, reads of the word and atomics answer
//            SLVERR, eviction writes it back with poison, its refill answers SLVERR, a
//            whole-line write makes it good. +STRESS_POISON_LINE=1 also reads the other words;
//            +STRESS_UE_CLEAN=1 injects into a clean line's fill and expects OKAY (refetched).
//            Once a run (from its second phase) the dirty line's uncorrectable word is left to
//            the patrol scrubber before the reads. +STRESS_TAG_UE=1: two tag bits on the tag
//            write that makes a clean line dirty; the next read answers SLVERR, the way is
//            invalidated and the written data lost (reference model). Requires injections, an
//            uncorrectable word found on a dirty victim at eviction, one found by the scrubber
//            and (+STRESS_TAG_UE=1) an uncorrectable tag met by an access.
// Latency  : quiet windows of a few hundred cycles in one bank at a time.
// Handshake: as axl_test_stress.
// -----------------------------------------------------------------------------------------------
class axl_test_stress_err extends axl_test_stress;
  bit          poison_line;
  bit          ue_clean;
  int unsigned n_evicted;
  int unsigned n_tag_ue;  // uncorrectable tag entries met by an access
  int unsigned n_scrub_ue;  // uncorrectable words left to the scrubber
  bit          tag_ue_phase;  // this phase met an uncorrectable tag (log kind 3 allowed)
  bit          tag_ue;  // +STRESS_TAG_UE=1: two-bit tag cases
  int unsigned spare_next[AXL_MAX_BANKS];

  function new(axl_env e, string test_name = "stress_err");
    super.new(e, test_name);
    en_ue = 1'b1;
    ue_allowed = 1'b1;
  endfunction

  // Next tag of a conflict set of bank b (never touched by random traffic) that no case of this
  // phase holds (the list wraps within a long phase); the last one tried if all are held
  function bit [33:0] spare_line(int b);
    bit [33:0] la;
    for (int i = 0; i < cf_spare[b].size(); i++) begin
      la = cf_spare[b][spare_next[b]%cf_spare[b].size()];
      spare_next[b]++;
      if (!quarantine.exists(la)) break;
    end
    return la;
  endfunction

  // An 8-byte read of word w of line la
  function axl_axi_txn word_read(int p, bit [33:0] la, int w);
    axl_axi_txn t;
    t = mk(1'b0, p, 7, {la, 6'd0} + 40'(8 * w), 0, 3, AXL_BURST_INCR);
    return t;
  endfunction

  // Uncorrectable word 0 of a dirty line of bank b (by_scrub: found first by the scrubber). The
  // bank is kept free of random traffic and prefetches until idle; a line of one of its conflict
  // sets (out of random traffic) is written whole, two data bits are armed and one whole word is
  // written. Until a whole-line write the line is poisoned: a read of the word and an atomic
  // answer SLVERR (the model's read-error range of the line); reads of other tags evict it
  // (uncorrectable word on a dirty victim, written back with poison); the refill of the poisoned
  // memory answers SLVERR; a whole-line write makes it good (read back after the phase).
  task ue_dirty_case(bit by_scrub = 1'b0);
    int         b;
    int         p;
    bit [33:0]  la;
    bit [39:0]  a;
    bit         ok;
    bit         evict_first;
    axl_axi_txn t;
    b = $urandom_range(axl_fuse_cfg::lbanks() - 1, 0);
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
    if (ok) env.model.add_dram_error(a, a + 40'd63, 2'b10);  // poisoned: SLVERR until rewritten
    if (ok && by_scrub) begin
      // the line stays untouched (its bank kept quiet) while the scrubber checks every line
      scrub_two_passes(ok);
      n_scrub_ue++;
    end
    quiet_end(b);
    if (!ok) begin
      fail($sformatf("double-bit injection in bank %0d not taken by the write of line %09h", b, la
           ));
      return;
    end
    // Every second case (the first included) evicts the line before any access reads it, so the
    // eviction is the first to read the uncorrectable word and finds it there (a word of a line
    // already poisoned by an access is not reported again: ECC chapter); the other cases read
    // the word first and so evict a poisoned line.
    evict_first = (n_ue_inj % 2) == 0;
    n_ue_inj++;
    axl_cov_points::injected(1'b1, 1'b0, 1'b1);
    if (!evict_first) begin
      // reads and an atomic of the word
      send_wait_t(word_read((p + 1) % NP, la, 0));
      if (poison_line) send_wait_t(mk_line(1'b0, p, 7, a));
      // an atomic on the poisoned word (last phase, with the atomics on error lines: once random
      // traffic has evicted the line, the atomic's refill fails like theirs)
      if (at_on_er) send_wait_t(mk_atomic(p, 5, a, 3, atop_of(2, 0, 1'b0), 64'h1));
    end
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

  // Two tag bits on the tag write that makes a clean line dirty: the next access of the line
  // meets an uncorrectable entry (SLVERR, way invalidated) and the written data is lost
  task tag_ue_case();
    int         b;
    int         p;
    bit [33:0]  la;
    bit [39:0]  a;
    bit         ok;
    longint     t_clean;
    bit [31:0]  c0;
    bit [31:0]  c1;
    bit [7:0]   mem[64];
    string      why;
    b = $urandom_range(axl_fuse_cfg::lbanks() - 1, 0);
    p = $urandom_range(NP - 1, 0);
    la = spare_line(b);
    a = {la, 6'd0};
    quarantine[la] = la;
    quiet_start(b, ok);
    if (!ok) begin
      quiet_end(b);
      return;
    end
    send_wait_t(mk_line(1'b0, p, 7, a));  // miss: the fill makes the line resident and clean
    env.wait_cycles(SETTLE);
    t_clean = env.cycle();
    reg_write(R_ERR_INJ, {26'd0, 2'(b), 2'd0, 2'd2});
    send_wait_t(mk_line(1'b1, p, 6, a));  // whole-line write hit: the tag write sets dirty
    wait_inj(32'h0000_0003, ok);
    if (!ok) begin
      quiet_end(b);
      fail($sformatf("two-bit tag injection in bank %0d not taken by the write of line %09h", b, la
           ));
      return;
    end
    n_ue_inj++;
    axl_cov_points::injected(1'b1, 1'b1, 1'b1);
    tag_ue_phase = 1'b1;
    reg_read(R_ERR_COUNT, c0);
    env.model.tag_ue_open(la, env.cycle());
    send_wait_t(mk_line(1'b0, (p + 1) % NP, 7, a));  // meets the entry: SLVERR
    env.wait_cycles(SETTLE);
    reg_read(R_ERR_COUNT, c1);
    check(c1[31:16] > c0[31:16], $sformatf(
          "uncorrectable tag of line %09h in bank %0d not counted (ERR_COUNT 0x%08h, 0x%08h)",
          la,
          b,
          c0,
          c1
          ));
    mctl.dram_line(la, mem);
    why = env.model.tag_ue_close(la, env.cycle(), t_clean, mem);
    check(why == "", why);
    // the way is invalid: a refill of the memory image, OKAY
    send_wait_t(mk_line(1'b0, p, 7, a));
    quiet_end(b);
    n_tag_ue++;
  endtask

  // Uncorrectable word in a clean line (its fill): served again from memory (+STRESS_UE_CLEAN)
  task ue_clean_case();
    int         b;
    int         p;
    bit [33:0]  la;
    bit         ok;
    b = $urandom_range(axl_fuse_cfg::lbanks() - 1, 0);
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
      if (n_scrub_ue == 0 && n_phases_run >= 2) ue_dirty_case(1'b1);
      else if (ue_clean && $urandom_range(1, 0) != 0) ue_clean_case();
      else if (tag_ue && $urandom_range(2, 0) == 0) tag_ue_case();
      else ue_dirty_case();
    end else begin
      super.one_event();
    end
  endtask

  // Atomics on the DRAM error lines in every second phase from the third on, after the
  // uncorrectable cases of the phases without them
  virtual task phase_start(int ph);
    at_on_er = (ph >= 2) && (ph % 2 == 0);
    tag_ue_phase = 1'b0;
    super.phase_start(ph);
  endtask

  // Log kinds of this phase: an uncorrectable tag once one was met
  virtual function bit kind_allowed(bit [2:0] kind);
    return super.kind_allowed(kind) || (tag_ue_phase && kind == 3'd3);
  endfunction

  virtual task phase_end(int ph);
    super.phase_end(ph);
    quarantine.delete();
  endtask

  virtual function void required_counts();
    super.required_counts();
    check(n_ue_inj > 0, "no uncorrectable error was injected");
    check(axl_cov_points::c_race[axl_cov_points::CR_UE_DIRTY_VICTIM] > 0,
          "no uncorrectable word was found on a dirty victim at eviction");
    $display("stress_err: %0d uncorrectable tags met, %0d words left to the scrubber", n_tag_ue,
             n_scrub_ue);
    if (tag_ue) check(n_tag_ue > 0, "no uncorrectable tag entry was met by an access");
    check(axl_cov_points::c_err[1][axl_cov_points::FOUND_SCRUB] > 0,
          "the patrol scrubber found no uncorrectable word");
  endfunction

  virtual task body();
    int unsigned v;
    v = 0;
    void'($value$plusargs("STRESS_POISON_LINE=%d", v));
    poison_line = (v != 0);
    v = 0;
    void'($value$plusargs("STRESS_UE_CLEAN=%d", v));
    ue_clean = (v != 0);
    v = 0;
    void'($value$plusargs("STRESS_TAG_UE=%d", v));
    tag_ue = (v != 0);
    foreach (spare_next[b]) spare_next[b] = 0;
    n_evicted = 0;
    n_tag_ue = 0;
    n_scrub_ue = 0;
    super.body();
  endtask
endclass
