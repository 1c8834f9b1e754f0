// -----------------------------------------------------------------------------------------------
// axl_test_excl_window -- exclusive accesses in the scratchpad window.
// Function : the window is opened through SP_WAYS (ways/2). Per port, on its own window lines,
//            in parallel: an exclusive write with no reservation fails (OKAY, nothing written);
//            exclusive read (EXOKAY) then write succeeds (EXOKAY, written) and the same write
//            again fails; a plain write of another ID of the port between read and write makes
//            it fail and its data is not written; a write to another line in between does not.
//            Across ports: another port's plain write, or atomic, to the line between read and
//            write makes it fail. Contention on one window word: rounds in which every port
//            reads it exclusively and then every port writes it plus one at once: exactly one
//            EXOKAY a round, and the word ends at its start value plus the rounds. The window
//            is closed at the end. The scoreboards check every response and read against the
//            reference model's exclusive rules (a write the model did not enter as a success
//            must leave the memory unchanged); the test checks the EXOKAY and OKAY outcomes.
// Latency  : DRAM model latency 40 cycles.
// Handshake: APB through axl_maint_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_excl_window extends axl_test_maint_base;
  localparam int unsigned ROUNDS = 8;

  longint unsigned way_bytes;
  bit [39:0]       ap_lo;
  int unsigned     k;

  function new(axl_env e);
    super.new(e, "excl_window");
    max_cycles = 400000;
    env.model.atomics_enabled = 1'b1;
    env.model.excl_enabled = 1'b1;
    way_bytes = axl_fuse_cfg::capacity() / DV_CFG.num_ways;
    k = DV_CFG.num_ways / 2;
  endfunction

  task send_wait(axl_axi_txn t);
    env.send(t);
    wait (t.closed);
    env.wait_cycles(1);
  endtask

  // n-byte number a single-beat read returned at addr
  function bit [63:0] read_value(axl_axi_txn t, bit [39:0] addr, int n);
    bit [63:0] v;
    v = '0;
    for (int i = 0; i < n; i++) v[8*i+:8] = t.data[0][8*int'((addr+40'(i))%40'(PBYTES))+:8];
    return v;
  endfunction

  function axl_axi_txn mk_word_write(int p, int id, bit [39:0] a, bit [63:0] v, bit lock);
    axl_axi_txn t;
    bit [7:0]   by[$];
    for (int i = 0; i < 8; i++) by.push_back(v[8*i+:8]);
    t = axl_axi_seq_lib::make_write(p, 6'(id), a, 8'd0, 3'd3, AXL_BURST_INCR, by, PDW);
    t.lock = lock;
    return t;
  endfunction

  // Exclusive read of the 8-byte word at a: EXOKAY expected
  task ldx(int p, int id, bit [39:0] a, output bit [63:0] v);
    axl_axi_txn t;
    t = mk(1'b0, p, id, a, 0, 3, AXL_BURST_INCR);
    t.lock = 1'b1;
    send_wait(t);
    v = read_value(t, a, 8);
    check(t.resp.size() == 1 && t.resp[0] == 2'b01, $sformatf(
          "port %0d ID %0d: exclusive read of window word %010h answered %0d, expected EXOKAY",
          p,
          id,
          a,
          t.resp[0]
          ));
  endtask

  // Exclusive write of the 8-byte word at a, with the outcome the specification gives
  task expect_stx(int p, int id, bit [39:0] a, bit [63:0] v, bit exp_ok, string what);
    axl_axi_txn t;
    bit         ok;
    t = mk_word_write(p, id, a, v, 1'b1);
    send_wait(t);
    ok = (t.resp.size() == 1 && t.resp[0] == 2'b01);
    check(t.resp.size() == 1 && (t.resp[0] == 2'b00 || t.resp[0] == 2'b01), $sformatf(
          "port %0d: %s: exclusive write of %010h answered %0d", p, what, a, t.resp[0]));
    check(ok == exp_ok, $sformatf(
          "port %0d: %s: exclusive write in the window %s, expected %s",
          p,
          what,
          ok ? "succeeded" : "failed",
          exp_ok ? "success" : "failure"
          ));
  endtask

  // Plain read of the word: must hold v (the scoreboard also checks it against the model)
  task expect_word(int p, bit [39:0] a, bit [63:0] v, string what);
    axl_axi_txn t;
    t = mk(1'b0, p, 9, a, 0, 3, AXL_BURST_INCR);
    send_wait(t);
    check(read_value(t, a, 8) == v, $sformatf(
          "port %0d: %s: window word %010h holds %016h, expected %016h",
          p,
          what,
          a,
          read_value(
            t, a, 8
          ),
          v
          ));
  endtask

  task port_cases(int p);
    bit [39:0] b;
    bit [63:0] v;
    b = ap_lo + 40'(p) * 40'h1000;
    // no reservation: not performed
    send_wait(mk_word_write(p, 0, b + 8, 64'h0101_0101, 1'b0));
    expect_stx(p, 3, b + 8, 64'h1111, 1'b0, "no reservation");
    expect_word(p, b + 8, 64'h0101_0101, "after a failed exclusive write");
    // read, write: success and written; the same write again: failure
    ldx(p, 1, b + 64 + 16, v);
    expect_stx(p, 1, b + 64 + 16, v + 1, 1'b1, "read then write");
    expect_word(p, b + 64 + 16, v + 1, "after a successful exclusive write");
    expect_stx(p, 1, b + 64 + 16, v + 2, 1'b0, "second write without a new read");
    expect_word(p, b + 64 + 16, v + 1, "after the second exclusive write");
    // a plain write of another ID of the port to the line in between
    ldx(p, 2, b + 128, v);
    send_wait(mk_word_write(p, 5, b + 128 + 40, 64'h5555, 1'b0));
    expect_stx(p, 2, b + 128, v + 1, 1'b0, "own plain write in between");
    expect_word(p, b + 128, v, "after an exclusive write that failed at the bank");
    // a plain write to another line in between does not break it
    ldx(p, 2, b + 192, v);
    send_wait(mk_line(1'b1, p, 5, b + 256));
    expect_stx(p, 2, b + 192, v + 1, 1'b1, "write of another line in between");
  endtask

  // Another port's write or atomic between read and write (port p reads, port q writes)
  task cross_cases(int p, int q);
    bit [39:0] b;
    bit [63:0] v;
    b = ap_lo + 40'(p) * 40'h1000 + 40'h800;
    ldx(p, 1, b, v);
    send_wait(mk(1'b1, q, 7, b + 32, 0, 2, AXL_BURST_INCR));
    expect_stx(p, 1, b, v + 1, 1'b0, $sformatf("plain write of port %0d in between", q));
    ldx(p, 1, b + 64, v);
    send_wait(axl_axi_seq_lib::make_atomic(q, 6'd7, b + 64 + 48, 3'd2, 6'b010000, 64'd5, 64'd0, PDW
              ));
    expect_stx(p, 1, b + 64, v + 1, 1'b0, $sformatf("atomic of port %0d in between", q));
  endtask

  // Every port reads the word exclusively, then all write it plus one at once: one succeeds
  task contention(bit [39:0] a);
    bit [63:0]  v[NP];
    bit [63:0]  v0;
    axl_axi_txn w[NP];
    axl_axi_txn r;
    int         n_ok;
    int         n_done;
    r = mk(1'b0, 0, 9, a, 0, 3, AXL_BURST_INCR);
    send_wait(r);
    v0 = read_value(r, a, 8);
    for (int rd = 0; rd < int'(ROUNDS); rd++) begin
      n_done = 0;
      for (int p = 0; p < int'(NP); p++) begin
        automatic int pp = p;
        fork
          begin
            ldx(pp, 4, a, v[pp]);
            n_done++;
          end
        join_none
      end
      wait (n_done == int'(NP));
      for (int p = 0; p < int'(NP); p++) begin
        check(v[p] == v0 + 64'(rd), $sformatf(
              "round %0d: port %0d read %016h, expected %016h", rd, p, v[p], v0 + 64'(rd)));
        w[p] = mk_word_write(p, 4, a, v[p] + 1, 1'b1);
        env.send(w[p]);
      end
      for (int p = 0; p < int'(NP); p++) wait (w[p].closed);
      env.wait_cycles(1);
      n_ok = 0;
      for (int p = 0; p < int'(NP); p++) if (w[p].resp[0] == 2'b01) n_ok++;
      check(n_ok == 1, $sformatf(
            "round %0d: %0d of %0d racing exclusive writes in the window succeeded", rd, n_ok, NP));
    end
    expect_word(0, a, v0 + 64'(ROUNDS), "after the contention rounds");
  endtask

  task change(int unsigned n, string what);
    bit err;
    bit ok;
    mctl.sp_change(n, cmd_wait, err, ok);
    check(!err, $sformatf("%s: SP_WAYS = %0d answered PSLVERR", what, n));
    check(ok, $sformatf("%s: SP_STATUS never showed %0d ways, not busy", what, n));
    if (err || !ok) return;
    wait_irq(64, ok);
    check(ok, $sformatf("%s: no maintenance interrupt", what));
    irq_ack(what);
  endtask

  virtual task body();
    int n_done;
    ap_lo = env.model.sp_base;
    set_dram(40, 1'b0, 100);
    irq_setup();
    change(k, "open the window");
    if (n_fails != 0) return;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_cases(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    for (int p = 0; p < int'(NP); p++) cross_cases(p, (p + 1) % int'(NP));
    env.wait_idle();
    // a word in the second way slot of the window
    contention(ap_lo + 40'(way_bytes) + 40'hC08);
    env.wait_idle();
    change(0, "close the window");
    $display("excl_window: %0d ways, %0d exclusive writes succeeded, %0d failed (model)", k,
             env.model.n_excl_ok, env.model.n_excl_fail);
  endtask
endclass
