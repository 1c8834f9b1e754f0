// -----------------------------------------------------------------------------------------------
// axl_test_maint_cmds -- every maintenance command kind and scope beside random traffic.
// Function : background random traffic (partition 0) on every port while directed lines are
//            written and maintained one command at a time (irq_maint_o, MAINT_STATUS idle and
//            DONE_COUNT one up, IRQ_STATUS.MAINT set and cleared): a clean with the interrupt
//            masked; clean, clean-and-invalidate and invalidate of short ranges; clean of a
//            long range over the shared background range; every way of one set by set and way
//            for each kind (the bank changes with the kind); partition 1 lines cleaned,
//            invalidated, cleaned and invalidated; whole-cache clean; with the traffic stopped,
//            four cleans queued behind a long one and a fifth push refused with PSLVERR,
//            whole-cache invalidate and clean-and-invalidate (STATUS.VALID_ANY 0, hash-mask
//            write accepted). After each
//            clean the DRAM image of the scope's written lines holds every write whose B came
//            before the push; after each invalidate the directed lines read exactly the DRAM
//            image (discarded dirty data counted). Scoreboards check every access; the test
//            ends with the whole-cache clean and image compare.
// Latency  : DRAM model latency 60 cycles (400 for the queue-full step).
// Handshake: APB through axl_maint_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_maint_cmds extends axl_test_maint_base;
  localparam bit [33:0] DIR_LA = 34'h00_0030_0000;  // directed lines: line address base
  localparam bit [39:0] PART_BASE = 40'h00_0600_0000;  // lines written with partition 1
  localparam int unsigned SW_TAG0 = 32'h2000;  // tags of the set-and-way lines
  localparam int unsigned PART_ID = 1;
  localparam int unsigned N_SHORT = 12;  // lines of the short ranges
  localparam int unsigned N_PART = 24;
  localparam int unsigned N_QFULL = 64;  // dirty lines before the queue-full step

  bit [33:0]   cursor;
  int unsigned sw_tag;
  int unsigned n_discarded;

  function new(axl_env e);
    super.new(e, "maint_cmds");
    max_cycles = 1500000;
    cursor = DIR_LA;
    sw_tag = SW_TAG0;
    n_discarded = 0;
  endfunction

  // n fresh consecutive directed lines
  function void fresh(int n, ref bit [33:0] las[$]);
    line_run(cursor, n, las);
    cursor += 34'(n);
  endfunction

  // One fresh line in each of the ways of (bank, set)
  function void fresh_set(int bk, int set, ref bit [33:0] las[$]);
    las.delete();
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) las.push_back(mctl.line_at(bk, set, sw_tag++));
  endfunction

  task clean_and_check(axl_maint_ctl::cmd_t c);
    bit ok;
    run_cmd(c, ok, 1'b1);
  endtask

  task inval_and_check(axl_maint_ctl::cmd_t c, bit [33:0] las[$], bit [4:0] user);
    bit ok;
    int nd;
    run_cmd(c, ok);
    if (!ok) return;
    read_vs_dram(las, user, mctl.cmd_str(c), nd);
    n_discarded += nd;
  endtask

  // A clean with the interrupt disabled: IRQ_STATUS.MAINT sets, irq_maint_o stays low until
  // the enable is set
  task step_irq_masked();
    bit [33:0]           las[$];
    axl_maint_ctl::cmd_t c;
    bit                  err;
    bit                  ok;
    longint              t_busy;
    fresh(N_SHORT, las);
    write_lines(las, 5'd0);
    reg_write(R_IRQ_ENABLE, 32'h0);
    c = mctl.mk_range(axl_maint_ctl::K_CLEAN, {las[0], 6'd0}, {las[$], 6'd0});
    mctl.push(c, err);
    check(!err, "clean with the interrupt masked: push answered PSLVERR");
    mctl.wait_done(cmd_wait, ok, t_busy);
    check(ok, "clean with the interrupt masked did not complete");
    rd_check(R_IRQ_STATUS, axl_maint_ctl::IRQ_MAINT, axl_maint_ctl::IRQ_MAINT,
             "IRQ_STATUS.MAINT after a completion with the enable clear");
    env.wait_cycles(8);
    check(!g_irq_maint, "irq_maint_o high with IRQ_ENABLE.MAINT clear");
    reg_write(R_IRQ_ENABLE, axl_maint_ctl::IRQ_MAINT);
    env.wait_cycles(8);
    check(g_irq_maint, "irq_maint_o low after IRQ_ENABLE.MAINT was set with the status set");
    irq_ack("clean with the interrupt masked");
    if (ok) check_clean_image(c, "clean with the interrupt masked");
  endtask

  // Short ranges: clean, clean-and-invalidate, invalidate
  task step_short();
    bit [33:0] las[$];
    fresh(N_SHORT, las);
    write_lines(las, 5'd0);
    clean_and_check(mctl.mk_range(axl_maint_ctl::K_CLEAN, {las[0], 6'd13}, {las[$], 6'd40}));
    fresh(N_SHORT, las);
    write_lines(las, 5'd0);
    clean_and_check(mctl.mk_range(axl_maint_ctl::K_CLEAN_INV, {las[0], 6'd0}, {las[$], 6'd63}));
    fresh(N_SHORT, las);
    write_lines(las, 5'd0);
    inval_and_check(mctl.mk_range(axl_maint_ctl::K_INVAL, {las[0], 6'd1}, {las[$], 6'd0}), las,
                    5'd0);
  endtask

  // Long range: the shared background range and directed lines after it
  task step_long();
    bit [33:0] las[$];
    bit [33:0] extra[$];
    int        n;
    n = int'(DV_CFG.sets_per_bank) * 2;
    line_run(BG_SHARED[39:6] + 34'(BG_SHARED_SIZE / 64), n, extra);
    for (int i = 0; i < n; i += 3) las.push_back(extra[i]);
    write_lines(las, 5'd0);
    clean_and_check(mctl.mk_range(axl_maint_ctl::K_CLEAN, BG_SHARED, {extra[$], 6'd63}));
  endtask

  // Set and way: every way of one set of one bank (the bank changes with the kind)
  task step_set_way(int kind);
    bit [33:0]            las[$];
    bit [33:0]            all[$];
    axl_maint_ctl::cmd_t  c;
    axl_maint_ctl::cmd_t  first;
    bit                   ok;
    int                   nd;
    int                   set;
    for (int bk = kind % int'(DV_CFG.num_banks); bk <= kind % int'(DV_CFG.num_banks); bk++) begin
      set = $urandom_range(DV_CFG.sets_per_bank - 1, 0);
      fresh_set(bk, set, las);
      write_lines(las, 5'd0);
      for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
        c = mctl.mk_set_way(kind, bk, set, w);
        run_cmd(c, ok);
        if (w == 0) first = c;
      end
      // the image right after the last way's interrupt, against the first way's push
      // an invalidate's scope holds every line of the set; the directed ones are known
      if (kind == axl_maint_ctl::K_INVAL) begin
        read_vs_dram(las, 5'd0, $sformatf("invalidate set %0d of bank %0d", set, bk), nd);
        n_discarded += nd;
      end else begin
        check_clean_image(first, $sformatf("%s of every way", mctl.cmd_str(first)));
      end
      foreach (las[i]) all.push_back(las[i]);
    end
  endtask

  // Partition: lines written with partition 1 (the background uses partition 0)
  task step_part();
    bit [33:0] las[$];
    bit [39:0] hi;
    hi = PART_BASE + 40'(N_PART * 64);
    line_run(PART_BASE[39:6], N_PART, las);
    write_lines(las, 5'(PART_ID));
    clean_and_check(mctl.mk_part(axl_maint_ctl::K_CLEAN, PART_ID, PART_BASE, hi));
    write_lines(las, 5'(PART_ID));
    inval_and_check(mctl.mk_part(axl_maint_ctl::K_INVAL, PART_ID, PART_BASE, hi), las, 5'(PART_ID));
    write_lines(las, 5'(PART_ID));
    clean_and_check(mctl.mk_part(axl_maint_ctl::K_CLEAN_INV, PART_ID, PART_BASE, hi));
  endtask

  // Traffic stopped, the cache cleaned: N_QFULL dirty lines and a slow DRAM make the first of
  // four queued whole-cache cleans long; the fifth push is refused
  task step_queue_full();
    bit [33:0]           las[$];
    axl_maint_ctl::cmd_t c;
    axl_maint_ctl::cmd_t c0;
    bit                  err;
    bit                  ok;
    int unsigned         q;
    bit                  busy;
    longint              t_busy;
    clean_and_check(mctl.mk_all(axl_maint_ctl::K_CLEAN));
    fresh(N_QFULL, las);
    write_lines(las, 5'd0);
    set_dram(400, 1'b1, 90);
    for (int i = 0; i < 5; i++) begin
      c = mctl.mk_all(axl_maint_ctl::K_CLEAN);
      if (i == 4) begin
        mctl.read_status(q, busy);
        check(
          q == 4 && busy, $sformatf(
          "MAINT_STATUS queued %0d busy %0d with four cleans pushed, the first one long", q, busy));
      end
      mctl.push(c, err);
      if (i == 0) c0 = c;
      if (i < 4) check(!err, $sformatf("push %0d of four answered PSLVERR", i));
      else check(err, "fifth queued command accepted (no PSLVERR)");
    end
    mctl.wait_done(cmd_wait, ok, t_busy);
    check(ok, "four queued cleans never completed");
    wait_irq(16, ok);
    check(ok, "no maintenance interrupt after four queued cleans");
    irq_ack("queued cleans");
    set_dram(60, 1'b1, 90);
    check_clean_image(c0, "four queued whole-cache cleans");
  endtask

  // Traffic stopped: whole-cache invalidate, then clean-and-invalidate: no valid line left
  task step_all_quiet();
    bit [33:0] las[$];
    bit        ok;
    int        nd;
    pf_enable(1'b0);
    fresh(N_SHORT, las);
    write_lines(las, 5'd0);
    ports_idle();
    env.wait_cycles(200);
    inval_and_check(mctl.mk_all(axl_maint_ctl::K_INVAL), las, 5'd0);
    fresh(N_SHORT, las);
    write_lines(las, 5'd0);
    ports_idle();
    clean_and_check(mctl.mk_all(axl_maint_ctl::K_CLEAN_INV));
    rd_check(R_STATUS, 32'h0, axl_maint_ctl::ST_VALID_ANY, "STATUS.VALID_ANY after CLEAN_INV ALL");
    wr(R_HASH_MASK0, 32'(AXL_HASH_MASK0_RST), 4'hF, 1'b0, "hash mask write with no valid line");
    pf_enable(1'b1);
  endtask

  virtual task body();
    set_backpressure(80, 80, 10);
    set_dram(60, 1'b1, 90);
    irq_setup();
    bg_start();
    env.wait_cycles(300);
    step_irq_masked();
    step_short();
    step_long();
    step_set_way(axl_maint_ctl::K_CLEAN);
    step_set_way(axl_maint_ctl::K_INVAL);
    step_set_way(axl_maint_ctl::K_CLEAN_INV);
    step_part();
    clean_and_check(mctl.mk_all(axl_maint_ctl::K_CLEAN));
    bg_end();
    env.wait_idle();
    step_queue_full();
    step_all_quiet();
    $display("maint_cmds: %0d commands completed, %0d background transactions, %0d %s", n_cmds,
             n_bg, n_discarded, "directed lines with discarded data");
    $display("maint_cmds: %0d image bytes compared, %0d invalidation records", mctl.n_img_bytes,
             mctl.n_inval_records);
    check(mctl.n_refused == 1, $sformatf("%0d pushes refused, expected 1", mctl.n_refused));
    check(n_discarded > 0, "no invalidated line had dirty data to discard (check saw nothing)");
  endtask
endclass
