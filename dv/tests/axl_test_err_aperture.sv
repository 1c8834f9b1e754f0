// -----------------------------------------------------------------------------------------------
// axl_test_err_aperture -- DECERR in the scratchpad aperture while the window is empty.
// Function : with no scratchpad ways (reset state) the window is empty, so every access inside
//            the aperture [base, base + capacity) (base at its reset value) gets DECERR and
//            touches nothing. Every port reads and writes at the first and last bytes of the
//            aperture and at random offsets in it, and accesses the lines just below and just
//            above it, which are ordinary cached memory. Then every (bank, set) that an
//            aperture line written by the test maps to under the reset hash gets 2 x ways
//            read misses of new lines, one at a time per set, so that a line wrongly kept in
//            the cache is evicted and written back. Checks: DECERR on every beat and on B
//            inside, OKAY and correct data outside; no manager-port AR or AW address inside the
//            aperture during the whole test (passive watchers on every manager port); no DRAM
//            model byte written inside the aperture; read-back of the written lines.
// Latency  : DRAM model latency 30 cycles.
// Handshake: checks by the scoreboards (the model decodes the aperture and window) and by the
//            manager-port watchers, which never drive.
// -----------------------------------------------------------------------------------------------
class axl_test_err_aperture extends axl_test_base;
  localparam int unsigned MAX_PRINT = 10;
  localparam int unsigned EVICT_TAG = 32'h300;  // first tag of the eviction reads

  bit [39:0]   ap_lo;
  bit [39:0]   ap_hi;
  bit          ap_written[bit [33:0]];  // aperture lines the test wrote to
  bit          out_written[bit [33:0]];  // lines outside the aperture it wrote to
  int unsigned n_mgr_ar;  // manager-port AR handshakes seen
  int unsigned n_mgr_aw;  // manager-port AW handshakes seen
  int unsigned n_ap_access;  // of them inside the aperture

  function new(axl_env e);
    super.new("err_aperture", e);
    max_cycles = 120000;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager-port watcher: no refill or write-back of an aperture address (the window is empty,
  // so nothing in the aperture is read or written)
  // ---------------------------------------------------------------------------------------------
  function void mgr_access(int m, string kind, bit [39:0] a);
    string msg;
    if (a >= ap_lo && a < ap_hi) begin
      n_ap_access++;
      if (n_ap_access <= MAX_PRINT) begin
        msg = $sformatf("manager port %0d cycle %0d: %s address %010h", m, env.cycle(), kind, a);
        fail({msg, " inside the aperture"});
      end else begin
        n_fails++;
      end
    end
  endfunction

  task watch_mport(int m);
    forever begin
      @(posedge env.m_vif[m].clk);
      if (env.m_vif[m].rst_n !== 1'b1) continue;
      if (env.m_vif[m].arvalid === 1'b1 && env.m_vif[m].arready === 1'b1) begin
        n_mgr_ar++;
        mgr_access(m, "AR", env.m_vif[m].araddr);
      end
      if (env.m_vif[m].awvalid === 1'b1 && env.m_vif[m].awready === 1'b1) begin
        n_mgr_aw++;
        mgr_access(m, "AW", env.m_vif[m].awaddr);
      end
    end
  endtask

  // Send, and note the aperture lines a write touches
  task put(axl_axi_txn t);
    bit [39:0] a;
    if (t.kind == axl_axi_txn::AXL_WR) begin
      for (int b = 0; b <= int'(t.len); b++) begin
        a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b);
        if (a >= ap_lo && a < ap_hi) ap_written[a[39:6]] = 1'b1;
        else out_written[a[39:6]] = 1'b1;
      end
    end
    env.send_throttled(t, 8);
  endtask

  // Every (bank, set) of a line written (in the aperture, and the ordinary lines just outside
  // it, whose write-backs show that the AW watch sees traffic) gets 2 x ways read misses of new
  // lines, one per set at a time (rounds), so that every way of the set is replaced
  task evict_sets();
    bit          pairs[int unsigned];
    int unsigned key;
    int unsigned sets;
    int          i;
    bit [33:0]   nl;
    sets = DV_CFG.sets_per_bank;
    foreach (ap_written[la]) pairs[bank_of(la)*sets+set_of(la)] = 1'b1;
    foreach (out_written[la]) pairs[bank_of(la)*sets+set_of(la)] = 1'b1;
    $display("err_aperture: %0d aperture lines written, %0d (bank, set) pairs evicted",
             ap_written.size(), pairs.size());
    for (int r = 0; r < 2 * int'(DV_CFG.num_ways); r++) begin
      i = 0;
      foreach (pairs[k]) begin
        key = k;
        nl = line_at(key / sets, key % sets, EVICT_TAG + r);
        env.send_throttled(mk_line(1'b0, i % int'(NP), i % 16, {nl, 6'd0}), 16);
        i++;
      end
      env.wait_idle();
    end
  endtask

  // No byte of the DRAM model inside the aperture was written
  function void check_dram();
    bit [39:0] a;
    bit        found;
    string     msg;
    foreach (env.dram[m]) begin
      a = ap_lo;
      found = env.dram[m].mem.exists(a);
      if (!found) found = env.dram[m].mem.next(a) && (a < ap_hi);
      msg = $sformatf("DRAM model %0d holds a written byte at %010h", m, a);
      check(!found, {msg, ", inside the aperture"});
    end
  endfunction

  task port_seq(int p);
    bit [39:0] lo;
    bit [39:0] hi;
    bit [39:0] a;
    lo = ap_lo;
    hi = ap_hi;
    // edges of the aperture
    put(mk_line(1'b1, p, 0, lo));
    put(mk_line(1'b0, p, 0, lo));
    put(mk_line(1'b1, p, 1, hi - 64));
    put(mk_line(1'b0, p, 1, hi - 64));
    // just outside: ordinary memory (one line per port to avoid races), one at a time
    put(mk_line(1'b0, p, 2, lo - 64 * (p + 1)));
    env.wait_port_idle(p);
    put(mk_line(1'b1, p, 2, lo - 64 * (p + 1)));
    env.wait_port_idle(p);
    put(mk_line(1'b0, p, 2, lo - 64 * (p + 1)));
    put(mk_line(1'b1, p, 3, hi + 64 * p));
    env.wait_port_idle(p);
    put(mk_line(1'b0, p, 3, hi + 64 * p));
    // random accesses inside
    for (int i = 0; i < 24; i++) begin
      a = lo + 40'({$urandom, $urandom} % (axl_fuse_cfg::capacity() - 4096));
      a = {a[39:12], 12'd0};
      put(rand_txn(p, a, a + 4096));
    end
    env.wait_port_idle(p);
  endtask

  virtual task body();
    int n_done;
    set_dram(30, 1'b0, 100);
    check(env.model.window_bytes() == 0, "scratchpad window not empty at reset");
    ap_lo = env.model.sp_base;
    ap_hi = env.model.sp_base + 40'(axl_fuse_cfg::capacity());
    n_mgr_ar = 0;
    n_mgr_aw = 0;
    n_ap_access = 0;
    for (int m = 0; m < int'(NM); m++) begin
      automatic int mm = m;
      fork
        watch_mport(mm);
      join_none
    end
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_seq(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    evict_sets();
    check_dram();
    $display("err_aperture: manager ports: %0d AR and %0d AW handshakes, %0d inside the %s",
             n_mgr_ar, n_mgr_aw, n_ap_access, "aperture");
    // the watchers must have seen the ordinary traffic (refills and write-backs), or they
    // watched nothing
    check(n_mgr_ar > 0 && n_mgr_aw > 0, "manager-port watchers saw no AR or no AW handshake");
    check(ap_written.size() > 0, "no write was sent into the aperture");
  endtask
endclass
