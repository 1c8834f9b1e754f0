// -----------------------------------------------------------------------------------------------
// axl_test_wb_user -- AWUSER of write-backs: the partition of what caused them.
// Function : prefetcher off, no other traffic. In every bank, with lines written (dirty) by
//            partition OWN and the cause in partition CAUSE (both below the configured count,
//            CAUSE nonzero and different from OWN): eviction by a miss (every way of a set
//            holds a dirty line, then a read miss of the set: each write-back carries CAUSE);
//            clean by maintenance (a dirty line, MAINT_CMD clean of its address range with PART
//            = CAUSE: its write-back carries CAUSE); a write that misses without allocating
//            (AWCACHE allocate clear, whole line: its write-back carries CAUSE). The DRAM
//            models record AWUSER per write; the scoreboards check every access against the
//            reference model. Rule: Interfaces chapter, manager ports, and Integration chapter,
//            requester-port user bits (a write-back carries the partition of the request or
//            maintenance operation that caused it).
// Latency  : DRAM model latency 30 cycles.
// Handshake: APB through the register helpers and axl_maint_ctl; AXI through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_wb_user extends axl_test_regs;
  localparam bit [3:0] CACHE_ALLOC = 4'b1111;
  localparam bit [3:0] CACHE_NO_ALLOC = 4'b0011;  // AWCACHE[3] (allocate) clear
  localparam int unsigned TAG0 = 32'h5100;  // tags of the eviction case's lines
  localparam int unsigned TAG_CLEAN = 32'h5200;
  localparam int unsigned TAG_NALLOC = 32'h5300;
  localparam int unsigned DRAM_WAIT = 20000;

  int unsigned own;
  int unsigned cause;
  int unsigned n_checked;  // write-backs whose AWUSER was checked

  function new(axl_env e);
    super.new(e, "wb_user");
    max_cycles = 400000;
    own = (DV_CFG.num_parts > 2) ? 2 : 0;
    cause = DV_CFG.num_parts - 1;
    n_checked = 0;
  endfunction

  // A whole-line access of partition part, no-prefetch hint
  function axl_axi_txn mk_part_line(bit wr, int p, int id, bit [33:0] la, int part,
                                    bit [3:0] cache);
    axl_axi_txn t;
    t = mk_line(wr, p, id, {la, 6'd0});
    t.user = {2'd1, 3'(part)};
    t.cache = cache;
    return t;
  endfunction

  task send_idle(axl_axi_txn t);
    env.send(t);
    env.wait_idle();
    env.wait_cycles(1);
  endtask

  task dram_idle(string what);
    bit ok;
    wait_dram_idle(DRAM_WAIT, ok);
    check(ok, {what, ": the DRAM models did not become idle"});
  endtask

  function void clear_dram();
    foreach (env.dram[m]) env.dram[m].clear_counters();
  endfunction

  // Write-backs of line la since the counters were cleared, each checked to carry exp
  function int unsigned check_wb(bit [33:0] la, int unsigned exp, string what);
    int unsigned n;
    n = 0;
    foreach (env.dram[m]) begin
      if (!env.dram[m].aw_user.exists(la)) continue;
      foreach (env.dram[m].aw_user[la][i]) begin
        n++;
        n_checked++;
        check(env.dram[m].aw_user[la][i] == 3'(exp), $sformatf(
              "%s: write-back of line %09h carries AWUSER %0d, expected partition %0d",
              what,
              la,
              env.dram[m].aw_user[la][i],
              exp
              ));
      end
    end
    return n;
  endfunction

  // Every way of a set holds a dirty line of OWN; a read miss of CAUSE evicts one of them
  task evict_case(int unsigned b);
    bit [33:0]   l[$];
    bit [33:0]   miss;
    int unsigned s;
    int unsigned n;
    string       what;
    s = 3 + 2 * b;
    what = $sformatf("eviction, bank %0d set %0d", b, s);
    for (int i = 0; i < int'(DV_CFG.num_ways); i++) begin
      l.push_back(line_at(b, s, TAG0 + i));
      send_idle(mk_part_line(1'b1, i % int'(NP), 1, l[i], own, CACHE_ALLOC));
    end
    dram_idle(what);
    clear_dram();
    miss = line_at(b, s, TAG0 + DV_CFG.num_ways);
    send_idle(mk_part_line(1'b0, b % int'(NP), 2, miss, cause, CACHE_ALLOC));
    dram_idle(what);
    n = 0;
    foreach (l[i]) n += check_wb(l[i], cause, what);
    check(n >= 1, $sformatf("%s: the miss of a full set of dirty lines wrote nothing back", what));
  endtask

  // A dirty line of OWN cleaned by a command with PART = CAUSE
  task clean_case(int unsigned b);
    bit [33:0]           la;
    bit                  err;
    bit                  ok;
    longint              t_busy;
    axl_maint_ctl::cmd_t c;
    string               what;
    la = line_at(b, 4 + 2 * b, TAG_CLEAN);
    what = $sformatf("clean, bank %0d line %09h", b, la);
    send_idle(mk_part_line(1'b1, b % int'(NP), 3, la, own, CACHE_ALLOC));
    dram_idle(what);
    clear_dram();
    c = mctl.mk_range(axl_maint_ctl::K_CLEAN, {la, 6'd0}, {la, 6'd63});
    c.part = cause;
    mctl.push(c, err);
    check(!err, {what, ": MAINT_CMD push answered PSLVERR"});
    mctl.wait_done(100000, ok, t_busy);
    check(ok, {what, ": the clean did not complete"});
    dram_idle(what);
    check(check_wb(la, cause, what) == 1, {what, ": not written back once"});
  endtask

  // A whole-line write of CAUSE that misses without allocating
  task nalloc_case(int unsigned b);
    bit [33:0] la;
    string     what;
    la = line_at(b, 5 + 2 * b, TAG_NALLOC);
    what = $sformatf("non-allocating write, bank %0d line %09h", b, la);
    clear_dram();
    send_idle(mk_part_line(1'b1, b % int'(NP), 4, la, cause, CACHE_NO_ALLOC));
    dram_idle(what);
    check(check_wb(la, cause, what) == 1, {what, ": not written back once"});
  endtask

  virtual task body();
    set_dram(30, 1'b0, 100);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    check(cause != own && cause != 0, "partition choice");
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      evict_case(b);
      clean_case(b);
      nalloc_case(b);
    end
    check(n_checked >= 3 * DV_CFG.num_banks, $sformatf(
          "%0d write-backs checked, expected at least %0d", n_checked, 3 * DV_CFG.num_banks));
    $display("wb_user: %0d write-backs checked (own partition %0d, cause %0d)", n_checked, own,
             cause);
  endtask
endclass
