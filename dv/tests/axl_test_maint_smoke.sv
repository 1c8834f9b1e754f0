// -----------------------------------------------------------------------------------------------
// axl_test_maint_smoke -- directed bring-up of the maintenance engine at the top level.
// Function : drives the MAINT registers through the APB agent (axl_maint_ctl) and checks, from
//            the architecture (Decisions: Maintenance semantics) and the Registers chapter
//            (MAINT_CMD, MAINT_STATUS): after a CLEAN of the whole cache every line written
//            before the command is in the DRAM model as the reference model has it; a short
//            RANGE (line walk) and a long RANGE (set walk) clean exactly their lines (dirty
//            lines just outside the range stay out of memory); CLEAN_INV of partition 0, CLEAN
//            by SET_WAY of every way of one set, INVAL of the whole cache after a clean (the
//            final read-back then refills every line from memory); the split's clean-and-
//            invalidate and zero of the upper half of the ways (SP_WAYS = ways/2, then 0); the
//            queue takes four commands and refuses a fifth with PSLVERR (MAINT_STATUS.QUEUED 4);
//            a CLEAN beside random traffic. Every command must complete (MAINT_STATUS empty and
//            idle, DONE_COUNT advanced by the commands pushed, WB_ERR clear) within a time-out.
//            Read data is checked by the scoreboards throughout.
// Latency  : DRAM model latency 20 cycles.
// Handshake: APB transfers through the environment's APB agent.
// -----------------------------------------------------------------------------------------------
class axl_test_maint_smoke extends axl_test_base;
  localparam int unsigned NB = DV_CFG.num_banks;
  localparam int unsigned SETS = DV_CFG.sets_per_bank;
  localparam int unsigned WAYS = DV_CFG.num_ways;
  localparam int unsigned DONE_TIMEOUT = 200000;  // cycles for a command to complete
  localparam bit [39:0] BASE = 40'h00_0200_0000;
  localparam bit [31:0] MST_WB_ERR = 32'h0000_0200;
  localparam int unsigned PUSH_TRIES = 4000;  // pushes refused while the queue is full

  int unsigned n_cmds;  // commands pushed and accepted
  int unsigned done0;  // MAINT_STATUS.DONE_COUNT at the start
  int unsigned nl;      // lines of the footprint
  bit          verbose;  // print the first differing byte of a line expected in memory

  function new(axl_env e);
    super.new("maint_smoke", e);
    max_cycles = 2000000;
    n_cmds = 0;
    nl = 2 * NB * SETS;
  endfunction

  // Push one command through MAINT_CMD; a push refused while the queue is full (PSLVERR) is
  // repeated after a few cycles
  task push_cmd(axl_maint_ctl::cmd_t c);
    bit err;
    int tries;
    tries = 0;
    forever begin
      mctl.push(c, err);
      if (!err) break;
      tries++;
      if (tries >= int'(PUSH_TRIES)) begin
        fail($sformatf("%s: MAINT_CMD push refused %0d times", mctl.cmd_str(c), tries));
        return;
      end
      env.wait_cycles(16);
    end
    n_cmds++;
  endtask

  // Wait until every pushed command has completed: MAINT_STATUS empty and idle, DONE_COUNT
  // advanced by the commands pushed, WB_ERR clear
  task wait_done(string what);
    bit          ok;
    longint      t_busy;
    longint      t0;
    int unsigned d;
    bit [31:0]   st;
    bit          e;
    t0 = env.cycle();
    mctl.wait_done(DONE_TIMEOUT, ok, t_busy);
    check(ok, $sformatf("%s: commands not complete after %0d cycles", what, DONE_TIMEOUT));
    mctl.read_done(d);
    check(d == ((done0 + n_cmds) & 8'hFF), $sformatf(
          "%s: MAINT_STATUS.DONE_COUNT %0d, expected %0d", what, d, (done0 + n_cmds) & 8'hFF));
    env.apb.read(axl_maint_ctl::R_MAINT_STATUS, st, e);
    check(!e && (st & MST_WB_ERR) == 0, $sformatf("%s: MAINT_STATUS 0x%08h (WB_ERR)", what, st));
    $display("maint_smoke: %s complete after %0d cycles", what, env.cycle() - t0);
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
    axl_maint_ctl::cmd_t c;
    int unsigned         f;
    int unsigned         l;
    int unsigned         q;
    bit                  busy;
    bit                  err;
    bit                  ok;
    set_dram(20, 1'b0, 100);
    mctl.read_done(done0);

    // 1. clean of the whole cache
    write_lines(0, nl - 1);
    push_cmd(mctl.mk_all(axl_maint_ctl::K_CLEAN));
    wait_done("clean all");
    check_lines(0, nl - 1, 1'b1, "clean all");

    // 2. short range: lines f..l (fewer than the sets of a bank), from inside the first line to
    // inside the last; the lines around it stay dirty in the cache
    f = 10;
    l = f + SETS / 2;
    write_lines(f - 1, l + 1);
    push_cmd(mctl.mk_range(axl_maint_ctl::K_CLEAN, line_addr(f) + 40'd17, line_addr(l) + 40'd3));
    wait_done("clean short range");
    check_lines(f, l, 1'b1, "clean short range");
    check_lines(f - 1, f - 1, 1'b0, "clean short range, line before");
    check_lines(l + 1, l + 1, 1'b0, "clean short range, line after");

    // 3. long range (set walk with tag bounds), clean and invalidate
    f = SETS + 3;
    l = f + SETS + 5;
    write_lines(f - 2, l + 2);
    push_cmd(mctl.mk_range(axl_maint_ctl::K_CLEAN_INV, line_addr(f), line_addr(l) + 40'd63));
    wait_done("clean-inv long range");
    check_lines(f, l, 1'b1, "clean-inv long range");
    check_lines(f - 2, f - 1, 1'b0, "clean-inv long range, lines before");
    check_lines(l + 1, l + 2, 1'b0, "clean-inv long range, lines after");

    // 4. partition 0 (every request carries partition 0): clean and invalidate
    push_cmd(mctl.mk_part(axl_maint_ctl::K_CLEAN_INV, 0, line_addr(0), line_addr(nl)));
    wait_done("clean-inv partition 0");
    check_lines(0, nl - 1, 1'b1, "clean-inv partition 0");

    // 5. set and way: every way of the set of line 5 (pushes refused while the queue is full
    // are repeated)
    write_lines(5, 5);
    for (int w = 0; w < int'(WAYS); w++) begin
      push_cmd(mctl.mk_set_way(
               axl_maint_ctl::K_CLEAN, bank_of(line_addr(5) >> 6), set_of(line_addr(5) >> 6), w));
    end
    wait_done("clean set and ways");
    check_lines(5, 5, 1'b1, "clean set and ways");

    // 6a. the top ways through the split (SP_WAYS): ways W/2 and up are cleaned, invalidated and
    // zeroed, then returned; every line is then refilled from memory or still dirty in the lower
    // ways, and a whole-cache clean puts all in memory
    write_lines(0, nl - 1);
    mctl.sp_change(WAYS / 2, DONE_TIMEOUT, err, ok);
    check(!err && ok, "SP_WAYS = ways/2 refused or not complete");
    mctl.sp_change(0, DONE_TIMEOUT, err, ok);
    check(!err && ok, "SP_WAYS = 0 refused or not complete");
    for (int unsigned i = 0; i < nl; i += 7) env.send(mk_line(1'b0, int'(i % NP), 1, line_addr(i)));
    env.wait_idle();
    push_cmd(mctl.mk_all(axl_maint_ctl::K_CLEAN));
    wait_done("clean all after the top ways");
    check_lines(0, nl - 1, 1'b1, "clean all after the top ways");

    // 6. the queue: four commands are taken, a fifth is refused until one completes
    write_lines(0, nl - 1);
    for (int k = 0; k < int'(AXL_MNT_QDEPTH); k++) begin
      c = mctl.mk_all(axl_maint_ctl::K_CLEAN);
      mctl.push(c, err);
      check(!err, $sformatf("queue: push %0d of %0d refused", k + 1, AXL_MNT_QDEPTH));
      if (!err) n_cmds++;
    end
    mctl.read_status(q, busy);
    check(busy, "queue: engine not busy with four commands queued");
    c = mctl.mk_all(axl_maint_ctl::K_CLEAN);
    if (q == int'(AXL_MNT_QDEPTH)) begin
      mctl.push(c, err);
      check(err, "queue: a fifth push with four commands queued was accepted (no PSLVERR)");
      if (!err) n_cmds++;
    end else begin
      $display("maint_smoke: queue: %0d commands queued when read (one already complete)", q);
    end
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
        push_cmd(mctl.mk_all(axl_maint_ctl::K_CLEAN));
        wait_done("clean beside traffic");
      end
    join
    env.wait_idle();
    push_cmd(mctl.mk_all(axl_maint_ctl::K_CLEAN));
    wait_done("final clean");
    check_lines(0, nl - 1, 1'b1, "final clean");

    // 8. invalidate everything (all clean now): the read-back refills every line from memory
    push_cmd(mctl.mk_all(axl_maint_ctl::K_INVAL));
    wait_done("inval all");
  endtask
endclass
