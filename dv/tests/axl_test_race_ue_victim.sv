// -----------------------------------------------------------------------------------------------
// axl_test_race_ue_victim -- an uncorrectable error found on a dirty victim during eviction.
// Function : in every bank, a line is made resident and dirty by a whole-line write; ERR_INJ
//            (two data bits) is armed and an 8-byte write of word 0 of the line takes the flip,
//            so the cached word is uncorrectable. Reads of other lines of the same set then
//            evict the line (never reading it). Expected from the specification (architecture:
//            ECC and eviction buffer; registers: ERR_*): the dirty victim is written back with
//            WUSER poison on the beat that carries word 0 and not on the last beat, so the DRAM
//            model records poison for word 0's bytes only; the error log holds an uncorrectable
//            data error (ERR_STATUS kind 1) of that bank, set and line with a nonzero syndrome,
//            counted as uncorrectable and not as correctable; a later read of the line answers
//            SLVERR on every beat (memory answers the poisoned data with an error, a failed
//            refill answers every read target with it). A whole-line write makes the line good
//            again, and a read then answers OKAY with the written data.
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: the reference model's error range for the line makes the scoreboard expect SLVERR
//            while the poisoned copy is the one in memory.
// -----------------------------------------------------------------------------------------------
class axl_test_race_ue_victim extends axl_test_ecc;
  localparam bit [39:0] VICTIM_BASE = 40'h00_0D00_0000;
  localparam int unsigned EVICT_ROUNDS = 4;  // times the set's way count of other lines read

  int unsigned n_cases;

  function new(axl_env e);
    super.new(e);
    name = "race_ue_victim";
    n_cases = 0;
  endfunction

  // Manager port that serves bank b: banks are assigned to manager ports in order
  function int unsigned mport_of_bank(int unsigned b);
    return b / (DV_CFG.num_banks / DV_CFG.num_mports);
  endfunction

  // Next never-used line of bank b in set s (the set index is not hashed; the bank is)
  function bit [33:0] next_line_in_set(int unsigned b, int unsigned s);
    bit [33:0] la;
    forever begin
      la = cursor;
      cursor++;
      if (line_bank(la) == b && line_set(la) == s) begin
        used.push_back(la);
        return la;
      end
    end
  endfunction

  task victim_case(int unsigned b);
    bit [33:0]   la;
    bit [33:0]   other;
    bit [39:0]   a;
    int          p;
    int unsigned m;
    int unsigned aw0;
    int unsigned n_evict;
    string       what;
    bit [31:0]   d;
    axl_axi_txn  t;
    la = next_line(b);
    p = pick_port();
    m = mport_of_bank(b);
    a = {la, 6'd0};
    what = $sformatf("victim bank %0d line %09h", b, la);
    line_write(la, p);  // resident and dirty
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    // one whole 8-byte word at word 0: the next data word the bank writes takes two flips
    env.send(mk(1'b1, p, 5, a, 0, 3, AXL_BURST_INCR));
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    rd_check(R_ERR_STATUS, 32'h0, ST_VALID, {what, ": error logged before the line was evicted"});
    // evict it: misses to other lines of its set, until its write-back reaches memory
    aw0 = env.dram[m].aw_per_line.exists(la) ? env.dram[m].aw_per_line[la] : 0;
    n_evict = 0;
    while (n_evict < EVICT_ROUNDS * DV_CFG.num_ways) begin
      other = next_line_in_set(b, line_set(la));
      line_read(other, (p + 1) % int'(NP));
      n_evict++;
      env.wait_cycles(SETTLE);
      if (env.dram[m].aw_per_line.exists(la) && env.dram[m].aw_per_line[la] > aw0) break;
    end
    check(env.dram[m].aw_per_line.exists(la) && env.dram[m].aw_per_line[la] > aw0, $sformatf(
          "%s: no write-back of the line after %0d misses to its set", what, n_evict));
    // the DRAM copy: poison on word 0 (the first beat), none on the last beat
    check(env.dram[m].poison.exists(a), {what, ": DRAM holds no poison for word 0"});
    for (int i = 0; i < 8; i++) begin
      check(env.dram[m].poison.exists(a + 40'(i)), $sformatf(
            "%s: DRAM byte %0d of word 0 not poisoned", what, i));
    end
    check(!env.dram[m].poison.exists(a + 40'(63)), {
          what, ": DRAM last byte of the line poisoned (its beat has no uncorrectable word)"});
    // the error log: an uncorrectable data error of this bank, set and line
    rd_check(R_ERR_STATUS, ST_VALID | (32'(KIND_DATA_UE) << ST_KIND_LSB), ST_VALID | ST_KIND_MASK, {
             what, ": ERR_STATUS"});
    rd_check(R_ERR_LOC, 32'(axl_fuse_cfg::pbank_of(b)) | (32'(line_set(la)) << LOC_SET_LSB),
             LOC_BANK_MASK | LOC_SET_MASK, {what, ": ERR_LOC bank and set"});
    rd_check(R_ERR_LA_LO, la[31:0], '1, {what, ": ERR_LA_LO"});
    rd_check(R_ERR_LA_HI, 32'(la[33:32]), 32'h3, {what, ": ERR_LA_HI"});
    rd(R_ERR_SYNDROME, d);
    check(d[7:0] != 8'd0, {what, ": ERR_SYNDROME 0 for an uncorrectable error"});
    rd(R_ERR_COUNT, d);
    check(d[31:16] >= 16'd1 && d[15:0] == 16'd0, $sformatf(
          "%s: ERR_COUNT 0x%08h, expected uncorrectable >= 1 and correctable 0", what, d));
    // a later read of the line: SLVERR on every beat
    env.model.add_dram_error(a, a + 40'd63, SLVERR);
    t = mk_line(1'b0, p, 4, a);
    env.send(t);
    env.wait_idle();
    check(t.resp.size() == AXL_LINE_BYTES / PBYTES, $sformatf(
          "%s: read after the eviction returned %0d beats", what, t.resp.size()));
    foreach (t.resp[k]) begin
      check(t.resp[k] == SLVERR, $sformatf(
            "%s: read after the eviction, beat %0d RRESP %0d, expected SLVERR", what, k, t.resp[k]
            ));
    end
    // a write of the whole line makes it good again
    line_write(la, p);
    void'(env.model.rd_err.pop_back());
    t = mk_line(1'b0, (p + 1) % int'(NP), 4, a);
    env.send(t);
    env.wait_idle();
    foreach (t.resp[k]) begin
      check(t.resp[k] == 2'b00, $sformatf(
            "%s: read after the rewrite, beat %0d RRESP %0d, expected OKAY", what, k, t.resp[k]));
    end
    env.wait_cycles(SETTLE);
    clear_log(what);
    n_cases++;
  endtask

  virtual task body();
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    next_port = 0;
    n_cases = 0;
    cursor = VICTIM_BASE[39:6];
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    // prefetcher off: a prefetch fill in the armed bank would take the injection
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int b = 0; b < int'(DV_CFG.num_banks) && inj_ok; b++) victim_case(b);
    check(n_cases == DV_CFG.num_banks, $sformatf(
          "%0d of %0d banks completed the case", n_cases, DV_CFG.num_banks));
    $display("race_ue_victim: %0d dirty victims with an uncorrectable word evicted", n_cases);
  endtask
endclass
