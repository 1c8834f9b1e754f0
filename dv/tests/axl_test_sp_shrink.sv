// -----------------------------------------------------------------------------------------------
// axl_test_sp_shrink -- scratchpad-to-cache split changes under continuous aperture traffic.
// Function : the window is opened to ways - 1 ways with no traffic and every line of its
//            footprint (pages in each way slot) written. Each round: random reads and writes
//            from every port over the whole footprint (the part that stays and the part that
//            leaves) and over a cached region, with R, B and W backpressure so that accesses
//            are in flight at every time; SP_WAYS is written with a smaller count under the
//            traffic and must complete (SP_STATUS not busy with the new count, IRQ_STATUS.MAINT)
//            within SHRINK_BOUND cycles of the write. The reference model decides every response
//            (Partition control chapter, Split sequence; Port front end chapter, Scratchpad
//            aperture): an access of the leaving part with its address handshake after the
//            register write answers DECERR and writes nothing; one decoded before it is served
//            from its way and completes; one whose decode may fall on either side may be either,
//            for its whole burst; the remaining window answers OKAY with its content. Traffic
//            goes on after the change; the window is grown back with the ports idle (returned
//            ways read zero). Requires DECERR answers after the shrink, window accesses in flight
//            across it, and cached traffic beside it. Read-back, whole-cache clean and compare.
// Latency  : DRAM model latency 60 cycles.
// Handshake: APB through axl_maint_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_sp_shrink extends axl_test_maint_base;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned MAX_OUT = 16;  // open transactions per port
  localparam longint WARM = 2000;  // cycles of traffic before the shrink
  localparam longint AFTER = 2000;  // cycles of traffic after its completion
  localparam longint GROW_WAIT = 400000;
  localparam bit [39:0] CA_BASE = 40'h00_0600_0000;  // cached region beside the aperture
  localparam bit [39:0] CA_SIZE = 40'h8000;
  localparam int unsigned CA_PCT = 25;  // share of the cached region in the traffic
  // Bound of a shrink under traffic: the drain of the accesses in flight (each finishes within
  // a few hundred cycles under the backpressure used) and the invalidate of the returning ways
  // (one operation per set and way at the maintenance share of S0, half of it under load)
  localparam longint SHRINK_BOUND = 4 * longint'(DV_CFG.sets_per_bank) * longint'(DV_CFG.num_ways)
      + 4000;

  longint unsigned way_bytes;
  int unsigned     n_big;
  bit [39:0]       pages[$];  // 4 KiB pages of the footprint, by offset in the aperture
  bit              stop;
  int              n_done;
  axl_axi_txn      sent[$];  // aperture accesses of the round
  longint          t_lo;
  longint          t_hi;
  int unsigned     k_new;
  int unsigned     k_old;
  // results over the rounds
  int unsigned     n_new_decerr;  // leaving part, address handshake after the write: DECERR
  int unsigned     n_drained;  // leaving part, OKAY, completed after the write
  int unsigned     n_undecided_ok;
  int unsigned     n_undecided_decerr;
  int unsigned     n_stay_during;  // remaining window, completed between write and completion
  longint          worst;  // longest shrink, write to observed completion

  function new(axl_env e);
    super.new(e, "sp_shrink");
    max_cycles = 3000000;
    way_bytes = axl_fuse_cfg::capacity() / DV_CFG.num_ways;
    n_big = DV_CFG.num_ways - 1;
    n_new_decerr = 0;
    n_drained = 0;
    n_undecided_ok = 0;
    n_undecided_decerr = 0;
    n_stay_during = 0;
    worst = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Footprint and traffic
  // ---------------------------------------------------------------------------------------------
  // Up to two 4 KiB pages in each way slot of the largest window
  function void build_pages();
    int unsigned per_way;
    per_way = (way_bytes >= 8192) ? 2 : 1;
    for (int w = 0; w < int'(n_big); w++) begin
      for (int k = 0; k < int'(per_way); k++) begin
        pages.push_back(40'(longint'(w) * way_bytes) + 40'(k * 4096));
      end
    end
  endfunction

  // Every line of the footprint written whole (the window's never-written bytes are not read)
  task init_pages();
    int i;
    i = 0;
    foreach (pages[g]) begin
      for (int l = 0; l < 64; l++) begin
        env.send_throttled(
          mk_line(1'b1, i % int'(NP), i % 8, env.model.sp_base + pages[g] + 40'(l * 64)), MAX_OUT);
        i++;
      end
    end
    env.wait_idle();
  endtask

  function bit in_part(axl_axi_txn t, longint lo_b, longint hi_b);
    longint off;
    off = longint'(t.addr - env.model.sp_base);
    return env.model.in_aperture(t.addr) && off >= lo_b && off < hi_b;
  endfunction

  task port_traffic(int p);
    axl_axi_txn t;
    bit [39:0]  lo;
    while (!stop) begin
      if ($urandom_range(99, 0) < CA_PCT) begin
        t = rand_txn(p, CA_BASE, CA_BASE + CA_SIZE);
      end else begin
        lo = env.model.sp_base + pages[$urandom_range(pages.size() - 1, 0)];
        t = rand_txn(p, lo, lo + 40'd4096);
        sent.push_back(t);
      end
      t.user[2:0] = 3'd0;
      env.send_throttled(t, MAX_OUT);
    end
    n_done++;
  endtask

  task traffic_start();
    stop = 1'b0;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        port_traffic(pp);
      join_none
    end
  endtask

  task traffic_end();
    stop = 1'b1;
    wait (n_done == int'(NP));
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // One shrink under traffic
  // ---------------------------------------------------------------------------------------------
  task shrink_round(int r, int unsigned k);
    bit          err;
    bit          ok;
    bit          busy;
    int unsigned w;
    longint      t_end;
    longint      lb;
    longint      hb;
    k_old = env.model.sp_ways;
    k_new = k;
    sent.delete();
    traffic_start();
    env.wait_cycles(WARM);
    // the model shrinks the window over the whole register write (accesses in between are
    // decided by the design), then learns when the write ended
    t_lo = env.cycle();
    env.model.set_sp_shrink(k, t_lo);
    env.apb.write(axl_maint_ctl::R_SP_WAYS, 32'(k), 4'hF, err);
    t_hi = env.cycle();
    env.model.sp_shrink_known(t_hi);
    check(!err, $sformatf("round %0d: SP_WAYS write of %0d answered PSLVERR", r, k));
    ok = 1'b0;
    forever begin
      mctl.sp_status(w, busy);
      if (!busy && w == k) begin
        ok = 1'b1;
        break;
      end
      if (env.cycle() - t_lo > SHRINK_BOUND) break;
      env.wait_cycles(8);
    end
    t_end = env.cycle();
    check(ok, $sformatf(
          "round %0d: shrink %0d -> %0d ways not complete within %0d cycles under traffic (%0d %s",
          r,
          k_old,
          k,
          SHRINK_BOUND,
          w,
          busy ? "ways, busy)" : "ways)"
          ));
    if (t_end - t_lo > worst) worst = t_end - t_lo;
    $display("sp_shrink: round %0d: %0d -> %0d ways complete %0d cycles after the write", r, k_old,
             k, t_end - t_lo);
    env.wait_cycles(AFTER);
    traffic_end();
    irq_ack($sformatf("round %0d shrink", r));
    // what the aperture accesses of the round met (their responses checked by the scoreboards)
    lb = longint'(env.model.window_bytes_of(k));
    hb = longint'(env.model.window_bytes_of(k_old));
    foreach (sent[i]) begin
      if (sent[i].resp.size() == 0) continue;
      if (in_part(sent[i], lb, hb)) begin
        if (env.model.shrink_undecided(sent[i], sent[i].addr)) begin
          if (sent[i].resp[0] == 2'b11) n_undecided_decerr++;
          else n_undecided_ok++;
        end else if (sent[i].t_addr >= t_hi) begin
          if (sent[i].resp[0] == 2'b11) n_new_decerr++;
        end
        if (sent[i].resp[0] == 2'b00 && sent[i].t_done > t_hi) n_drained++;
      end else if (in_part(sent[i], 0, lb)) begin
        if (sent[i].t_done > t_hi && sent[i].t_done < t_end) n_stay_during++;
      end
    end
  endtask

  // Grow back to the largest window with the ports idle (the returned ways read zero)
  task grow_back();
    bit err;
    bit ok;
    mctl.sp_change(n_big, GROW_WAIT, err, ok);
    check(!err && ok, $sformatf("growth to %0d ways refused or not complete", n_big));
    irq_ack("growth");
  endtask

  virtual task body();
    int unsigned ks[$];
    set_dram(60, 1'b1, 90);
    pf_enable(1'b0);
    irq_setup();
    build_pages();
    grow_back();
    init_pages();
    // every count below the largest once, 0 among them, in random order
    for (int k = 0; k < int'(n_big); k++) ks.push_back(k);
    ks.shuffle();
    for (int r = 0; r < int'(ROUNDS); r++) begin
      set_backpressure($urandom_range(90, 50), $urandom_range(90, 50), $urandom_range(40, 10));
      shrink_round(r, ks[r%ks.size()]);
      set_backpressure(100, 100, 0);
      if (r != int'(ROUNDS) - 1) grow_back();
    end
    $display(
      "sp_shrink: %0d DECERR after the shrink, %0d window accesses drained across it, %0d %s",
      n_new_decerr, n_drained, n_stay_during, "remaining-window answers during the change");
    $display("sp_shrink: %0d / %0d undecided accesses served / answered DECERR; longest %0d cycles",
             n_undecided_ok, n_undecided_decerr, worst);
    check(n_new_decerr > 0, "no access of the leaving part was answered DECERR after the shrink");
    check(n_drained > 0, "no window access of the leaving part was in flight across the shrink");
    check(n_stay_during > 0, "no remaining-window access completed during a change");
  endtask
endclass
