// -----------------------------------------------------------------------------------------------
// axl_test_pwr_wake -- a demand hit on a line of a way in retention: the wake path.
// Function : prefetcher off. Way ww holds dirty lines of partition 1 (one-way mask); the other
//            partitions never allocate into it. ww to RET (PWR_DONE, state registers, SoC side
//            RET). Then, one at a time, a demand access to one of its lines: a whole-line read,
//            a one-word read, a partial write (then read back), an atomic; each wakes the way:
//            the access completes with the data the reference model gives (scoreboards) and,
//            for a read, the data last written (its DRAM image is stale: the data came from the
//            retained way); it completes no sooner than the acknowledge delay after it was sent
//            (it waited for the wake), the SoC side saw one retention exit with software still
//            asking RET (a wake-up), the state register reads ON afterwards and stays ON for
//            2,000 idle cycles (idle timer off), the WAKE_COUNT counter counted one. ww is put
//            back to RET by software between the accesses. Then with the retention acknowledge
//            held back by the power controller model: the demand read does not complete while
//            the acknowledge is held (400 cycles) and completes once it is released. Then two
//            reads of two lines of ww sent together, both woken by one wake. No access of a way
//            that is not ON at any time.
// Latency  : DRAM model latency 60 cycles; acknowledge delay 12 cycles (40 in the held case).
// Handshake: APB through axl_pwr_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_pwr_wake extends axl_test_pwr_base;
  localparam int unsigned TAG0 = 32'h4300;
  localparam int unsigned N_PER_BANK = 8;
  localparam int unsigned HOLD_CYCLES = 400;
  localparam int unsigned STAY_CYCLES = 2000;

  int unsigned ww;
  bit [33:0]   las[$];

  function new(axl_env e);
    super.new(e, "pwr_wake");
    ww = (DV_CFG.num_ways > 2) ? 2 : 1;
  endfunction

  // Way ww to RET by software, checked
  task to_ret(string what, output bit ok);
    go(ww, 2'(AXL_WAY_RET), what, ok);
  endtask

  // After the access t that woke ww (sent at t_sent): its timing, the wake on the SoC side, the
  // state register and the wake-up counter
  task wake_checks(axl_axi_txn t, longint t_sent, int unsigned exits0, bit [31:0] wakes0,
                   string what);
    bit [1:0]  req;
    bit [1:0]  cur;
    bit        busy;
    bit        wk;
    bit [31:0] wakes;
    longint    t_end;
    t_end = (t.kind == axl_axi_txn::AXL_RD) ? t.t_first : t.t_done;
    check(t_end - t_sent >= longint'(axl_pwr_soc::ack_delay), $sformatf(
          "%s: completed %0d cycles after it was sent, the wake takes %0d",
          what,
          t_end - t_sent,
          axl_pwr_soc::ack_delay
          ));
    check(hs(ww, axl_pwr_soc::HS_RET_EXIT) == exits0 + 1, $sformatf(
          "%s: %0d retention exits of way %0d, expected %0d",
          what,
          hs(
            ww, axl_pwr_soc::HS_RET_EXIT
          ),
          ww,
          exits0 + 1
          ));
    check(axl_pwr_soc::state[ww] == axl_pwr_soc::SOC_ON, $sformatf(
          "%s: way %0d is %s on the SoC side after the wake",
          what,
          ww,
          axl_pwr_soc::state_name(
            axl_pwr_soc::state[ww]
          )
          ));
    pctl.state(ww, req, cur, busy, wk);
    check(req == 2'(AXL_WAY_ON) && cur == 2'(AXL_WAY_ON) && !busy && !wk, $sformatf(
          "%s: way %0d REQ %s STATE %s BUSY %0b WAKE %0b after the wake, expected ON settled",
          what,
          ww,
          axl_pwr_ctl::st_name(
            req
          ),
          axl_pwr_ctl::st_name(
            cur
          ),
          busy,
          wk
          ));
    pctl.wake_count(wakes);
    check(wakes == wakes0 + 1, $sformatf("%s: WAKE_COUNT %0d, expected %0d", what, wakes, wakes0 + 1
          ));
    // the way stays ON (no idle timer)
    env.wait_cycles(STAY_CYCLES);
    pctl.state(ww, req, cur, busy, wk);
    check(cur == 2'(AXL_WAY_ON) && axl_pwr_soc::state[ww] == axl_pwr_soc::SOC_ON, $sformatf(
          "%s: way %0d %s (SoC side %s) %0d cycles after the wake, expected ON",
          what,
          ww,
          axl_pwr_ctl::st_name(
            cur
          ),
          axl_pwr_soc::state_name(
            axl_pwr_soc::state[ww]
          ),
          STAY_CYCLES
          ));
    axl_cov_points::pwr(axl_cov_points::PW_WAKE_ACCESS);
    // hardware set REQ to ON: software's view follows the registers
    pctl.asked[ww] = 2'(AXL_WAY_ON);
    env.model.set_way_pwr(ww, 2'(AXL_WAY_ON));
    axl_pwr_soc::sw_req[ww] = 2'(AXL_WAY_ON);
    // PWR_DONE set by the end of the wake's sequence (every way settled again)
    rd_check(R_IRQ_STATUS, IRQ_PWR_DONE, IRQ_PWR_DONE, {what, ": IRQ_STATUS.PWR_DONE after the wake"
             });
    reg_write(R_IRQ_CLEAR, IRQ_PWR_DONE);
  endtask

  // One demand access of a line of ww in RET: it wakes the way
  task wake_by(axl_axi_txn t, string what);
    bit          ok;
    int unsigned exits0;
    bit [31:0]   wakes0;
    longint      t_sent;
    to_ret({what, ": to RET"}, ok);
    if (!ok) return;
    exits0 = hs(ww, axl_pwr_soc::HS_RET_EXIT);
    pctl.wake_count(wakes0);
    t_sent = env.cycle();
    env.send(t);
    wait (t.closed);
    wake_checks(t, t_sent, exits0, wakes0, what);
  endtask

  virtual task body();
    axl_axi_txn  t;
    axl_axi_txn  t2;
    bit          ok;
    bit [1:0]    req;
    bit [1:0]    cur;
    bit          busy;
    bit          wk;
    int unsigned n_stale;
    int unsigned exits0;
    bit [31:0]   wakes0;
    longint      t_sent;
    bit [39:0]   lo;
    pf_enable(1'b0);
    pwr_irq_setup();
    set_dram(60, 1'b0, 100);
    axl_pwr_soc::clear_counts();
    set_mask(P_BG, all_ways() & ~(16'(1) << ww));
    for (int p = 2; p < int'(DV_CFG.num_parts); p++) set_mask(p, all_ways() & ~(16'(1) << ww));
    set_mask(1, 16'(1) << ww);
    way_lines(TAG0, N_PER_BANK, las);
    write_lines(las, 5'd1);
    n_stale = dram_differs(las);
    check(n_stale == las.size(), $sformatf(
          "%0d of %0d written lines already in memory before the test (a write-back?)",
          las.size() - n_stale,
          las.size()
          ));
    // whole-line read
    t = mk_line(1'b0, 0, 20, {las[0], 6'd0});
    t.user = 5'd1;
    wake_by(t, "whole-line read");
    read_expect(las[0:0], 5'd1, "whole-line read: the retained line");
    // one-word read
    t = mk(1'b0, NP - 1, 21, {las[1], 6'd0} + 40'd8, 0, 3, AXL_BURST_INCR);
    t.user = 5'd1;
    wake_by(t, "one-word read");
    // partial write, then a read of the line (scoreboards)
    t = mk(1'b1, 0, 22, {las[2], 6'd0} + 40'd16, 0, 3, AXL_BURST_INCR);
    fill_write(t, 1'b0);
    t.strb[0] = t.strb[0] | 16'h1;
    t.user = 5'd1;
    wake_by(t, "partial write");
    t = mk_line(1'b0, 0, 23, {las[2], 6'd0});
    t.user = 5'd1;
    env.send(t);
    wait (t.closed);
    // atomic
    lo = {las[3], 6'd0};
    t = rand_atomic_in(0, lo);
    t.user = 5'd1;
    wake_by(t, "atomic");
    // held acknowledge: the read waits for it
    to_ret("held acknowledge: to RET", ok);
    if (ok) begin
      axl_pwr_soc::ack_delay = 40;
      exits0 = hs(ww, axl_pwr_soc::HS_RET_EXIT);
      pctl.wake_count(wakes0);
      axl_pwr_soc::hold_ack[ww] = 1'b1;
      t = mk_line(1'b0, 0, 24, {las[4], 6'd0});
      t.user = 5'd1;
      t_sent = env.cycle();
      env.send(t);
      env.wait_cycles(HOLD_CYCLES);
      check(!t.closed && t.t_first == 0, "held acknowledge: the read completed during the hold");
      check(axl_pwr_soc::state[ww] == axl_pwr_soc::SOC_FROM_RET, $sformatf(
            "held acknowledge: way %0d is %s on the SoC side, expected its retention request low",
            ww,
            axl_pwr_soc::state_name(
              axl_pwr_soc::state[ww]
            )
            ));
      pctl.state(ww, req, cur, busy, wk);
      check(req == 2'(AXL_WAY_ON) && cur == 2'(AXL_WAY_RET) && busy, $sformatf(
            "held acknowledge: way %0d REQ %s STATE %s BUSY %0b before its acknowledge fell, %s",
            ww,
            axl_pwr_ctl::st_name(
              req
            ),
            axl_pwr_ctl::st_name(
              cur
            ),
            busy,
            "expected ON, RET, 1"
            ));
      axl_cov_points::pwr(axl_cov_points::PW_ACK_HELD);
      axl_pwr_soc::hold_ack[ww] = 1'b0;
      wait (t.closed);
      wake_checks(t, t_sent, exits0, wakes0, "held acknowledge");
      axl_pwr_soc::ack_delay = axl_pwr_soc::DEF_ACK_DELAY;
    end
    // two reads of two lines at once: one wake
    to_ret("two reads: to RET", ok);
    if (ok) begin
      exits0 = hs(ww, axl_pwr_soc::HS_RET_EXIT);
      pctl.wake_count(wakes0);
      t = mk_line(1'b0, 0, 25, {las[5], 6'd0});
      t2 = mk_line(1'b0, NP - 1, 26, {las[6], 6'd0});
      t.user = 5'd1;
      t2.user = 5'd1;
      t_sent = env.cycle();
      fork
        env.send(t);
        env.send(t2);
      join
      wait (t.closed && t2.closed);
      wake_checks(t, t_sent, exits0, wakes0, "two reads");
      read_expect(las[5:6], 5'd1, "two reads: the retained lines");
    end
    all_on("end");
    set_mask(P_BG, all_ways());
    for (int p = 1; p < int'(DV_CFG.num_parts); p++) set_mask(p, all_ways());
    pwr_final_checks();
  endtask

  // An AtomicLoad add of 8 bytes, little endian, at the start of the line at lo
  function axl_axi_txn rand_atomic_in(int p, bit [39:0] lo);
    return axl_axi_seq_lib::make_atomic(p, 6'd27, lo, 3'd3, 6'b10_0000, 64'($urandom), 64'd0, PDW);
  endfunction
endclass
