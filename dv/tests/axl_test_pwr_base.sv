// -----------------------------------------------------------------------------------------------
// axl_test_pwr_base -- shared steps of the way power gating tests (Way power gating chapter;
// Registers chapter, the way power group).
// Function : a register driver (axl_pwr_ctl); way-confined lines: a partition whose way mask is
//            one chosen way, written with whole-line writes of known data, one line per set
//            and bank, so that every line that is cached is in that way (a partition with no
//            allowed way does not allocate: Bank pipeline chapter, S2); go(): one request
//            accepted, PWR_DONE on irq_maint_o and IRQ_STATUS, every way in its asked state
//            on the registers and on the SoC side (axl_pwr_model), the interrupt cleared;
//            dram_has(): the DRAM image of lines against the data last written (the data of a
//            line must be in memory before its way is OFF); soc_check(): the SoC-side state of
//            every way against the registers; and at the end every way back to ON, no access
//            of a way that was not ON (axl_pwr_soc), the register driver's errors.
// Latency  : APB transfers; a request waits up to pwr_wait cycles.
// Handshake: the tests call these from body(); read-back, final whole-cache clean and image
//            compare as in every test.
// -----------------------------------------------------------------------------------------------
class axl_test_pwr_base extends axl_test_maint_base;
  localparam bit [31:0] IRQ_PWR_DONE = axl_pwr_ctl::IRQ_PWR_DONE;
  localparam int unsigned P_BG = 0;  // partition of the background traffic

  axl_pwr_ctl  pctl;
  longint      pwr_wait = 100000;  // cycles a transition may take
  int unsigned n_go;
  int unsigned n_wake_abort;  // RET entries ended ON by a wake
  localparam int unsigned WAKE_LATE = 16;  // cycles after the last wake source completed
  axl_axi_txn  wake_src[$];  // accesses that may wake a way go() is asked to put in RET
  longint      t_done;  // cycle the last request's PWR_DONE was seen

  function new(axl_env e, string test_name);
    super.new(e, test_name);
    pctl = new(e);
    max_cycles = 2000000;
    n_go = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Way-confined lines
  // ---------------------------------------------------------------------------------------------
  // Way mask of partition p
  task set_mask(int unsigned p, bit [15:0] m);
    reg_write(R_PART_MASK0 + 12'(4 * p), 32'(m));
  endtask

  function bit [15:0] all_ways();
    return 16'((32'd1 << DV_CFG.num_ways) - 1);
  endfunction

  // n lines per bank, each in its own set, tag tag0 + k: with a one-way partition mask they
  // can only be cached in that way
  function void way_lines(int unsigned tag0, int unsigned n, ref bit [33:0] las[$]);
    las.delete();
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      for (int k = 0; k < int'(n); k++) begin
        las.push_back(line_at(b, (k * 7 + 3) % DV_CFG.sets_per_bank, tag0 + k));
      end
    end
  endfunction

  // DRAM image of las against the data of their last whole-line write (no write of them open);
  // returns the lines that differ
  function int unsigned dram_differs(bit [33:0] las[$]);
    bit [7:0]    mem[64];
    int unsigned n;
    n = 0;
    foreach (las[i]) begin
      mctl.dram_line(las[i], mem);
      for (int b = 0; b < AXL_LINE_BYTES; b++) begin
        if (mem[b] != wdata[las[i]][8*b+:8]) begin
          n++;
          break;
        end
      end
    end
    return n;
  endfunction

  // Read las (whole lines) and require the data of their last whole-line write; the
  // scoreboards check the same against the model
  task read_expect(bit [33:0] las[$], bit [4:0] user, string what);
    axl_axi_txn  ts[$];
    axl_axi_txn  t;
    int unsigned bad;
    foreach (las[i]) begin
      t = mk_line(1'b0, i % int'(NP), int'(DIR_ID0) + i % 8, {las[i], 6'd0});
      t.user = user;
      env.send_throttled(t, 16);
      ts.push_back(t);
    end
    foreach (ts[i]) wait (ts[i].closed);
    bad = 0;
    foreach (ts[i]) begin
      for (int b = 0; b < AXL_LINE_BYTES; b++) begin
        if (ts[i].data[b/PBYTES][8*(b%PBYTES)+:8] != wdata[las[i]][8*b+:8]) begin
          bad++;
          break;
        end
      end
    end
    check(bad == 0, $sformatf(
          "%s: %0d of %0d lines read other data than last written", what, bad, las.size()));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------------
  task pwr_irq_setup();
    reg_write(R_IRQ_CLEAR, IRQ_PWR_DONE | axl_maint_ctl::IRQ_MAINT);
    reg_write(R_IRQ_ENABLE, IRQ_PWR_DONE | axl_maint_ctl::IRQ_MAINT);
  endtask

  // SoC-side state of every way against the state asked of it (after completion)
  function void soc_check(string what);
    axl_pwr_soc::soc_state_e exp;
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      case (pctl.asked[w])
        2'(AXL_WAY_RET): exp = axl_pwr_soc::SOC_RET;
        2'(AXL_WAY_OFF): exp = axl_pwr_soc::SOC_OFF;
        default: exp = axl_pwr_soc::SOC_ON;
      endcase
      check(axl_pwr_soc::state[w] == exp, $sformatf(
            "%s: way %0d is %s on the SoC side, asked %s",
            what,
            w,
            axl_pwr_soc::state_name(
              axl_pwr_soc::state[w]
            ),
            axl_pwr_ctl::st_name(
              pctl.asked[w]
            )
            ));
    end
  endfunction

  // Registers of every way against the state asked of it: REQ and STATE equal, BUSY and WAKE
  // clear, PWR_STATUS.SETTLED; the model takes the values read
  task state_check(string what);
    bit [31:0] req;
    bit [31:0] st;
    bit [31:0] busy;
    bit [31:0] ps;
    pctl.rd(axl_pwr_ctl::R_WAY_PWR, req);
    pctl.rd(axl_pwr_ctl::R_WAY_STATE, st);
    pctl.rd(axl_pwr_ctl::R_WAY_BUSY, busy);
    pctl.rd(axl_pwr_ctl::R_PWR_STATUS, ps);
    env.model.note_way_regs(req, st, busy);
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      check(req[2*w+:2] == pctl.asked[w] && st[2*w+:2] == pctl.asked[w] && !busy[w] && !busy[16+w],
            $sformatf(
            "%s: way %0d REQ %s STATE %s BUSY %0b WAKE %0b, asked %s",
            what,
            w,
            axl_pwr_ctl::st_name(
              req[2*w+:2]
            ),
            axl_pwr_ctl::st_name(
              st[2*w+:2]
            ),
            busy[w],
            busy[16+w],
            axl_pwr_ctl::st_name(
              pctl.asked[w]
            )
            ));
    end
    check(ps[0], $sformatf("%s: PWR_STATUS 0x%08h, SETTLED clear", what, ps));
    for (int w = int'(DV_CFG.num_ways); w < int'(AXL_MAX_WAYS); w++) begin
      check(req[2*w+:2] == 2'd0 && st[2*w+:2] == 2'd0 && !busy[w] && !busy[16+w], $sformatf(
            "%s: fields of way %0d (not configured) not 0", what, w));
    end
  endtask

  // Wait for PWR_DONE on irq_maint_o (ok = 0 after max_wait cycles); t_done: the cycle seen
  task wait_pwr_done(longint max_wait, output bit ok);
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
    t_done = env.cycle();
  endtask

  // IRQ_STATUS.PWR_DONE set, cleared by IRQ_CLEAR, irq_maint_o low again
  task pwr_irq_ack(string what);
    rd_check(R_IRQ_STATUS, IRQ_PWR_DONE, IRQ_PWR_DONE, {what, ": IRQ_STATUS.PWR_DONE"});
    reg_write(R_IRQ_CLEAR, IRQ_PWR_DONE);
    rd_check(R_IRQ_STATUS, 32'h0, IRQ_PWR_DONE, {what, ": IRQ_STATUS.PWR_DONE after IRQ_CLEAR"});
    env.wait_cycles(4);
    check(!g_irq_maint, {what, ": irq_maint_o still high after IRQ_CLEAR"});
  endtask

  // One accepted request: way w asked s, PWR_DONE, state registers and SoC side, interrupt
  // acknowledged. ok = 0 when refused or not completed. wake_ok: a RET request that a demand
  // access of wake_src may abort or undo (wake): ending ON is accepted then, once every access
  // of wake_src has completed, and the request counts as ON from there (hardware set REQ ON).
  task go(int unsigned w, bit [1:0] s, string what, output bit ok, input bit wake_ok = 1'b0);
    bit          acc;
    longint      t0;
    int unsigned wakes0;
    bit [1:0]    req;
    bit [1:0]    cur;
    bit          busy;
    bit          wk;
    wakes0 = axl_pwr_soc::n_wake[w];
    check(!g_irq_maint, {what, ": irq_maint_o high before the request"});
    t0 = env.cycle();
    pctl.ask_check(w, s, acc);
    check(acc, {what, ": request refused"});
    ok = acc;
    if (!acc) return;
    wait_pwr_done(pwr_wait, ok);
    check(ok, $sformatf("%s: no PWR_DONE within %0d cycles", what, pwr_wait));
    if (!ok) return;
    if (wake_ok) begin
      // a demand access still in flight (wake_src) may wake the way after it reached RET (REQ
      // set to ON by hardware, Wake path): the exit then ends with PWR_DONE again; an access
      // that woke the way completes after the wake
      foreach (wake_src[i]) wait (wake_src[i].closed);
      env.wait_cycles(WAKE_LATE);
      pctl.state(w, req, cur, busy, wk);
      if (req == 2'(AXL_WAY_ON)) begin
        pctl.wait_settled(pwr_wait, ok);
        check(ok, {what, ": not settled after a wake"});
        $display("%s: %s: way %0d woken during or after the RET entry (%0d %s)", name, what, w,
                 axl_pwr_soc::n_wake[w] - wakes0, "retention exits with RET asked");
        pctl.asked[w] = 2'(AXL_WAY_ON);
        env.model.set_way_pwr(w, 2'(AXL_WAY_ON));
        axl_pwr_soc::sw_req[w] = 2'(AXL_WAY_ON);
        n_wake_abort++;
      end
    end
    state_check(what);
    soc_check(what);
    pwr_irq_ack(what);
    n_go++;
    $display("%s: %s: way %0d to %s in %0d cycles", name, what, w, axl_pwr_ctl::st_name(s),
             t_done - t0);
  endtask

  // Every way back to ON (before the read-back and the final clean)
  task all_on(string what);
    bit ok;
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      if (pctl.asked[w] != 2'(AXL_WAY_ON)) go(w, 2'(AXL_WAY_ON), what, ok);
    end
  endtask

  // End of a power test: every way ON, no access of a domain not ON, no register failure
  function void pwr_final_checks();
    check(axl_pwr_soc::n_bad_access == 0, $sformatf(
          "%0d data array accesses of a way not ON, the first %s",
          axl_pwr_soc::n_bad_access,
          axl_pwr_soc::first_bad
          ));
    check(pctl.err_msg == "", pctl.err_msg);
    check(axl_pwr_soc::all_on(DV_CFG.num_ways), "a way is not ON on the SoC side at the end");
  endfunction

  // The handshakes of way w completed since the last clear, of kind k
  function int unsigned hs(int unsigned w, axl_pwr_soc::hs_e k);
    return axl_pwr_soc::count(w, k);
  endfunction
endclass
