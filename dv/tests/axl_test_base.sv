// -----------------------------------------------------------------------------------------------
// axl_test_base -- base class of the Axial-L2C top-level tests.
// Function : seeds the random generator (+SEED), runs a cycle watchdog (+MAX_CYCLES, default
//            per test) that prints TEST FAILED on a hang, starts the environment, waits for the
//            design to be ready, runs body() (with +CG_DIS=1 the banks' idle clock gating
//            disabled first, PWR_CTRL.CG_DIS), drains, optionally reads the written footprint
//            back, cleans the whole cache through the registers and compares the DRAM image of
//            the footprint with the reference model (final_clean, on unless +FINAL_CLEAN=0),
//            and prints exactly one final line TEST PASSED <name> or TEST FAILED <name>:
//            <reason>, then calls $finish. Also the transaction builders the tests share.
// Latency  : none.
// Handshake: a test overrides body() (and may set do_readback, max_cycles in its constructor).
// -----------------------------------------------------------------------------------------------
class axl_test_base;
  string        name;
  axl_env       env;
  int unsigned  seed;
  longint       max_cycles;
  bit           do_readback;
  bit           final_clean;    // whole-cache clean and DRAM image compare at the end
  axl_maint_ctl mctl;           // maintenance and scratchpad split through the registers
  int unsigned  n_checks;       // checks made by the test itself (besides the scoreboards)
  int unsigned  n_fails;
  string        fail_reason;
  int unsigned  max_size;       // log2 of the port width in bytes

  // Random transaction knobs
  int unsigned  wr_pct        = 50;
  int unsigned  wrap_pct      = 25;
  int unsigned  narrow_pct    = 30;
  int unsigned  unaligned_pct = 20;
  int unsigned  part_strb_pct = 25;
  int unsigned  max_len       = 15;
  int unsigned  long_pct      = 5;    // share of INCR bursts with up to 64 beats
  int unsigned  id_range      = 8;    // IDs 0 .. id_range-1 (small: same-ID ordering matters)
  bit           rand_attrs    = 1'b1; // random QoS, AxCACHE, AxUSER

  function new(string test_name, axl_env e);
    name = test_name;
    env = e;
    seed = 1;
    max_cycles = 200000;
    do_readback = 1'b1;
    final_clean = 1'b1;
    mctl = new(e);
    n_checks = 0;
    n_fails = 0;
    fail_reason = "";
    max_size = $clog2(PBYTES);
  endfunction

  virtual task body();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Checks and reporting
  // ---------------------------------------------------------------------------------------------
  function void fail(string why);
    n_fails++;
    if (fail_reason == "") fail_reason = why;
    $display("ERROR: %s: %s", name, why);
  endfunction

  function void check(bit cond, string what);
    n_checks++;
    if (!cond) fail(what);
  endfunction

  function void finish_test();
    int unsigned sb_err;
    env.final_check();
    sb_err = env.errors();
    env.report();
    if (n_fails == 0 && sb_err != 0) fail_reason = $sformatf("%0d scoreboard errors", sb_err);
    if (fail_reason == "" && mctl.err_msg != "") fail_reason = mctl.err_msg;
    if (n_fails == 0 && sb_err == 0 && n_checks == 0 && env.reads_checked() == 0) begin
      fail_reason = "nothing was checked";
    end
    if (fail_reason == "") $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %s", name, fail_reason);
    $finish;
  endfunction

  task watchdog();
    longint n;
    n = 0;
    while (n < max_cycles) begin
      @(posedge env.s_vif[0].clk);
      n++;
    end
    env.report();
    $display("TEST FAILED %s: watchdog, no completion within %0d cycles", name, max_cycles);
    $finish;
  endtask

  task run();
    bit     ok;
    process p;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    p = process::self();
    p.srandom(seed);
    $display("test %s: preset %s, seed %0d, watchdog %0d cycles", name, PRESET_NAME, seed,
             max_cycles);
    fork
      watchdog();
    join_none
    env.start();
    env.wait_ready(ok);
    if (!ok) begin
      fail("AWREADY/ARREADY never rose after reset (bank initialization)");
      finish_test();
    end
    $display("%s", axl_fuse_cfg::sprint());
    cg_plusarg();
    body();
    env.wait_idle();
    if (do_readback) env.readback();
    void'($value$plusargs("FINAL_CLEAN=%d", final_clean));
    if (final_clean) final_image();
    finish_test();
  endtask

  // +CG_DIS=1: idle clock gating of the banks disabled (PWR_CTRL.CG_DIS; Registers chapter, way
  // power group) before the test's body, so that any test runs with gating enabled (the reset
  // value) or disabled
  localparam bit [11:0] R_PWR_CTRL = 12'h400;

  task cg_plusarg();
    int unsigned v;
    bit          err;
    v = 0;
    void'($value$plusargs("CG_DIS=%d", v));
    if (v == 0) return;
    env.apb.write(R_PWR_CTRL, 32'h1, 4'hF, err);
    check(!err, "PSLVERR writing PWR_CTRL.CG_DIS (+CG_DIS=1)");
    $display("test %s: idle clock gating disabled (PWR_CTRL.CG_DIS)", name);
  endtask

  // Whole-cache clean through the registers with the design idle, then the DRAM image of every
  // line written since reset against the reference model
  localparam longint FINAL_CLEAN_WAIT = 400000;  // cycles for the clean to complete

  task final_image();
    string why;
    mctl.clean_all_check(FINAL_CLEAN_WAIT, why);
    if (why != "") fail(why);
    else n_checks++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Transaction builders
  // ---------------------------------------------------------------------------------------------
  function axl_axi_txn mk(bit wr, int port, int id, bit [39:0] addr, int len, int size,
                          bit [1:0] burst);
    axl_axi_txn t;
    t = new();
    t.kind = wr ? axl_axi_txn::AXL_WR : axl_axi_txn::AXL_RD;
    t.port = port;
    t.id = 6'(id);
    t.addr = addr;
    t.len = 8'(len);
    t.size = 3'(size);
    t.burst = burst;
    t.lock = 1'b0;
    t.cache = 4'b1111;
    t.prot = 3'b000;
    t.qos = 4'd0;
    t.user = 5'd0;
    t.atop = 6'd0;
    if (wr) fill_write(t, 1'b1);
    return t;
  endfunction

  // Random write data; strobes: every valid lane, or a random subset of them
  function void fill_write(axl_axi_txn t, bit full_strb);
    bit [39:0]  a;
    bit [15:0]  lanes;
    bit [127:0] d;
    bit [15:0]  s;
    t.data.delete();
    t.strb.delete();
    for (int b = 0; b <= int'(t.len); b++) begin
      a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b);
      lanes = axl_ref_model::beat_lanes(a, t.size, PBYTES);
      d = {$urandom, $urandom, $urandom, $urandom};
      s = full_strb ? lanes : (lanes & 16'($urandom));
      t.data.push_back(d);
      t.strb.push_back(s);
    end
  endfunction

  function int unsigned pick_len();
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < long_pct) return $urandom_range(63, 16);
    if (r < 30) return 0;
    if (r < 55) return $urandom_range(3, 1);
    return $urandom_range(max_len, 0);
  endfunction

  // Random legal transaction of port p inside [lo, hi) (hi - lo at least 4 KiB, 4 KiB aligned)
  function axl_axi_txn rand_txn(int port, bit [39:0] lo, bit [39:0] hi);
    axl_axi_txn  t;
    bit          wr;
    int unsigned size;
    int unsigned nb;
    int unsigned len;
    int unsigned total;
    bit [39:0]   addr;
    bit [39:0]   aligned;
    bit [39:0]   span;
    bit [1:0]    burst;
    int unsigned page_left;
    int unsigned room;
    bit [3:0]    cache_legal[10] = '{4'b0000, 4'b0001, 4'b0010, 4'b0011, 4'b0110, 4'b0111,
                                     4'b1010, 4'b1011, 4'b1110, 4'b1111};
    wr = ($urandom_range(99, 0) < wr_pct);
    size = ($urandom_range(99, 0) < narrow_pct) ? $urandom_range(max_size - 1, 0) : max_size;
    nb = 1 << size;
    span = hi - lo;
    addr = lo + ({$urandom, $urandom} % span);
    if ($urandom_range(99, 0) < wrap_pct) begin
      burst = AXL_BURST_WRAP;
      case ($urandom_range(
        3, 0
      ))
        0: len = 1;
        1: len = 3;
        2: len = 7;
        default: len = 15;
      endcase
      total = nb * (len + 1);
      addr = addr & ~40'(nb - 1);
      if (addr + total > hi) addr = hi - total;
    end else begin
      burst = AXL_BURST_INCR;
      len = pick_len();
      if ($urandom_range(99, 0) >= unaligned_pct) addr = addr & ~40'(nb - 1);
      aligned = addr & ~40'(nb - 1);
      page_left = (4096 - int'(aligned & 40'hFFF)) / nb;
      if (len + 1 > page_left) len = page_left - 1;
      room = int'((hi - aligned) / nb);
      if (len + 1 > room) len = room - 1;
    end
    t = mk(wr, port, $urandom_range(id_range - 1, 0), addr, len, size, burst);
    if (rand_attrs) begin
      t.qos = 4'($urandom);
      t.cache = cache_legal[$urandom_range(9, 0)];
      t.user = 5'($urandom);
    end
    if (wr && $urandom_range(99, 0) < part_strb_pct) fill_write(t, 1'b0);
    return t;
  endfunction

  // Line-sized read or write at a line address (port width beats, INCR)
  function axl_axi_txn mk_line(bit wr, int port, int id, bit [39:0] addr);
    return
      mk(wr, port, id, {addr[39:6], 6'd0}, AXL_LINE_BYTES / PBYTES - 1, max_size, AXL_BURST_INCR);
  endfunction

  // A random ID of the eight the directed tests use
  function int rand_id();
    return $urandom_range(7, 0);
  endfunction

  // A read of line la: whole line INCR, WRAP from a random beat, or one narrow word
  function axl_axi_txn mk_rand_read(int port, bit [33:0] la);
    int unsigned beats;
    int unsigned k;
    int unsigned sel;
    beats = AXL_LINE_BYTES / PBYTES;
    sel = $urandom_range(2, 0);
    case (sel)
      0: return mk_line(1'b0, port, rand_id(), {la, 6'd0});
      1: begin
        k = $urandom_range(beats - 1, 0);
        return mk(
          1'b0, port, rand_id(), {la, 6'd0} + 40'(k * PBYTES), beats - 1, max_size, AXL_BURST_WRAP
        );
      end
      default: begin
        k = $urandom_range(7, 0);
        return mk(1'b0, port, rand_id(), {la, 6'd0} + 40'(8 * k), 0, 3, AXL_BURST_INCR);
      end
    endcase
  endfunction

  // ARs of line l on all manager ports since the DRAM models' counters were cleared
  function int unsigned ars_of(bit [33:0] l);
    int unsigned n;
    n = 0;
    foreach (env.dram[m]) if (env.dram[m].ar_per_line.exists(l)) n += env.dram[m].ar_per_line[l];
    return n;
  endfunction

  // Run n random transactions on port p inside [lo, hi) with at most max_out open
  task rand_traffic(int p, bit [39:0] lo, bit [39:0] hi, int n, int max_out);
    for (int i = 0; i < n; i++) env.send_throttled(rand_txn(p, lo, hi), max_out);
  endtask

  // Random traffic on every port in parallel, each port in [lo[p], hi[p])
  task rand_traffic_all(bit [39:0] lo[NP], bit [39:0] hi[NP], int n, int max_out);
    int n_done;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          rand_traffic(pp, lo[pp], hi[pp], n, max_out);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
  endtask

  // Backpressure and DRAM knobs
  function void set_backpressure(int rready_pct, int bready_pct, int gap_pct);
    foreach (env.agt[p]) begin
      env.agt[p].rready_pct = rready_pct;
      env.agt[p].bready_pct = bready_pct;
      env.agt[p].valid_gap_pct = gap_pct;
    end
  endfunction

  function void set_dram(int latency, bit reorder, int ready_pct);
    foreach (env.dram[m]) begin
      env.dram[m].latency = latency;
      env.dram[m].reorder = reorder;
      env.dram[m].ready_pct = ready_pct;
    end
  endfunction

  // Wait until no DRAM model has a request in flight (checked every 16 cycles, for at most
  // max_wait cycles); ok = 0 on time-out
  task wait_dram_idle(int max_wait, output bit ok);
    int waited;
    waited = 0;
    ok = 1'b0;
    while (!ok && waited < max_wait) begin
      env.wait_cycles(16);
      waited += 16;
      ok = 1'b1;
      foreach (env.dram[m]) if (env.dram[m].n_in_flight() != 0) ok = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Ascending read streams (prefetcher tests): stream s sends n whole-line reads of the lines
  // from base upward on port, line k at cycle t0 + k * period (t0: the call), later if the port
  // already has 32 reads open; IDs id0 to id0 + 7 in turn; AxUSER user. The transactions are
  // kept in stream_txn[s] in order, for their cycle stamps.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MAX_TEST_STREAMS = 16;
  axl_axi_txn stream_txn[MAX_TEST_STREAMS][$];

  task stream_reads(int s, int port, int id0, bit [39:0] base, int n, int period, bit [4:0] user);
    longint     t0;
    axl_axi_txn t;
    t0 = env.cycle();
    for (int k = 0; k < n; k++) begin
      while (env.cycle() < t0 + longint'(k) * longint'(period)) @(posedge env.s_vif[0].clk);
      t = mk_line(1'b0, port, id0 + (k % 8), base + 40'(k) * 40'(AXL_LINE_BYTES));
      t.user = user;
      stream_txn[s].push_back(t);
      env.send_throttled(t, 32);
    end
  endtask

  // Read latency of a completed read: AR handshake to first R handshake, in cycles
  function longint read_latency(axl_axi_txn t);
    return t.t_first - t.t_addr;
  endfunction

  // APB register access that must succeed
  task reg_read(bit [11:0] a, output bit [31:0] d);
    bit err;
    env.apb.read(a, d, err);
    check(!err, $sformatf("PSLVERR reading register 0x%03h", a));
  endtask

  task reg_write(bit [11:0] a, bit [31:0] d);
    bit err;
    env.apb.write(a, d, 4'hF, err);
    check(!err, $sformatf("PSLVERR writing register 0x%03h", a));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Address map of the specification under the bank hash masks at reset (Registers chapter,
  // HASH_MASK0 and HASH_MASK1): bank and set of a line address, line address of (bank, set, tag)
  // ---------------------------------------------------------------------------------------------
  localparam bit [31:0] HASH_MASK0 = 32'h8421_0842;
  localparam bit [31:0] HASH_MASK1 = 32'h1084_2108;

  function int unsigned bank_of(bit [33:0] la);
    return axl_dv_line_bank(la, axl_bank_bits(DV_CFG), HASH_MASK0, HASH_MASK1) &
      axl_fuse_cfg::bank_mask();
  endfunction

  function int unsigned set_of(bit [33:0] la);
    return axl_dv_line_set(la, axl_bank_bits(DV_CFG), axl_set_bits(DV_CFG));
  endfunction

  function bit [33:0] line_at(int unsigned bk, int unsigned set, int unsigned tag);
    return axl_dv_line_at(bk, set, tag, axl_bank_bits(DV_CFG), axl_set_bits(DV_CFG), HASH_MASK0,
                          HASH_MASK1);
  endfunction
endclass
