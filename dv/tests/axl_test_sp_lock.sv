// -----------------------------------------------------------------------------------------------
// axl_test_sp_lock -- a write held by the line lock of an atomic, in the scratchpad window.
// Function : the window is opened through SP_WAYS (one way). On one window line of each bank,
//            port 0 sends AtomicLoad-ADDs of 8 bytes to word 0 while another port sends one-beat
//            writes of word 2 of the same line, the write sent 0 to 11 cycles after the atomic,
//            several rounds of each offset, then both streams at once for a while. A write of
//            the line that reaches S2 while the atomic is in S4 (two cycles behind it) is held
//            by the line lock until the atomic's result is in the merge buffer (bank chapter,
//            Line unlocked event; Atomic unit chapter); in the cache an atomic hit also makes
//            that write wait as an access behind a read that S4 may retry, which the decision
//            takes first, so the window (whose accesses are not retried) is where the line lock
//            itself holds a write. The test requires at least one replay that waited for the
//            line unlocked event (the replay queue's wait events, feature cover point
//            replay.lock); every response and read is checked by the scoreboards against the
//            reference model (atomics performed in the order they reach S2, writes of the other
//            word kept). The window is closed at the end.
// Latency  : DRAM model latency 40 cycles; the window has no memory traffic.
// Handshake: APB through axl_maint_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_sp_lock extends axl_test_maint_base;
  localparam int unsigned MAX_OFFSET = 12;  // write sent 0 .. MAX_OFFSET-1 cycles after
  localparam int unsigned ROUNDS = 4;  // rounds of each offset
  localparam int unsigned STREAM = 64;  // atomics and writes of the streaming phase
  localparam int unsigned LOCK_WAIT = 7;  // axl_bank_wait_e: the line unlocked event

  int unsigned n_atomics;
  int unsigned n_writes;

  function new(axl_env e);
    super.new(e, "sp_lock");
    max_cycles = 600000;
    env.model.atomics_enabled = 1'b1;
    n_atomics = 0;
    n_writes = 0;
  endfunction

  function axl_axi_txn mk_add(bit [39:0] a, int id);
    n_atomics++;
    return axl_axi_seq_lib::make_atomic(0, 6'(id), a, 3'd3, 6'b100000, 64'(n_atomics), 64'd0, PDW);
  endfunction

  function axl_axi_txn mk_word_write(int p, bit [39:0] a, int id);
    axl_axi_txn t;
    t = mk(1'b1, p, id, a, 0, 3, AXL_BURST_INCR);
    n_writes++;
    return t;
  endfunction

  task change(int unsigned n, string what);
    bit err;
    bit ok;
    mctl.sp_change(n, cmd_wait, err, ok);
    check(!err, $sformatf("%s: SP_WAYS = %0d answered PSLVERR", what, n));
    check(ok, $sformatf("%s: SP_STATUS never showed %0d ways, not busy", what, n));
  endtask

  // The atomic, then after d cycles the write of another word of its line
  task offset_pair(bit [39:0] line, int q, int d);
    axl_axi_txn a;
    axl_axi_txn w;
    a = mk_add(line, 1);
    w = mk_word_write(q, line + 40'd16, 2);
    env.send(a);
    env.wait_cycles(d);
    env.send(w);
    wait (a.closed && w.closed);
    env.wait_cycles(2);
  endtask

  task stream(bit [39:0] line, int q);
    int n_done;
    n_done = 0;
    fork
      begin
        for (int i = 0; i < int'(STREAM); i++) env.send_throttled(mk_add(line, i % 4), 8);
        n_done++;
      end
      begin
        for (int i = 0; i < int'(STREAM); i++) begin
          env.send_throttled(mk_word_write(q, line + 40'd16, 4 + i % 4), 8);
          env.wait_cycles($urandom_range(3, 0));
        end
        n_done++;
      end
    join_none
    wait (n_done == 2);
    env.wait_idle();
  endtask

  virtual task body();
    bit [39:0]   base;
    bit [39:0]   line;
    int unsigned locks0;
    int unsigned locks;
    int          q;
    base = env.model.sp_base;
    set_dram(40, 1'b0, 100);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    change(1, "open the window");
    if (n_fails != 0) return;
    locks0 = axl_cov_points::c_replay[LOCK_WAIT];
    q = (NP > 1) ? 1 : 0;
    // window line L maps to bank L[b-1:0] (architecture, Address map): lines 0 .. banks-1
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      line = base + 40'(64 * b);
      for (int d = 0; d < int'(MAX_OFFSET); d++) begin
        for (int r = 0; r < int'(ROUNDS); r++) offset_pair(line, q, d);
      end
      stream(line, q);
    end
    env.wait_idle();
    locks = axl_cov_points::c_replay[LOCK_WAIT] - locks0;
    $display("sp_lock: %0d atomics, %0d writes, %0d writes waited for the line unlocked event",
             n_atomics, n_writes, locks);
    check(locks > 0, "no write of the window line waited for the line unlocked event");
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      env.send(mk(1'b0, 0, 3, base + 40'(64 * b), 0, 3, AXL_BURST_INCR));
    end
    env.wait_idle();
    change(0, "close the window");
  endtask
endclass
