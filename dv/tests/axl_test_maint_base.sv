// -----------------------------------------------------------------------------------------------
// axl_test_maint_base -- shared steps of the maintenance, scratchpad split and scrubber tests.
// Function : background random traffic on every port (partition 0, private and shared ranges)
//            that runs until stopped; directed whole-line writes of chosen lines with known data
//            and partition; run_cmd(): one maintenance command pushed with the maintenance
//            interrupt enabled, its completion seen on irq_maint_o (cycle kept) and in
//            MAINT_STATUS, IRQ_STATUS.MAINT checked and cleared, the model settled; the DRAM
//            image of the scope after a clean; read_vs_dram(): lines read through the ports
//            must return the DRAM image exactly (a line that an invalidate emptied is refilled
//            from memory), with a count of the lines whose image differed from the data
//            written, so that the check is known to have seen discarded data.
// Latency  : APB transfers in the APB clock domain; commands wait up to cmd_wait cycles.
// Handshake: the tests call these from body(); the final whole-cache clean and image compare
//            is on (final_clean).
// -----------------------------------------------------------------------------------------------
class axl_test_maint_base extends axl_test_regs;
  localparam bit [11:0] R_CTRL_PF = 12'h018;  // CTRL, bit 0 PF_ENABLE
  localparam bit [39:0] BG_PRIV = 40'h00_0400_0000;  // background: private range of port p
  localparam bit [39:0] BG_PRIV_SIZE = 40'h1_0000;
  localparam bit [39:0] BG_SHARED = 40'h00_0500_0000;  // background: range shared by all ports
  localparam bit [39:0] BG_SHARED_SIZE = 40'h4000;
  localparam int unsigned BG_MAX_OUT = 12;  // open transactions per port of the background
  localparam int unsigned DIR_ID0 = 8;  // IDs of directed accesses: 8 to 15

  longint      cmd_wait = 200000;  // cycles a command may take
  bit          bg_stop;
  int          bg_done;
  int unsigned n_bg;
  bit [511:0]  wdata[bit [33:0]];  // data of the last whole-line write of a directed line
  int unsigned n_cmds;
  longint      t_irq;  // cycle at which the last command's interrupt was seen

  function new(axl_env e, string test_name);
    super.new(e, test_name);
    n_cmds = 0;
    n_bg = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Background traffic
  // ---------------------------------------------------------------------------------------------
  task bg_port(int p);
    axl_axi_txn t;
    while (!bg_stop) begin
      if ($urandom_range(99, 0) < 30) begin
        t = rand_txn(p, BG_SHARED, BG_SHARED + BG_SHARED_SIZE);
      end else begin
        t = rand_txn(p, BG_PRIV + 40'(p) * BG_PRIV_SIZE, BG_PRIV + 40'(p + 1) * BG_PRIV_SIZE);
      end
      t.user[2:0] = 3'd0;
      env.send_throttled(t, BG_MAX_OUT);
      n_bg++;
    end
    bg_done++;
  endtask

  task bg_start();
    bg_stop = 1'b0;
    bg_done = 0;
    id_range = DIR_ID0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        bg_port(pp);
      join_none
    end
  endtask

  task bg_end();
    bg_stop = 1'b1;
    wait (bg_done == int'(NP));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed whole-line writes and reads
  // ---------------------------------------------------------------------------------------------
  // Whole-line writes of every line of las (ports in turn) with AxUSER user; waits for all B
  task write_lines(bit [33:0] las[$], bit [4:0] user);
    axl_axi_txn ts[$];
    axl_axi_txn t;
    bit [511:0] v;
    foreach (las[i]) begin
      t = mk_line(1'b1, i % int'(NP), int'(DIR_ID0) + i % 8, {las[i], 6'd0});
      t.user = user;
      v = '0;
      for (int b = 0; b < AXL_LINE_BYTES; b++) begin
        v[8*b+:8] = t.data[b/PBYTES][8*(b%PBYTES)+:8];
      end
      wdata[las[i]] = v;
      env.send_throttled(t, 16);
      ts.push_back(t);
    end
    foreach (ts[i]) wait (ts[i].closed);
  endtask

  // Read every line of las and require the DRAM image exactly (no write of them may be in
  // flight). n_differ: lines whose image differed from their last whole-line write.
  task read_vs_dram(bit [33:0] las[$], bit [4:0] user, string what, output int n_differ);
    axl_axi_txn t;
    bit [7:0]   mem[64];
    bit [7:0]   got;
    bit         differ;
    int         bad;
    n_differ = 0;
    foreach (las[i]) begin
      mctl.dram_line(las[i], mem);
      differ = 1'b0;
      if (wdata.exists(las[i])) begin
        for (int b = 0; b < AXL_LINE_BYTES; b++) if (mem[b] != wdata[las[i]][8*b+:8]) differ = 1'b1;
      end
      if (differ) n_differ++;
      t = mk_line(1'b0, i % int'(NP), int'(DIR_ID0) + i % 8, {las[i], 6'd0});
      t.user = user;
      env.send(t);
      wait (t.closed);
      bad = 0;
      for (int b = 0; b < AXL_LINE_BYTES; b++) begin
        got = t.data[b/PBYTES][8*(b%PBYTES)+:8];
        if (got != mem[b]) bad++;
      end
      check(bad == 0, $sformatf(
            "%s: line %09h read %0d bytes that differ from the DRAM image (line still valid?)",
            what,
            las[i],
            bad
            ));
    end
    $display("%s: %0d lines read, %0d of them with discarded data", name, las.size(), n_differ);
  endtask

  // n consecutive lines from line address la0
  function void line_run(bit [33:0] la0, int n, ref bit [33:0] las[$]);
    las.delete();
    for (int i = 0; i < n; i++) las.push_back(la0 + 34'(i));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------------------------
  task irq_setup();
    reg_write(R_IRQ_CLEAR, axl_maint_ctl::IRQ_MAINT);
    reg_write(R_IRQ_ENABLE, axl_maint_ctl::IRQ_MAINT);
  endtask

  // Wait for irq_maint_o (ok = 0 after max_wait cycles); t_irq: the cycle it was seen high
  task wait_irq(longint max_wait, output bit ok);
    longint t0;
    t0 = env.cycle();
    ok = 1'b0;
    while (env.cycle() - t0 < max_wait) begin
      if (g_irq_maint) begin
        ok = 1'b1;
        break;
      end
      @(posedge env.s_vif[0].clk);
    end
    t_irq = env.cycle();
  endtask

  // IRQ_STATUS.MAINT set, then cleared by IRQ_CLEAR, irq_maint_o low again
  task irq_ack(string what);
    rd_check(R_IRQ_STATUS, axl_maint_ctl::IRQ_MAINT, axl_maint_ctl::IRQ_MAINT, {
             what, ": IRQ_STATUS.MAINT after completion"});
    reg_write(R_IRQ_CLEAR, axl_maint_ctl::IRQ_MAINT);
    rd_check(R_IRQ_STATUS, 32'h0, axl_maint_ctl::IRQ_MAINT, {
             what, ": IRQ_STATUS.MAINT after IRQ_CLEAR"});
    env.wait_cycles(4);
    check(!g_irq_maint, {what, ": irq_maint_o still high after IRQ_CLEAR"});
  endtask

  // One command alone: push, completion on the interrupt, MAINT_STATUS idle, interrupt
  // acknowledged, model settled. ok = 0 when it was refused or never completed. img: the DRAM
  // image of the scope is taken at the interrupt and checked as after a clean.
  task run_cmd(ref axl_maint_ctl::cmd_t c, output bit ok, input bit img = 1'b0);
    bit          err;
    bit          busy;
    int unsigned q;
    int unsigned d0;
    int unsigned d1;
    string       what;
    what = mctl.cmd_str(c);
    check(!g_irq_maint, {what, ": irq_maint_o high before the push"});
    mctl.read_status(q, busy);
    check(q == 0 && !busy, $sformatf(
          "%s: MAINT_STATUS queued %0d busy %0d before the push", what, q, busy));
    mctl.read_done(d0);
    mctl.push(c, err);
    check(!err, {what, ": MAINT_CMD push answered PSLVERR"});
    ok = !err;
    if (err) return;
    wait_irq(cmd_wait, ok);
    check(ok, $sformatf("%s: no maintenance interrupt within %0d cycles", what, cmd_wait));
    if (ok && img) check_clean_image(c, what);
    mctl.read_status(q, busy);
    check(q == 0 && !busy, $sformatf(
          "%s: MAINT_STATUS queued %0d busy %0d after the interrupt", what, q, busy));
    mctl.read_done(d1);
    check(d1 == ((d0 + 1) & 8'hFF), $sformatf(
          "%s: MAINT_STATUS.DONE_COUNT %0d after the command, %0d before", what, d1, d0));
    if (!ok) begin
      mctl.settle();
      return;
    end
    irq_ack(what);
    mctl.settle();
    n_cmds++;
    $display("%s: %s pushed at cycle %0d, done %0d cycles later", name, what, c.tq0, t_irq - c.tq0);
  endtask

  // DRAM image of the scope of a clean pushed at c.tq0 (design idle or not: racing writes are
  // legal values), after every write that was open at the completion has completed
  task check_clean_image(axl_maint_ctl::cmd_t c, string what);
    int unsigned bad;
    mctl.check_dram(c, c.tq0, what, bad);
    check(bad == 0, $sformatf("%s: %0d DRAM image bytes not legal", what, bad));
  endtask

  // Wait until every port has no directed or background transaction open (background stopped)
  task ports_idle();
    foreach (env.agt[p]) env.agt[p].wait_idle();
    env.wait_cycles(4);
  endtask

  task pf_enable(bit on);
    reg_write(R_CTRL_PF, 32'(on));
  endtask
endclass
