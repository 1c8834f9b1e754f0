// -----------------------------------------------------------------------------------------------
// axl_test_pwr_sp -- the scratchpad window and way power: the refusals.
// Function : SP_WAYS = 2 (the top two ways open, window written with known data). Then:
//            WAY_PWR writes asking a window way for RET, OFF and the reserved code answer
//            PSLVERR and change nothing: WAY_PWR, WAY_STATE and WAY_BUSY read as before, no
//            handshake on the SoC side, no PWR_DONE; a write that asks a window way for RET
//            and, in the same byte, a way outside the window for RET is refused whole (the
//            other way's REQ unchanged); the reserved code for a way outside the window is
//            refused too; the same way asked RET alone is accepted. With that way (the next
//            below the window) in RET, SP_WAYS = 3 answers PSLVERR and changes nothing
//            (SP_STATUS, the window: the aperture above two ways answers DECERR, checked by the
//            scoreboards); the same while the way is OFF, and while its OFF to ON sequence runs
//            (acknowledge held: not settled); once it is settled ON, SP_WAYS = 3 is accepted,
//            and asking the new window way for RET is refused. The window's data reads back at
//            the end (scoreboards); SP_WAYS = 0. Skipped parts on a configuration with fewer
//            than four ways (none of the shipped ones).
// Latency  : APB transfers.
// Handshake: APB through axl_pwr_ctl and axl_maint_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_pwr_sp extends axl_test_pwr_base;
  localparam longint SPLIT_WAIT = 400000;

  longint unsigned way_bytes;
  bit [39:0]       ap_lo;

  function new(axl_env e);
    super.new(e, "pwr_sp");
    way_bytes = DV_CAPACITY / DV_CFG.num_ways;
  endfunction

  // WAY_PWR, WAY_STATE, WAY_BUSY and IRQ_STATUS.PWR_DONE as a triple of words, to compare
  task snap(output bit [31:0] v[4]);
    pctl.rd(axl_pwr_ctl::R_WAY_PWR, v[0]);
    pctl.rd(axl_pwr_ctl::R_WAY_STATE, v[1]);
    pctl.rd(axl_pwr_ctl::R_WAY_BUSY, v[2]);
    pctl.rd(R_IRQ_STATUS, v[3]);
    v[3] = v[3] & IRQ_PWR_DONE;
  endtask

  // A WAY_PWR write of value d (strobes strb) that must be refused and change nothing
  task refused(bit [31:0] d, bit [3:0] strb, string what);
    bit [31:0]   v_pre[4];
    bit [31:0]   v_post[4];
    bit          err;
    int unsigned hs0;
    hs0 = 0;
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      hs0 += hs(w, axl_pwr_soc::HS_RET_ENTER) + hs(w, axl_pwr_soc::HS_OFF_ENTER);
    end
    snap(v_pre);
    env.apb.write(axl_pwr_ctl::R_WAY_PWR, d, strb, err);
    check(err, $sformatf("%s: WAY_PWR write 0x%08h (strobes %04b) accepted", what, d, strb));
    env.wait_cycles(200);
    snap(v_post);
    for (int i = 0; i < 4; i++) begin
      check(v_post[i] == v_pre[i], $sformatf(
            "%s: register %0d of the group 0x%08h -> 0x%08h", what, i, v_pre[i], v_post[i]));
    end
    for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
      hs0 -= hs(w, axl_pwr_soc::HS_RET_ENTER) + hs(w, axl_pwr_soc::HS_OFF_ENTER);
    end
    check(hs0 == 0, {what, ": a handshake started on the SoC side"});
    check(!g_irq_maint, {what, ": irq_maint_o raised"});
    axl_cov_points::pwr(axl_cov_points::PW_REFUSE_SP);
  endtask

  // An SP_WAYS write of k that must be refused: PSLVERR, SP_STATUS unchanged
  task split_refused(int unsigned k, string what);
    bit          err;
    longint      tq;
    int unsigned ways;
    bit          busy;
    mctl.sp_request(k, err, tq);
    check(err, $sformatf("%s: SP_WAYS = %0d accepted", what, k));
    env.wait_cycles(100);
    mctl.sp_status(ways, busy);
    check(ways == 2 && !busy, $sformatf(
          "%s: SP_STATUS %0d ways busy %0b after a refused SP_WAYS = %0d", what, ways, busy, k));
    axl_cov_points::pwr(axl_cov_points::PW_REFUSE_SPLIT);
  endtask

  // Writes into the open window, and reads of the aperture above it (DECERR, scoreboards)
  task window_traffic(int unsigned k);
    axl_axi_txn ts[$];
    bit [39:0]  a;
    for (int i = 0; i < 16; i++) begin
      a = ap_lo + 40'({$urandom, $urandom} % (longint'(k) * way_bytes));
      ts.push_back(mk_line(1'b1, i % int'(NP), 30 + i % 4, a));
      a = ap_lo + 40'(longint'(k) * way_bytes) + 40'({$urandom} % way_bytes);
      ts.push_back(mk_line(1'b0, i % int'(NP), 34 + i % 4, a));
    end
    foreach (ts[i]) env.send_throttled(ts[i], 16);
    foreach (ts[i]) wait (ts[i].closed);
  endtask

  virtual task body();
    bit          ok;
    bit          err;
    bit [31:0]   d;
    int unsigned W;
    int unsigned wb;  // the way below the window
    int unsigned wn;  // another way outside the window, in wb's byte when there is one
    W = DV_CFG.num_ways;
    if (W < 4) begin
      check(1'b1, "fewer than four ways: nothing to test");
      return;
    end
    pwr_irq_setup();
    ap_lo = env.model.sp_base;
    // two scratchpad ways
    mctl.sp_change(2, SPLIT_WAIT, err, ok);
    check(!err && ok, "SP_WAYS = 2 not completed");
    reg_write(R_IRQ_CLEAR, axl_maint_ctl::IRQ_MAINT);
    window_traffic(2);
    // window ways asked anything but ON, alone (byte of the way) and whole-word
    for (int w = int'(W) - 2; w < int'(W); w++) begin
      refused(32'(2'(AXL_WAY_RET)) << (2 * w), 4'(1 << (w / 4)), $sformatf("way %0d RET", w));
      refused(32'(2'(AXL_WAY_OFF)) << (2 * w), 4'hF, $sformatf("way %0d OFF", w));
      refused(32'(2'(AXL_WAY_RSVD)) << (2 * w), 4'hF, $sformatf("way %0d reserved", w));
    end
    wb = W - 3;
    wn = (wb % 4 != 0) ? wb - 1 : wb;
    // a window way and a way outside it in one write: refused whole
    refused((32'(2'(AXL_WAY_RET)) << (2 * (W - 1))) | (32'(2'(AXL_WAY_RET)) << (2 * wb)), 4'hF,
            "a window way and an outside way together");
    // the reserved code outside the window
    refused(32'(2'(AXL_WAY_RSVD)) << (2 * wn), 4'hF, $sformatf("way %0d reserved", wn));
    window_traffic(2);
    // the way below the window in RET: the split may not take it
    go(wb, 2'(AXL_WAY_RET), $sformatf("way %0d to RET", wb), ok);
    if (!ok) return;
    split_refused(3, "way below the window in RET");
    go(wb, 2'(AXL_WAY_OFF), $sformatf("way %0d to OFF", wb), ok);
    if (!ok) return;
    split_refused(3, "way below the window OFF");
    window_traffic(2);
    // while its power-on runs (acknowledge held): not settled
    axl_pwr_soc::hold_ack[wb] = 1'b1;
    pctl.ask_check(wb, 2'(AXL_WAY_ON), ok);
    check(ok, "power-on request refused");
    env.wait_cycles(100);
    split_refused(3, "way below the window powering on");
    axl_pwr_soc::hold_ack[wb] = 1'b0;
    wait_pwr_done(pwr_wait, ok);
    check(ok, "power-on not completed");
    state_check("way below the window back ON");
    pwr_irq_ack("way below the window back ON");
    // settled ON: the split takes it, and then it is protected
    mctl.sp_change(3, SPLIT_WAIT, err, ok);
    check(!err && ok, "SP_WAYS = 3 with the way settled ON not completed");
    reg_write(R_IRQ_CLEAR, axl_maint_ctl::IRQ_MAINT);
    refused(32'(2'(AXL_WAY_RET)) << (2 * wb), 4'hF, $sformatf("way %0d RET in the window", wb));
    window_traffic(3);
    // back to no window
    mctl.sp_change(0, SPLIT_WAIT, err, ok);
    check(!err && ok, "SP_WAYS = 0 not completed");
    reg_write(R_IRQ_CLEAR, axl_maint_ctl::IRQ_MAINT);
    pwr_final_checks();
  endtask
endclass
