// -----------------------------------------------------------------------------------------------
// axl_test_atomic_deadlock -- R and B of atomics interleaved with plain reads, under
// backpressure, at the port's outstanding limits: nothing may hang.
// Function : phase 1, every port in parallel, RREADY and BREADY held low: 32 line reads and
//            then atomics with and without a return value (the atomics' R share the port's 32
//            reads outstanding); the port must take the 32 reads (AR handshakes) within a
//            time-out; then atomics first and reads behind them. R and B are released and
//            everything must complete. Phase 2: one read ID (single- and multi-line bursts)
//            and one atomic ID per port, with AtomicStores and plain writes on IDs of their
//            own, RREADY and BREADY low 70% of the time, up to 32 reads and 16 writes open.
//            Phase 3: reads on IDs 0-31, atomics on IDs 32-47, every port on the same lines,
//            backpressure 50%. Atomics of phases 2 and 3 are AtomicLoad-ADD and AtomicStore-ADD
//            of known operands on counters only atomics write (read by the plain reads), and
//            AtomicSwap and AtomicCompare (4- and 8-byte values, the latter in two transfers on
//            a 64-bit port) on the next line; each counter must end at its initial value plus
//            the operands sent to it. The scoreboards check every response, every returned
//            original and every read; read-back at the end.
// Latency  : DRAM model latency 60 cycles, reordering on.
// Handshake: a hang is caught by the cycle watchdog.
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_deadlock extends axl_test_atomic_base;
  localparam int unsigned MAX_RD = 32;  // reads a port takes outstanding (specification)
  localparam int unsigned LIMIT_TIMEOUT = 2000;
  localparam int unsigned N_PH2 = 160;  // phase 2 transactions per port
  localparam int unsigned N_PH3 = 240;  // phase 3 transactions per port
  localparam int unsigned N_CNT = 8;  // 8-byte counters, one line
  localparam bit [39:0] PH1_BASE = 40'h00_0B00_0000;
  localparam bit [39:0] CNT_BASE = 40'h00_0B80_0000;  // counters: the first line
  localparam bit [39:0] SWP_BASE = 40'h00_0B80_0040;  // Swap and Compare: the next line

  bit [63:0]   cnt_add[N_CNT];  // operands sent to each counter
  int unsigned n_at;
  int unsigned n_rd;

  function new(axl_env e);
    super.new("atomic_deadlock", e);
    max_cycles = 400000;
    n_at = 0;
    n_rd = 0;
    foreach (cnt_add[i]) cnt_add[i] = '0;
  endfunction

  // An atomic that returns data (Load-ADD on a counter, or Swap/Compare on the next line), or
  // an AtomicStore-ADD on a counter when store is set
  function axl_axi_txn counter_atomic(int p, int id, bit store);
    int unsigned c;
    bit [63:0]   opd;
    bit [39:0]   a;
    int unsigned k;
    c = $urandom_range(N_CNT - 1, 0);
    opd = 64'($urandom_range(1000, 1));
    n_at++;
    if (store) begin
      cnt_add[c] += opd;
      return mk_atomic(p, id, CNT_BASE + 40'(8 * c), 3, atop_of(1, 0, 0), opd);
    end
    k = $urandom_range(4, 0);
    if (k == 0) begin
      // AtomicSwap of 4 bytes on the Swap line
      a = SWP_BASE + 40'(4 * $urandom_range(15, 0));
      return mk_atomic(p, id, a, 2, ATOP_SWAP, {$urandom, $urandom});
    end
    if (k == 1) begin
      // AtomicCompare of 4-byte values (an 8-byte container of the Swap line)
      a = SWP_BASE + 40'(8 * $urandom_range(7, 0)) + 40'(4 * $urandom_range(1, 0));
      return mk_atomic(p, id, a, 2, ATOP_CMP, 64'($urandom), 64'($urandom_range(1, 0)));
    end
    if (k == 2) begin
      // AtomicCompare of 8-byte values (16 bytes: two transfers on a 64-bit port)
      a = SWP_BASE + 40'(16 * $urandom_range(3, 0)) + 40'(8 * $urandom_range(1, 0));
      return mk_atomic(p, id, a, 3, ATOP_CMP, {$urandom, $urandom}, 64'($urandom_range(1, 0)));
    end
    cnt_add[c] += opd;
    return mk_atomic(p, id, CNT_BASE + 40'(8 * c), 3, atop_of(2, 0, 0), opd);
  endfunction

  // A read of one line, or of up to four lines, of the atomic lines or of the port's own area
  function axl_axi_txn plain_read(int p, int id, bit [39:0] own);
    axl_axi_txn t;
    int unsigned k;
    bit [39:0]   a;
    n_rd++;
    k = $urandom_range(3, 0);
    if (k == 0) t = mk_line(1'b0, p, id, CNT_BASE);
    else if (k == 1) t = mk_line(1'b0, p, id, SWP_BASE);
    else if (k == 2) begin
      // four lines, 256-byte aligned (inside a 4 KiB page)
      a = own + 40'(256 * $urandom_range(15, 0));
      t = mk(1'b0, p, id, a, 4 * AXL_LINE_BYTES / PBYTES - 1, max_size, AXL_BURST_INCR);
    end else begin
      t = mk_line(1'b0, p, id, own + 40'(64 * $urandom_range(255, 0)));
    end
    return t;
  endfunction

  // A whole-line write of the port's own area (plain write traffic on the write path)
  function axl_axi_txn plain_write(int p, int id, bit [39:0] own);
    return mk_line(1'b1, p, id, own + 40'(64 * $urandom_range(255, 0)));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Phase 1: R and B held, the read limit reached with atomics behind and ahead of the reads
  // ---------------------------------------------------------------------------------------------
  task phase1_port(int p);
    bit [39:0]   base;
    int unsigned waited;
    int unsigned took;
    int unsigned n_ret;
    base = PH1_BASE + 40'(p) * 40'h1_0000;
    env.agt[p].rready_pct = 0;
    env.agt[p].bready_pct = 0;
    for (int i = 0; i < int'(MAX_RD); i++) env.send(mk_line(1'b0, p, i % 8, base + 40'(64 * i)));
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      took = env.agt[p].mon.rd_outstanding;
    end while (took < MAX_RD && waited < LIMIT_TIMEOUT);
    check(took == MAX_RD, $sformatf(
          "phase 1: port %0d took %0d reads with R and B held, expected %0d", p, took, MAX_RD));
    // atomics behind the 32 reads: they wait for reorder buffer slots
    for (int i = 0; i < 6; i++) env.send(counter_atomic(p, 40 + i, 1'b0));
    for (int i = 0; i < 2; i++) env.send(counter_atomic(p, 48 + i, 1'b1));
    env.wait_cycles(200);
    env.agt[p].rready_pct = 100;
    env.agt[p].bready_pct = 100;
    env.wait_port_idle(p);
    // atomics first, then the reads behind them, R and B held again: the atomics' R count
    // against the 32 reads, so at least 32 minus their number of reads must be taken
    env.agt[p].rready_pct = 0;
    env.agt[p].bready_pct = 0;
    n_ret = 8;
    for (int i = 0; i < int'(n_ret); i++) env.send(counter_atomic(p, 40 + i, 1'b0));
    waited = 0;
    while (env.agt[p].mon.wr_outstanding < n_ret && waited < LIMIT_TIMEOUT) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.agt[p].mon.wr_outstanding == n_ret, $sformatf(
          "phase 1: port %0d took %0d of %0d atomics with R and B held",
          p,
          env.agt[p].mon.wr_outstanding,
          n_ret
          ));
    for (int i = 0; i < int'(MAX_RD); i++) begin
      env.send(mk_line(1'b0, p, i % 8, base + 40'h2000 + 40'(64 * i)));
    end
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      took = env.agt[p].mon.rd_outstanding;
    end while (took < MAX_RD - n_ret && waited < LIMIT_TIMEOUT);
    check(took >= MAX_RD - n_ret, $sformatf(
          "phase 1: port %0d took %0d reads behind %0d atomics with R and B held, expected %0d",
          p,
          took,
          n_ret,
          MAX_RD - n_ret
          ));
    env.wait_cycles(200);
    env.agt[p].rready_pct = 100;
    env.agt[p].bready_pct = 100;
    env.wait_port_idle(p);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phase 2: one read ID and one atomic ID per port
  // ---------------------------------------------------------------------------------------------
  task phase2_port(int p);
    bit [39:0]   own;
    int unsigned k;
    own = PH1_BASE + 40'h10_0000 + 40'(p) * 40'h1_0000;
    for (int i = 0; i < int'(N_PH2); i++) begin
      k = $urandom_range(9, 0);
      if (k < 4) env.send_throttled(plain_read(p, 1, own), 48);
      else if (k < 7) env.send_throttled(counter_atomic(p, 2, 1'b0), 48);
      else if (k < 9) env.send_throttled(counter_atomic(p, 3, 1'b1), 48);
      else env.send_throttled(plain_write(p, 4, own), 48);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phase 3: many IDs, every port on the same lines
  // ---------------------------------------------------------------------------------------------
  task phase3_port(int p);
    bit [39:0]   own;
    int unsigned k;
    own = PH1_BASE + 40'h20_0000 + 40'(p) * 40'h1_0000;
    for (int i = 0; i < int'(N_PH3); i++) begin
      k = $urandom_range(9, 0);
      if (k < 5) env.send_throttled(plain_read(p, $urandom_range(31, 0), own), 48);
      else if (k < 8) env.send_throttled(counter_atomic(p, $urandom_range(47, 32), 1'b0), 48);
      else env.send_throttled(counter_atomic(p, $urandom_range(47, 32), 1'b1), 48);
    end
  endtask

  task run_ports(int phase);
    int n_done;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          case (phase)
            1: phase1_port(pp);
            2: phase2_port(pp);
            default: phase3_port(pp);
          endcase
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
  endtask

  // n bytes at addr from a whole-line read
  function bit [63:0] line_value(axl_axi_txn r, bit [39:0] addr, int n);
    bit [63:0] v;
    int        off;
    v = '0;
    for (int i = 0; i < n; i++) begin
      off = int'(addr[5:0]) + i;
      v[8*i+:8] = r.data[off/PBYTES][8*(off%PBYTES)+:8];
    end
    return v;
  endfunction

  virtual task body();
    bit [63:0]  init[N_CNT];
    bit [63:0]  got;
    axl_axi_txn r;
    set_dram(60, 1'b1, 90);
    r = mk_line(1'b0, 0, 60, CNT_BASE);
    send_wait(r);
    foreach (init[c]) init[c] = line_value(r, CNT_BASE + 40'(8 * c), 8);
    run_ports(1);
    $display("atomic_deadlock: phase 1 done at cycle %0d", env.cycle());
    set_backpressure(30, 30, 5);
    run_ports(2);
    $display("atomic_deadlock: phase 2 done at cycle %0d", env.cycle());
    set_backpressure(50, 50, 5);
    run_ports(3);
    set_backpressure(100, 100, 0);
    $display("atomic_deadlock: phase 3 done at cycle %0d, %0d atomics and %0d reads sent",
             env.cycle(), n_at, n_rd);
    r = mk_line(1'b0, 0, 61, CNT_BASE);
    send_wait(r);
    foreach (init[c]) begin
      got = line_value(r, CNT_BASE + 40'(8 * c), 8);
      check(got == init[c] + cnt_add[c], $sformatf(
            "counter %0d reads %016h, expected %016h", c, got, init[c] + cnt_add[c]));
    end
    check(env.model.n_atomics > 0, "no atomic was performed");
  endtask
endclass
