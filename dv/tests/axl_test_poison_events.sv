// -----------------------------------------------------------------------------------------------
// axl_test_poison_events -- every event on a poisoned line, in every bank.
// Function : a dirty line of a bank gets an uncorrectable word through the write merge buffer
//            (two data bits armed in ERR_INJ, a two-byte write into word 5 merged and drained
//            into the data array: the path of the stress test's injections under traffic). The
//            line then answers SLVERR (the model's read-error range of the line) until it is
//            invalidated or written whole. Poison case: an exclusive read (SLVERR, no
//            reservation) and its exclusive write (OKAY, not performed), an AtomicLoad (SLVERR),
//            a partial write (OKAY, still poisoned), a read (SLVERR); eviction by reads of other
//            lines of its set (written back with every byte poisoned: WUSER, in the DRAM model);
//            the poisoned refill (SLVERR), a partial write miss (OKAY, refill fails), an atomic
//            miss (SLVERR); a whole-line write clears it: an exclusive pair (EXOKAY twice), an
//            AtomicLoad and a read (OKAY, the written data). Invalidate case: a line cleaned,
//            poisoned, invalidated: the next read returns memory's data (OKAY). Clean case: a
//            poisoned line cleaned stays poisoned and is written back poisoned; invalidated, its
//            refill answers SLVERR; a whole-line write miss makes it good (Architecture, ECC;
//            Bank pipeline chapter, ECC handling). Responses: scoreboards and expected codes.
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: one access at a time, the design idle between them.
// -----------------------------------------------------------------------------------------------
class axl_test_poison_events extends axl_test_excl_poison;
  localparam longint MNT_WAIT = 100000;  // cycles for a maintenance command
  localparam bit [5:0] ATOP_LD_ADD = 6'b100000;  // AtomicLoad, ADD, little-endian
  localparam int unsigned PART_WORD = 5;  // word of the partial write that carries the error

  int unsigned n_poison;
  int unsigned n_inval;
  int unsigned n_clean;

  function new(axl_env e);
    super.new(e);
    name = "poison_events";
    n_poison = 0;
    n_inval = 0;
    n_clean = 0;
  endfunction

  // The k-th line (k from 0) of bank b and set s at or above line address base
  function bit [33:0] set_line(int unsigned b, int unsigned s, int unsigned k, bit [33:0] base);
    bit [33:0]   la;
    int unsigned n;
    n = 0;
    la = base;
    forever begin
      if (line_bank(la) == b && line_set(la) == s) begin
        if (n == k) return la;
        n++;
      end
      la++;
    end
  endfunction

  task run_cmd(axl_maint_ctl::cmd_t c, string what);
    bit     err;
    bit     ok;
    longint t_busy;
    mctl.push(c, err);
    check(!err, {what, ": MAINT_CMD push answered PSLVERR"});
    mctl.wait_done(MNT_WAIT, ok, t_busy);
    check(ok, {what, ": the maintenance command did not complete"});
  endtask

  // The model's read-error range of line la (SLVERR while poisoned) on or off
  function void model_poison(bit [33:0] la, bit on);
    axl_ref_model::err_range_t keep[$];
    if (on) begin
      env.model.add_dram_error({la, 6'd0}, {la, 6'd63}, SLVERR);
      return;
    end
    foreach (env.model.rd_err[i]) begin
      if (env.model.rd_err[i].lo != {la, 6'd0}) keep.push_back(env.model.rd_err[i]);
    end
    env.model.rd_err = keep;
  endfunction

  // Every byte of line la poisoned in its DRAM model (written back with WUSER poison)
  function void check_dram_poison(bit [33:0] la, string what);
    int unsigned m;
    int unsigned n;
    m = mctl.mport_of(la);
    n = 0;
    for (int i = 0; i < int'(AXL_LINE_BYTES); i++) if (env.dram[m].poison.exists({la, 6'(i)})) n++;
    check(n == AXL_LINE_BYTES, $sformatf(
          "%s: %0d of the line's bytes poisoned in memory, expected all (written back with poison)",
          what,
          n
          ));
  endfunction

  // A two-byte write into word PART_WORD of line la with two data bits armed: merged in S4,
  // drained from the merge buffer into the data array, where the injection lands
  task poison_word(bit [33:0] la, int unsigned b, int p, string what);
    axl_axi_txn t;
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    t = mk(1'b1, p, 5, {la, 6'd0} + 40'(8 * PART_WORD + 2), 0, 1, AXL_BURST_INCR);
    send_idle(t);
    check_write_resp(t, AXL_DV_OKAY, {what, ": partial write that carries the injection"});
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    model_poison(la, 1'b1);
  endtask

  // Exclusive access of one 8-byte word at a
  function axl_axi_txn excl_word(bit wr, int p, int id, bit [39:0] a);
    axl_axi_txn t;
    t = mk(wr, p, id, a, 0, 3, AXL_BURST_INCR);
    t.lock = 1'b1;
    return t;
  endfunction

  function axl_axi_txn word_rd(int p, int id, bit [33:0] la, int w);
    return mk(1'b0, p, id, {la, 6'd0} + 40'(8 * w), 0, 3, AXL_BURST_INCR);
  endfunction

  function axl_axi_txn word_atomic(int p, int id, bit [33:0] la, int w);
    return axl_axi_seq_lib::make_atomic(p, 6'(id), {la, 6'd0} + 40'(8 * w), 3'd3, ATOP_LD_ADD,
                                        64'h1, 64'h0, PDW);
  endfunction

  // Poisoned line: exclusives, atomics, partial writes, eviction, refill, whole-line write
  task poison_case(int unsigned b);
    bit [33:0]  la;
    bit [33:0]  base;
    int         p;
    int unsigned s;
    string      what;
    axl_axi_txn t;
    axl_axi_txn w;
    base = ECC_BASE[39:6] + 34'h1_0000 + 34'(b) * 34'h1000;
    s = line_set(base);
    la = set_line(b, s, 0, base);
    used.push_back(la);
    p = pick_port();
    what = $sformatf("poison case, bank %0d line %09h", b, la);
    line_write(la, p);  // resident and dirty
    env.wait_cycles(SETTLE);
    clear_log(what);
    poison_word(la, b, p, what);
    if (!inj_ok) return;
    // an exclusive read meets the uncorrectable word: the line becomes poisoned
    t = excl_word(1'b0, p, 9, {la, 6'd0} + 40'(8 * PART_WORD));
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": exclusive read of the bad word"});
    w = excl_word(1'b1, p, 9, {la, 6'd0} + 40'(8 * PART_WORD));
    send_idle(w);
    check_write_resp(w, AXL_DV_OKAY, {what, ": exclusive write after the SLVERR read"});
    t = word_atomic((p + 1) % int'(NP), 10, la, 0);
    send_idle(t);
    check_write_resp(t, SLVERR, {what, ": AtomicLoad of the poisoned line"});
    check(t.atomic_rdata_resp == SLVERR, $sformatf(
          "%s: AtomicLoad of the poisoned line: R response %0d, expected SLVERR",
          what,
          t.atomic_rdata_resp
          ));
    t = mk(1'b1, (p + 1) % int'(NP), 6, {la, 6'd0} + 40'd17, 2, 2, AXL_BURST_INCR);
    send_idle(t);
    check_write_resp(t, AXL_DV_OKAY, {what, ": partial write of the poisoned line"});
    t = word_rd(p, 7, la, 2);
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": read of a good word after the partial write"});
    // evict it: more reads of other lines of its set than ways
    for (int k = 1; k <= int'(DV_CFG.num_ways) + 1; k++) begin
      bit [33:0] o;
      o = set_line(b, s, k, base);
      used.push_back(o);
      env.send(mk_line(1'b0, k % int'(NP), 7, {o, 6'd0}));
    end
    env.wait_idle();
    env.wait_cycles(SETTLE);
    check_dram_poison(la, what);
    // the refill of the poisoned memory
    t = word_rd((p + 1) % int'(NP), 7, la, 3);
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": refill of the poisoned memory"});
    t = mk(1'b1, p, 6, {la, 6'd0} + 40'd40, 0, 2, AXL_BURST_INCR);  // miss, refill fails
    send_idle(t);
    check_write_resp(t, AXL_DV_OKAY, {what, ": partial write miss of the poisoned memory"});
    t = mk_line(1'b0, p, 7, {la, 6'd0});
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": line read after the partial write miss"});
    t = word_atomic(p, 10, la, 1);
    send_idle(t);
    check_write_resp(t, SLVERR, {what, ": AtomicLoad miss of the poisoned memory"});
    // a write of the whole line makes it good
    line_write(la, (p + 1) % int'(NP));
    model_poison(la, 1'b0);
    t = excl_word(1'b0, p, 9, {la, 6'd0} + 40'(8 * PART_WORD));
    send_idle(t);
    check_read_resp(t, AXL_DV_EXOKAY, {what, ": exclusive read after the whole-line write"});
    w = excl_word(1'b1, p, 9, {la, 6'd0} + 40'(8 * PART_WORD));
    send_idle(w);
    check_write_resp(w, AXL_DV_EXOKAY, {what, ": exclusive write after the whole-line write"});
    t = word_atomic((p + 1) % int'(NP), 10, la, 0);
    send_idle(t);
    check_write_resp(t, AXL_DV_OKAY, {what, ": AtomicLoad after the whole-line write"});
    line_read(la, p);
    env.wait_cycles(SETTLE);
    clear_log(what);
    n_poison++;
  endtask

  // Poisoned line invalidated: memory's data (cleaned before the poisoning), OKAY
  task inval_case(int unsigned b);
    bit [33:0]  la;
    int         p;
    string      what;
    axl_axi_txn t;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("invalidate case, bank %0d line %09h", b, la);
    line_write(la, p);
    run_cmd(mctl.mk_range(axl_maint_ctl::K_CLEAN, {la, 6'd0}, {la, 6'd63}), {what, ": clean"});
    line_write(la, p);  // dirty again: the invalidate discards this data
    env.wait_cycles(SETTLE);
    clear_log(what);
    poison_word(la, b, p, what);
    if (!inj_ok) return;
    t = word_rd((p + 1) % int'(NP), 7, la, PART_WORD);
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": read of the bad word"});
    run_cmd(mctl.mk_range(axl_maint_ctl::K_INVAL, {la, 6'd0}, {la, 6'd63}), {what, ": invalidate"});
    model_poison(la, 1'b0);
    t = mk_line(1'b0, p, 7, {la, 6'd0});
    send_idle(t);
    check_read_resp(t, AXL_DV_OKAY, {what, ": read after the invalidate (memory's data)"});
    clear_log(what);
    n_inval++;
  endtask

  // Poisoned line cleaned: stays poisoned, memory poisoned; invalidated: the refill SLVERR; a
  // whole-line write miss makes it good
  task clean_case(int unsigned b);
    bit [33:0]  la;
    int         p;
    string      what;
    axl_axi_txn t;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("clean case, bank %0d line %09h", b, la);
    line_write(la, p);
    env.wait_cycles(SETTLE);
    clear_log(what);
    poison_word(la, b, p, what);
    if (!inj_ok) return;
    t = word_rd((p + 1) % int'(NP), 7, la, 0);
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": read of a good word of the line"});
    run_cmd(mctl.mk_range(axl_maint_ctl::K_CLEAN, {la, 6'd0}, {la, 6'd63}), {what, ": clean"});
    check_dram_poison(la, what);
    t = word_rd(p, 7, la, 1);
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": read after the clean (still poisoned)"});
    run_cmd(mctl.mk_range(axl_maint_ctl::K_INVAL, {la, 6'd0}, {la, 6'd63}), {what, ": invalidate"});
    t = word_rd(p, 7, la, 1);
    send_idle(t);
    check_read_resp(t, SLVERR, {what, ": refill of the poisoned memory after the invalidate"});
    line_write(la, (p + 1) % int'(NP));  // whole-line write miss: allocated without a refill
    model_poison(la, 1'b0);
    line_read(la, p);
    env.wait_cycles(SETTLE);
    clear_log(what);
    n_clean++;
  endtask

  virtual task body();
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    next_port = 0;
    cursor = ECC_BASE[39:6] + 34'h4_0000;
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int b = 0; b < int'(DV_CFG.num_banks) && inj_ok; b++) begin
      poison_case(b);
      if (inj_ok) inval_case(b);
      if (inj_ok) clean_case(b);
    end
    check(inj_ok, "an injection was not applied; cases skipped");
    check(n_poison + n_inval + n_clean == 3 * DV_CFG.num_banks, $sformatf(
          "%0d poison, %0d invalidate and %0d clean cases run, expected %0d each",
          n_poison,
          n_inval,
          n_clean,
          DV_CFG.num_banks
          ));
    $display("poison_events: %0d poison, %0d invalidate and %0d clean cases", n_poison, n_inval,
             n_clean);
  endtask
endclass
