// -----------------------------------------------------------------------------------------------
// axl_test_maint_smoke -- directed bring-up of the maintenance engine at the top level.
// Function : drives the engine's command link (mnt_cmd; the testbench top forces it for this
//            test while the register block's MAINT registers do not drive it) and checks, from
//            the Maintenance engine chapter (Semantics): after a CLEAN of the whole cache every
//            line written before the command is in the DRAM model as the reference model has it;
//            a short RANGE (line walk) and a long RANGE (set walk) clean exactly their lines
//            (dirty lines just outside the range stay out of memory); CLEAN_INV of partition 0,
//            CLEAN by SET_WAY, INVAL of the whole cache after a clean (the final read-back then
//            refills every line from memory); TOP_WAYS clean-and-invalidate and zero of the
//            upper half of the ways; the queue takes four commands and then holds
//            ready low; a CLEAN beside random traffic. Every command must complete (status done
//            count) within a time-out. Read data is checked by the scoreboards throughout.
// Latency  : DRAM model latency 20 cycles.
// Handshake: a command is pushed as a one-cycle valid while ready is high, as the register
//            block pushes; completion seen in the status copied every cycle.
// -----------------------------------------------------------------------------------------------
class axl_test_maint_smoke extends axl_test_base;
  // Link to the testbench top (forced onto the engine's command input, status copied back)
  static bit              cmd_valid;
  static axl_mnt_cmd_t    cmd;
  static int              cmd_taken;
  static bit              cmd_ready;
  static axl_mnt_status_t status;

  localparam int unsigned NB = DV_CFG.num_banks;
  localparam int unsigned SETS = DV_CFG.sets_per_bank;
  localparam int unsigned WAYS = DV_CFG.num_ways;
  localparam int unsigned DONE_TIMEOUT = 200000;  // cycles for a command to complete
  localparam bit [39:0] BASE = 40'h00_0200_0000;

  int unsigned n_cmds;  // commands pushed
  int unsigned nl;      // lines of the footprint
  bit          verbose;  // print the first differing byte of a line expected in memory

  function new(axl_env e);
    super.new("maint_smoke", e);
    max_cycles = 2000000;
    cmd_valid = 1'b0;
    cmd = '0;
    cmd_taken = 0;
    n_cmds = 0;
    nl = 2 * NB * SETS;
  endfunction

  function axl_mnt_cmd_t mk_cmd(axl_mnt_kind_e kind, axl_mnt_scope_e scope);
    axl_mnt_cmd_t c;
    c = '0;
    c.kind = kind;
    c.scope = scope;
    return c;
  endfunction

  // Push one command as the register block does: a one-cycle valid in a cycle where the queue
  // has room (ready), so the queue always takes it.
  task push_cmd(axl_mnt_cmd_t c);
    int taken0;
    taken0 = cmd_taken;
    @(negedge env.s_vif[0].clk);
    while (!cmd_ready) @(negedge env.s_vif[0].clk);
    cmd = c;
    cmd_valid = 1'b1;
    @(negedge env.s_vif[0].clk);
    cmd_valid = 1'b0;
    check(cmd_taken == taken0 + 1, "command push with ready high not taken");
    n_cmds++;
  endtask

  // Wait until every pushed command has completed.
  task wait_done(string what);
    int unsigned waited;
    waited = 0;
    while (status.done_cnt != AXL_MNT_DONE_W'(n_cmds) && waited < DONE_TIMEOUT) begin
      env.wait_cycles(1);
      waited++;
    end
    check(status.done_cnt == AXL_MNT_DONE_W'(n_cmds), $sformatf(
          "%s: %0d commands completed of %0d", what, status.done_cnt, n_cmds));
    check(!status.wb_err, $sformatf("%s: write-back error flagged", what));
    $display("maint_smoke: %s complete after %0d cycles", what, waited);
  endtask

  function bit [39:0] line_addr(int unsigned i);
    return BASE + 40'(i) * 40'd64;
  endfunction

  // Does memory hold the reference model's content of line i? (a byte written by racing writes
  // may legally hold either value)
  function bit line_in_mem(int unsigned i);
    bit [39:0]   a;
    int unsigned m;
    bit [7:0]    vals[$];
    bit          ok;
    a = line_addr(i);
    m = bank_of(a[39:6]) / (NB / NM);
    for (int b = 0; b < int'(AXL_LINE_BYTES); b++) begin
      env.model.legal_values(a + 40'(b), env.cycle(), env.cycle(), vals);
      ok = 1'b0;
      foreach (vals[k]) if (env.dram[m].peek(a + 40'(b)) == vals[k]) ok = 1'b1;
      if (!ok) begin
        if (verbose)
          $display(
            "maint_smoke: line %h byte %0d memory %h, legal %p",
            a,
            b,
            env.dram[m].peek(
              a + 40'(b)
            ),
            vals
          );
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void check_lines(int unsigned lo, int unsigned hi, bit exp, string what);
    int unsigned bad;
    bad = 0;
    verbose = exp;
    for (int unsigned i = lo; i <= hi; i++) if (line_in_mem(i) != exp) bad++;
    check(
      bad == 0, $sformatf(
      "%s: %0d lines of %0d to %0d %s memory", what, bad, lo, hi, exp ? "not in" : "unexpectedly in"
      ));
  endfunction

  // Write lines lo..hi with new data, spread over the ports, and wait until all are answered.
  task write_lines(int unsigned lo, int unsigned hi);
    for (int unsigned i = lo; i <= hi; i++)
      env.send(mk_line(1'b1, int'(i % NP), int'(i % 8), line_addr(i)));
    env.wait_idle();
  endtask

  virtual task body();
    axl_mnt_cmd_t c;
    int unsigned  f;
    int unsigned  l;
    logic [AXL_MNT_DONE_W-1:0] done0;
    set_dram(20, 1'b0, 100);

    // 1. clean of the whole cache
    write_lines(0, nl - 1);
    push_cmd(mk_cmd(AXL_MNT_CLEAN, AXL_MNT_SCOPE_ALL));
    wait_done("clean all");
    check_lines(0, nl - 1, 1'b1, "clean all");

    // 2. short range: lines f..l (fewer than the sets of a bank), from inside the first line to
    // inside the last; the lines around it stay dirty in the cache
    f = 10;
    l = f + SETS / 2;
    write_lines(f - 1, l + 1);
    c = mk_cmd(AXL_MNT_CLEAN, AXL_MNT_SCOPE_RANGE);
    c.start_pa = line_addr(f) + 40'd17;
    c.end_pa = line_addr(l) + 40'd3;
    push_cmd(c);
    wait_done("clean short range");
    check_lines(f, l, 1'b1, "clean short range");
    check_lines(f - 1, f - 1, 1'b0, "clean short range, line before");
    check_lines(l + 1, l + 1, 1'b0, "clean short range, line after");

    // 3. long range (set walk with tag bounds), clean and invalidate
    f = SETS + 3;
    l = f + SETS + 5;
    write_lines(f - 2, l + 2);
    c = mk_cmd(AXL_MNT_CLEAN_INV, AXL_MNT_SCOPE_RANGE);
    c.start_pa = line_addr(f);
    c.end_pa = line_addr(l) + 40'd63;
    push_cmd(c);
    wait_done("clean-inv long range");
    check_lines(f, l, 1'b1, "clean-inv long range");
    check_lines(f - 2, f - 1, 1'b0, "clean-inv long range, lines before");
    check_lines(l + 1, l + 2, 1'b0, "clean-inv long range, lines after");

    // 4. partition 0 (every request carries partition 0): clean and invalidate
    push_cmd(mk_cmd(AXL_MNT_CLEAN_INV, AXL_MNT_SCOPE_PART));
    wait_done("clean-inv partition 0");
    check_lines(0, nl - 1, 1'b1, "clean-inv partition 0");

    // 5. set and way: every way of the set of line 5
    write_lines(5, 5);
    for (int w = 0; w < int'(WAYS); w++) begin
      c = mk_cmd(AXL_MNT_CLEAN, AXL_MNT_SCOPE_SET_WAY);
      c.bank = AXL_BANK_IDX_W'(bank_of(line_addr(5) >> 6));
      c.set = AXL_SET_IDX_W'(set_of(line_addr(5) >> 6));
      c.way = AXL_WAY_IDX_W'(w);
      push_cmd(c);
    end
    wait_done("clean set and ways");
    check_lines(5, 5, 1'b1, "clean set and ways");

    // 6a. the top ways (the split's scope, sent here on the command link): clean and invalidate
    // ways W/2 and up, then invalidate them with zero data; every line is then refilled from
    // memory or still dirty in the lower ways, and a whole-cache clean puts all in memory
    write_lines(0, nl - 1);
    c = mk_cmd(AXL_MNT_CLEAN_INV, AXL_MNT_SCOPE_TOP_WAYS);
    c.way = AXL_WAY_IDX_W'(WAYS / 2);
    push_cmd(c);
    wait_done("clean-inv top ways");
    c = mk_cmd(AXL_MNT_INVAL, AXL_MNT_SCOPE_TOP_WAYS);
    c.way = AXL_WAY_IDX_W'(WAYS / 2);
    c.zero = 1'b1;
    push_cmd(c);
    wait_done("zero top ways");
    for (int unsigned i = 0; i < nl; i += 7) env.send(mk_line(1'b0, int'(i % NP), 1, line_addr(i)));
    env.wait_idle();
    push_cmd(mk_cmd(AXL_MNT_CLEAN, AXL_MNT_SCOPE_ALL));
    wait_done("clean all after top ways");
    check_lines(0, nl - 1, 1'b1, "clean all after top ways");

    // 6. the queue: four commands are taken, then ready stays low until one completes
    write_lines(0, nl - 1);
    done0 = status.done_cnt;
    for (int k = 0; k < int'(AXL_MNT_QDEPTH); k++)
      push_cmd(mk_cmd(AXL_MNT_CLEAN, AXL_MNT_SCOPE_ALL));
    env.wait_cycles(2);
    check(status.queued == AXL_MNT_QCNT_W'(AXL_MNT_QDEPTH) || status.done_cnt != done0, $sformatf(
          "queue: %0d commands queued after four pushes", status.queued));
    check(status.busy, "queue: engine not busy with four commands queued");
    check(!cmd_ready || status.done_cnt != done0, "queue: ready high with four commands queued");
    wait_done("four queued cleans");
    check_lines(0, nl - 1, 1'b1, "four queued cleans");

    // 7. clean beside random traffic, then a final clean; memory holds everything written
    fork
      begin
        bit [39:0] lo[NP];
        bit [39:0] hi[NP];
        foreach (lo[p]) begin
          lo[p] = line_addr(0);
          hi[p] = line_addr(nl);
        end
        rand_traffic_all(lo, hi, 300, 8);
      end
      begin
        env.wait_cycles(200);
        push_cmd(mk_cmd(AXL_MNT_CLEAN, AXL_MNT_SCOPE_ALL));
        wait_done("clean beside traffic");
      end
    join
    env.wait_idle();
    push_cmd(mk_cmd(AXL_MNT_CLEAN, AXL_MNT_SCOPE_ALL));
    wait_done("final clean");
    check_lines(0, nl - 1, 1'b1, "final clean");

    // 8. invalidate everything (all clean now): the read-back refills every line from memory
    push_cmd(mk_cmd(AXL_MNT_INVAL, AXL_MNT_SCOPE_ALL));
    wait_done("inval all");
  endtask
endclass
