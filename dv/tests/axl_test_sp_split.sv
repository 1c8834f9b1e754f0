// -----------------------------------------------------------------------------------------------
// axl_test_sp_split -- scratchpad split with dirty lines in the moved ways, under traffic.
// Function : prefetcher off. A dirty line in every way of every set; SP_WAYS = ways/2 under
//            background traffic (a second write while SP_STATUS busy: PSLVERR; DECERR above
//            the window during the change; SP_STATUS and IRQ_STATUS.MAINT at completion); per
//            set at most ways - ways/2 of those lines may still differ in the DRAM image; the
//            window reads zero, then directed line and word writes read back, then random
//            reads, writes and atomics in it; SP_WAYS = ways/4
//            while the rest of the window is accessed (DECERR above, content kept); traffic
//            stopped, a whole-cache clean-and-invalidate (STATUS.VALID_ANY 0 after it) leaves
//            the window intact and ways - ways/4 new lines of one set per bank, written one at
//            a time, all stay in the cache (the ways came back);
//            SP_WAYS = ways and 31 refused; grow again while the open window is accessed (the
//            added ways read zero); SP_WAYS = 0 (DECERR over the aperture). No manager-port
//            request in the aperture at any time. Scoreboards check every access; the test
//            ends with the read-back and the whole-cache clean and image compare.
// Latency  : DRAM model latency 100 cycles.
// Handshake: APB through axl_maint_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_sp_split extends axl_test_maint_base;
  localparam int unsigned FILL_TAG0 = 32'h3000;  // tags of the step-1 lines
  localparam int unsigned BACK_TAG0 = 32'h3800;  // tags of the step-5 lines
  localparam int unsigned N_WIN_RAND = 48;  // random accesses in the window per step
  localparam int unsigned MAX_PRINT = 10;

  longint unsigned way_bytes;
  bit [39:0]       ap_lo;
  bit [39:0]       ap_hi;
  int unsigned     k1;
  int unsigned     k2;
  bit [33:0]       fill[$];  // step-1 lines
  int unsigned     n_ap_mgr;  // manager-port requests seen in the aperture
  int unsigned     n_decerr_sent;

  function new(axl_env e);
    super.new(e, "sp_split");
    max_cycles = 3000000;
    way_bytes = axl_fuse_cfg::capacity() / DV_CFG.num_ways;
    k1 = DV_CFG.num_ways / 2;
    k2 = k1 / 2;
    n_ap_mgr = 0;
    n_decerr_sent = 0;
  endfunction

  // No refill or write-back of an aperture address on any manager port
  task watch_mport(int m);
    forever begin
      @(posedge env.m_vif[m].clk);
      if (env.m_vif[m].rst_n !== 1'b1) continue;
      if (env.m_vif[m].arvalid === 1'b1 && env.m_vif[m].arready === 1'b1 && env.model.in_aperture(
          env.m_vif[m].araddr
        )) begin
        n_ap_mgr++;
        if (n_ap_mgr <= MAX_PRINT)
          fail($sformatf("manager port %0d: AR at %010h in the aperture", m, env.m_vif[m].araddr));
      end
      if (env.m_vif[m].awvalid === 1'b1 && env.m_vif[m].awready === 1'b1 && env.model.in_aperture(
          env.m_vif[m].awaddr
        )) begin
        n_ap_mgr++;
        if (n_ap_mgr <= MAX_PRINT)
          fail($sformatf("manager port %0d: AW at %010h in the aperture", m, env.m_vif[m].awaddr));
      end
    end
  endtask

  // Random accesses (reads and writes) in [lo, hi) of the aperture, n per port, waited for
  task ap_traffic(bit [39:0] lo, bit [39:0] hi, int n, bit [5:0] id0);
    axl_axi_txn t;
    axl_axi_txn ts[$];
    bit [39:0]  a;
    for (int i = 0; i < n; i++) begin
      a = lo + 40'({$urandom, $urandom} % (hi - lo));
      a = {a[39:12], 12'd0};
      t = rand_txn(i % int'(NP), a, a + 40'h1000);
      t.id = id0 + 6'(i % 4);
      env.send_throttled(t, 16);
      ts.push_back(t);
    end
    foreach (ts[i]) wait (ts[i].closed);
  endtask

  // Accesses above the window (k ways open): every one must answer DECERR (scoreboards)
  task decerr_probe(int unsigned k, int n);
    bit [39:0] lo;
    if (k >= DV_CFG.num_ways) return;
    lo = ap_lo + 40'(longint'(k) * way_bytes);
    ap_traffic(lo, ap_hi, n, 6'd16);
    n_decerr_sent += n;
  endtask

  // First and last line of every open way and random lines: reads (zero unless written)
  task window_reads(int unsigned k, int n_rand);
    axl_axi_txn ts[$];
    axl_axi_txn t;
    bit [39:0]  a;
    int         i;
    i = 0;
    for (int w = 0; w < int'(k); w++) begin
      a = ap_lo + 40'(longint'(w) * way_bytes);
      ts.push_back(mk_line(1'b0, i++ % int'(NP), 20, a));
      ts.push_back(mk_line(1'b0, i++ % int'(NP), 21, a + 40'(way_bytes) - 64));
    end
    for (int j = 0; j < n_rand; j++) begin
      a = ap_lo + 40'({$urandom, $urandom} % (longint'(k) * way_bytes));
      ts.push_back(mk_line(1'b0, i++ % int'(NP), 22, a));
    end
    foreach (ts[j]) env.send_throttled(ts[j], 16);
    foreach (ts[j]) wait (ts[j].closed);
  endtask

  // Per open way: whole-line writes of its first and last line and an 8-byte write into its
  // second line, then reads of the three (directed, before the random accesses)
  task window_lines(int unsigned k);
    axl_axi_txn ts[$];
    bit [39:0]  a;
    for (int w = 0; w < int'(k); w++) begin
      a = ap_lo + 40'(longint'(w) * way_bytes);
      ts.push_back(mk_line(1'b1, w % int'(NP), 40, a));
      ts.push_back(mk_line(1'b1, w % int'(NP), 41, a + 40'(way_bytes) - 64));
      ts.push_back(mk(1'b1, w % int'(NP), 42, a + 64 + 8, 0, 3, AXL_BURST_INCR));
    end
    foreach (ts[j]) env.send_throttled(ts[j], 16);
    foreach (ts[j]) wait (ts[j].closed);
    ts.delete();
    for (int w = 0; w < int'(k); w++) begin
      a = ap_lo + 40'(longint'(w) * way_bytes);
      ts.push_back(mk_line(1'b0, w % int'(NP), 43, a));
      ts.push_back(mk_line(1'b0, w % int'(NP), 43, a + 40'(way_bytes) - 64));
      ts.push_back(mk_line(1'b0, w % int'(NP), 43, a + 64));
    end
    foreach (ts[j]) env.send_throttled(ts[j], 16);
    foreach (ts[j]) wait (ts[j].closed);
  endtask

  // Atomics of every kind on window words
  task window_atomics(int unsigned k);
    axl_axi_txn ts[$];
    bit [39:0]  a;
    bit [5:0]   atops[4] = '{6'b100000, 6'b110000, 6'b110001, 6'b010011};
    for (int j = 0; j < 16; j++) begin
      a = ap_lo + 40'({$urandom, $urandom} % (longint'(k) * way_bytes));
      a = {a[39:3], 3'd0};
      ts.push_back(axl_axi_seq_lib::make_atomic(
                   j % int'(NP), 6'(24 + j % 4), a, 3'd2, atops[j%4], 64'($urandom), 64'(0), PDW));
    end
    foreach (ts[j]) env.send_throttled(ts[j], 16);
    foreach (ts[j]) wait (ts[j].closed);
  endtask

  // Step 1: a dirty line in every way of every set
  task fill_cache();
    for (int bk = 0; bk < int'(DV_CFG.num_banks); bk++) begin
      for (int s = 0; s < int'(DV_CFG.sets_per_bank); s++) begin
        for (int w = 0; w < int'(DV_CFG.num_ways); w++) begin
          fill.push_back(mctl.line_at(bk, s, FILL_TAG0 + w));
        end
      end
    end
    write_lines(fill, 5'd0);
  endtask

  // Step 3: per (bank, set), the step-1 lines whose DRAM image differs from their data
  task check_moved();
    int        dirty[int unsigned];
    bit [7:0]  mem[64];
    int        key;
    int        worst;
    int        n_over;
    bit        in_mem;
    foreach (fill[i]) begin
      mctl.dram_line(fill[i], mem);
      key = int'(mctl.bank_of(fill[i]) * DV_CFG.sets_per_bank + mctl.set_of(fill[i]));
      if (!dirty.exists(key)) dirty[key] = 0;
      in_mem = 1'b1;
      for (int b = 0; b < AXL_LINE_BYTES; b++) if (mem[b] != wdata[fill[i]][8*b+:8]) in_mem = 1'b0;
      if (!in_mem) dirty[key]++;
      else env.cov.sample_race(axl_coverage::RACE_SP_MOVE_DIRTY);
    end
    worst = 0;
    n_over = 0;
    foreach (dirty[k]) begin
      if (dirty[k] > worst) worst = dirty[k];
      if (dirty[k] > int'(DV_CFG.num_ways - k1)) begin
        n_over++;
        if (n_over <= MAX_PRINT) begin
          fail($sformatf(
               "bank %0d set %0d: %0d lines not in memory after %0d ways moved, %s %0d",
               k / DV_CFG.sets_per_bank,
               k % DV_CFG.sets_per_bank,
               dirty[k],
               k1,
               "at most",
               DV_CFG.num_ways - k1
               ));
        end
      end
    end
    $display("sp_split: after the split at most %0d step-1 lines of a set not in memory", worst);
  endtask

  // Step 5: ways - k2 new lines in one set of each bank all stay in the cache
  task check_ways_back();
    bit [33:0] las[$];
    bit [33:0] one[$];
    bit        in_mem;
    bit [7:0]  mem[64];
    int        n_back;
    int        set;
    n_back = 0;
    for (int bk = 0; bk < int'(DV_CFG.num_banks); bk++) begin
      set = $urandom_range(DV_CFG.sets_per_bank - 1, 0);
      las.delete();
      for (int w = 0; w < int'(DV_CFG.num_ways - k2); w++) begin
        las.push_back(mctl.line_at(bk, set, BACK_TAG0 + w));
      end
      // one line at a time: each finds the ways the previous ones left
      foreach (las[i]) begin
        one.delete();
        one.push_back(las[i]);
        write_lines(one, 5'd0);
      end
      env.wait_cycles(300);
      // written back: the whole line in memory equals the data written
      foreach (las[i]) begin
        mctl.dram_line(las[i], mem);
        in_mem = 1'b1;
        for (int b = 0; b < AXL_LINE_BYTES; b++) if (mem[b] != wdata[las[i]][8*b+:8]) in_mem = 1'b0;
        if (in_mem) begin
          n_back++;
          $display("sp_split: line %09h (bank %0d set %0d, %0d of %0d) was written back", las[i],
                   bk, set, i, las.size());
        end
      end
    end
    check(n_back == 0, $sformatf(
          "%0d of %0d new lines per set were written back with %0d ways in the scratchpad: %s",
          n_back,
          DV_CFG.num_ways - k2,
          k2,
          "the ways did not come back to the cache"
          ));
  endtask

  function void step(int n);
    $display("sp_split: step %0d at cycle %0d", n, env.cycle());
  endfunction

  task change(int unsigned k, string what);
    bit err;
    bit ok;
    mctl.sp_change(k, cmd_wait, err, ok);
    check(!err, $sformatf("%s: SP_WAYS = %0d answered PSLVERR", what, k));
    check(ok, $sformatf("%s: SP_STATUS never showed %0d ways, not busy", what, k));
    if (err || !ok) return;
    rd_check(axl_maint_ctl::R_SP_WAYS, 32'(k), 32'h1F, {what, ": SP_WAYS read back"});
    rd_check(axl_maint_ctl::R_SP_STATUS, 32'(k) << 16, 32'h001F_0000, {what, ": SP_STATUS.REQ_WAYS"
             });
    wait_irq(64, ok);
    check(ok, $sformatf("%s: no maintenance interrupt", what));
    irq_ack(what);
  endtask

  virtual task body();
    bit          err;
    bit          ok;
    bit          busy;
    int unsigned w;
    longint      tq;
    axl_maint_ctl::cmd_t c;
    ap_lo = env.model.sp_base;
    ap_hi = env.model.sp_base + 40'(axl_fuse_cfg::capacity());
    set_backpressure(85, 85, 10);
    set_dram(100, 1'b1, 95);
    for (int m = 0; m < int'(NM); m++) begin
      automatic int mm = m;
      fork
        watch_mport(mm);
      join_none
    end
    irq_setup();
    pf_enable(1'b0);
    step(1);
    fill_cache();
    decerr_probe(0, 8);
    step(2);
    bg_start();
    env.wait_cycles(200);
    mctl.sp_request(k1, err, tq);
    check(!err, $sformatf("SP_WAYS = %0d answered PSLVERR", k1));
    mctl.sp_status(w, busy);
    check(busy, "SP_STATUS not busy right after SP_WAYS was written with dirty ways to move");
    if (busy) begin
      mctl.sp_request(k2, err, tq);
      check(err, "SP_WAYS written while SP_STATUS busy was accepted (no PSLVERR)");
    end
    decerr_probe(k1, 8);
    mctl.sp_wait(k1, cmd_wait, ok);
    check(ok, $sformatf("SP_STATUS never showed %0d ways, not busy", k1));
    if (!ok) begin
      // no window to test: stop here (the test has failed)
      bg_end();
      return;
    end
    env.model.set_sp_ways_at(k1, env.cycle());
    wait_irq(64, ok);
    check(ok, "no maintenance interrupt after the split");
    irq_ack("split");
    step(3);
    check_moved();
    step(4);
    window_reads(k1, 16);
    window_lines(k1);
    decerr_probe(k1, 8);
    ap_traffic(ap_lo, ap_lo + 40'(longint'(k1) * way_bytes), N_WIN_RAND, 6'd32);
    window_atomics(k1);
    window_reads(k1, 16);
    step(5);
    fork
      change(k2, "shrink");
      ap_traffic(ap_lo, ap_lo + 40'(longint'(k2) * way_bytes), N_WIN_RAND, 6'd36);
    join
    decerr_probe(k2, 8);
    window_reads(k2, 8);
    bg_end();
    ports_idle();
    c = mctl.mk_all(axl_maint_ctl::K_CLEAN_INV);
    run_cmd(c, ok);
    rd_check(R_STATUS, 32'h0, axl_maint_ctl::ST_VALID_ANY,
             "STATUS.VALID_ANY after a whole-cache clean-and-invalidate with the traffic stopped");
    window_reads(k2, 8);
    check_ways_back();
    step(6);
    wr(axl_maint_ctl::R_SP_WAYS, 32'(DV_CFG.num_ways), 4'hF, 1'b1, "SP_WAYS = ways");
    wr(axl_maint_ctl::R_SP_WAYS, 32'd31, 4'hF, 1'b1, "SP_WAYS = 31");
    mctl.sp_status(w, busy);
    check(w == k2 && !busy, $sformatf(
          "SP_STATUS %0d ways busy %0d after refused writes, expected %0d", w, busy, k2));
    rd_check(axl_maint_ctl::R_SP_WAYS, 32'(k2), 32'h1F, "SP_WAYS after refused writes");
    fork
      change(k1, "grow again");
      ap_traffic(ap_lo, ap_lo + 40'(longint'(k2) * way_bytes), N_WIN_RAND, 6'd36);
    join
    window_reads(k1, 16);
    decerr_probe(k1, 8);
    change(0, "close");
    decerr_probe(0, 8);
    env.wait_idle();
    pf_enable(1'b1);
    $display("sp_split: k1 %0d k2 %0d ways, %0d aperture accesses above the window, %0d %s", k1,
             k2, n_decerr_sent, n_ap_mgr, "manager-port requests in the aperture");
  endtask
endclass
