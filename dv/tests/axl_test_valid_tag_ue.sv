// -----------------------------------------------------------------------------------------------
// axl_test_valid_tag_ue -- STATUS.VALID_ANY after an uncorrectable tag entry in every way of a set.
// Function : for every configured bank, from an empty cache (whole-cache clean-and-invalidate,
//            STATUS.VALID_ANY 0): the lines of one set, one per way, are read (resident, clean).
//            Way by way: ERR_INJ arms two tag bits, a whole-line write of the way's line (the tag
//            write that sets dirty) stores its entry with the valid and dirty bits inverted, and
//            the next read of the line meets the uncorrectable entry (SLVERR, the way
//            invalidated, the written data lost: the reference model enters the memory image).
//            While a way of the set still holds its line VALID_ANY must read 1; after the last
//            way it must read 0 and a HASH_MASK0 write of its own value must be accepted. Then
//            every line of the set is read again (refilled from memory, OKAY), VALID_ANY reads 1,
//            and a second whole-cache clean-and-invalidate brings it back to 0: the count of sets
//            holding a valid line neither lost nor kept a set across the uncorrectable entries.
//            Rule: Registers chapter, STATUS (VALID_ANY) and HASH_MASK (writable only while
//            VALID_ANY is 0); bank chapter, Initialization (the sets holding a valid line follow
//            the tag writes, an uncorrectable entry's lost state never counts) and ECC handling
//            (an uncorrectable tag entry gives SLVERR and invalidates its way).
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: maintenance through the register driver; injection as the ecc test arms it.
// -----------------------------------------------------------------------------------------------
class axl_test_valid_tag_ue extends axl_test_valid_any;
  localparam bit [39:0] VT_BASE = 40'h00_0F00_0000;

  int unsigned n_ways_done;

  function new(axl_env e);
    super.new(e);
    name = "valid_tag_ue";
    n_ways_done = 0;
  endfunction

  // The k-th line (k from 0) of bank b, set s at or above line address base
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

  task set_case(int unsigned b);
    bit [33:0]  las[$];
    bit [33:0]  base;
    bit [7:0]   mem[64];
    bit [31:0]  c0;
    bit [31:0]  c1;
    longint     t_clean;
    string      what;
    string      why;
    axl_axi_txn t;
    int unsigned s;
    int          p;
    base = VT_BASE[39:6] + 34'(b) * 34'h10_0000;
    s = line_set(base);
    for (int k = 0; k < int'(DV_CFG.num_ways); k++) las.push_back(set_line(b, s, k, base));
    what = $sformatf("bank %0d set %0d", b, s);
    empty_cache(what);
    // every way of the set holds a clean line
    foreach (las[k]) line_read(las[k], pick_port());
    env.wait_cycles(SETTLE);
    rd_check(R_STATUS, ST_VALID_ANY, ST_VALID_ANY, {what, ": STATUS.VALID_ANY with the set full"});
    foreach (las[k]) begin
      string wk;
      wk = $sformatf("%s way of line %09h", what, las[k]);
      p = pick_port();
      t_clean = env.cycle();
      arm(2'd2, 2'd0, b, wk);
      if (!inj_ok) return;
      line_write(las[k], p);  // write hit of a clean line: the tag write that sets dirty
      wait_injected(INJ_TAG_MASK, wk);
      if (!inj_ok) return;
      rd(R_ERR_COUNT, c0);
      env.model.tag_ue_open(las[k], env.cycle());
      t = mk_line(1'b0, (p + 1) % int'(NP), 4, {las[k], 6'd0});  // meets the entry: SLVERR
      env.send(t);
      env.wait_idle();
      env.wait_cycles(SETTLE);
      check(t.resp.size() > 0 && t.resp[0] == SLVERR, $sformatf(
            "%s: read of the uncorrectable entry answered %0d, expected SLVERR",
            wk,
            (t.resp.size() > 0) ? t.resp[0] : 0
            ));
      rd(R_ERR_COUNT, c1);
      check(c1[31:16] > c0[31:16], $sformatf(
            "%s: uncorrectable tag not counted (ERR_COUNT 0x%08h, then 0x%08h)", wk, c0, c1));
      mctl.dram_line(las[k], mem);
      why = env.model.tag_ue_close(las[k], env.cycle(), t_clean, mem);
      check(why == "", {wk, ": ", why});
      n_ways_done++;
      if (k + 1 < las.size()) begin
        rd_check(R_STATUS, ST_VALID_ANY, ST_VALID_ANY, {
                 wk, ": STATUS.VALID_ANY with other ways of the set valid"});
      end
    end
    rd_check(R_STATUS, 32'h0, ST_VALID_ANY, {
             what, ": STATUS.VALID_ANY with every way of the set invalidated"});
    wr(R_HASH_MASK0, hash_mask0, 4'hF, 1'b0, {what, ": HASH_MASK0 write with no valid line"});
    // the lines again from memory (OKAY): the set counts once more, then empty again
    foreach (las[k]) line_read(las[k], pick_port());
    rd_check(R_STATUS, ST_VALID_ANY, ST_VALID_ANY, {what, ": STATUS.VALID_ANY after the refills"});
    empty_cache({what, ", after the refills"});
    wr(R_HASH_MASK0, hash_mask0, 4'hF, 1'b0, {what, ": HASH_MASK0 write after the second empty"});
    clear_log(what);
    n_cases++;
  endtask

  virtual task body();
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    next_port = 0;
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int b = 0; b < int'(DV_CFG.num_banks) && inj_ok; b++) set_case(b);
    check(inj_ok, "an injection was not applied; cases skipped");
    check(n_cases == DV_CFG.num_banks, $sformatf(
          "%0d cases run, expected %0d", n_cases, DV_CFG.num_banks));
    check(n_ways_done == DV_CFG.num_banks * DV_CFG.num_ways, $sformatf(
          "%0d ways met an uncorrectable entry, expected %0d",
          n_ways_done,
          DV_CFG.num_banks * DV_CFG.num_ways
          ));
    $display("valid_tag_ue: %0d sets, %0d uncorrectable tag entries", n_cases, n_ways_done);
  endtask
endclass
