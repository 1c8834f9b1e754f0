// -----------------------------------------------------------------------------------------------
// axl_test_excl -- exclusive accesses: reservations, success and failure, contention.
// Function : per port on its own lines, in parallel: an exclusive write with no reservation
//            fails (OKAY, nothing written); exclusive read (EXOKAY) then write succeeds (EXOKAY,
//            written), and a second write without a new read fails; a plain write of another
//            ID of the port between read and write makes it fail; a 128-byte exclusive (wider
//            than a line) is a normal access with OKAY, and takes no reservation; eight
//            reservations, one refreshed, a ninth replaces the least recently used (its write
//            fails, the others succeed). Across ports: another port's plain write, or atomic, to
//            the line between read and write makes it fail; a write to another line does not.
//            Contention on one line: rounds in which every port reads the counter exclusively
//            and, once all reads are done, every port writes it plus one at once: exactly one
//            EXOKAY a round. Then load-exclusive/store-exclusive increment loops on every port
//            until each has 10 successes: the values won are distinct and consecutive (no lost
//            update) and the counter ends at their count. The scoreboards check every response
//            and read, and the model's exclusive rules.
// Latency  : DRAM model latency 40 cycles.
// Handshake: read-back at the end.
// -----------------------------------------------------------------------------------------------
class axl_test_excl extends axl_test_atomic_base;
  localparam int unsigned ROUNDS = 12;
  localparam int unsigned LOOP_WINS = 10;
  localparam bit [39:0] BASE = 40'h00_0900_0000;
  localparam bit [39:0] CNT_ADDR = 40'h00_09F0_0008;

  bit [63:0] won[$];

  function new(axl_env e);
    super.new("excl", e);
    max_cycles = 300000;
  endfunction

  // Read exclusively 8 bytes at a; returns the number read; checks EXOKAY
  task ldx(int p, int id, bit [39:0] a, output bit [63:0] v, input bit expect_ok = 1'b1);
    axl_axi_txn t;
    t = mk_excl(1'b0, p, id, a, 3);
    send_wait(t);
    v = read_value(t, a, 8);
    if (expect_ok) begin
      check(t.resp.size() == 1 && t.resp[0] == 2'b01, $sformatf(
            "port %0d ID %0d: exclusive read of %010h answered %0d, expected EXOKAY",
            p,
            id,
            a,
            t.resp[0]
            ));
    end
  endtask

  // Write exclusively 8 bytes at a; returns 1 on EXOKAY
  task stx(int p, int id, bit [39:0] a, bit [63:0] v, output bit ok);
    axl_axi_txn t;
    t = mk_value_write(p, id, a, 3, v, 1'b1);
    send_wait(t);
    ok = (t.resp.size() == 1 && t.resp[0] == 2'b01);
    check(t.resp.size() == 1 && (t.resp[0] == 2'b00 || t.resp[0] == 2'b01), $sformatf(
          "port %0d ID %0d: exclusive write of %010h answered %0d", p, id, a, t.resp[0]));
  endtask

  task expect_stx(int p, int id, bit [39:0] a, bit [63:0] v, bit exp_ok, string what);
    bit ok;
    stx(p, id, a, v, ok);
    check(ok == exp_ok, $sformatf(
          "port %0d: %s: exclusive write %s, expected %s",
          p,
          what,
          ok ? "succeeded" : "failed",
          exp_ok ? "success" : "failure"
          ));
  endtask

  // Directed cases of one port on its own lines
  task port_cases(int p);
    bit [39:0]  b;
    bit [63:0]  v;
    axl_axi_txn t;
    int         big_beats;
    b = BASE + 40'(p) * 40'h1_0000;
    // no reservation
    send_wait(mk_line(1'b1, p, 0, b));
    expect_stx(p, 3, b + 8, 64'h1111, 1'b0, "no reservation");
    // read, write: success; the same write again: failure
    ldx(p, 1, b + 64 + 16, v);
    expect_stx(p, 1, b + 64 + 16, v + 1, 1'b1, "read then write");
    expect_stx(p, 1, b + 64 + 16, v + 2, 1'b0, "second write without a new read");
    // a plain write of another ID of the port to the line in between
    ldx(p, 2, b + 128, v);
    send_wait(mk(1'b1, p, 5, b + 128 + 40, 0, 3, AXL_BURST_INCR));
    expect_stx(p, 2, b + 128, v + 1, 1'b0, "own plain write in between");
    // a plain write to another line in between does not break it
    ldx(p, 2, b + 192, v);
    send_wait(mk_line(1'b1, p, 5, b + 256));
    expect_stx(p, 2, b + 192, v + 1, 1'b1, "write of another line in between");
    // wider than a line: normal access with OKAY, no reservation
    big_beats = 128 / PBYTES;
    t = mk_excl(1'b0, p, 6, b + 512, max_size, big_beats - 1);
    send_wait(t);
    foreach (t.resp[i]) begin
      check(t.resp[i] == 2'b00, $sformatf(
            "port %0d: 128-byte exclusive read beat %0d: %0d", p, i, t.resp[i]));
    end
    expect_stx(p, 6, b + 512, 64'h2222, 1'b0, "after a 128-byte exclusive read");
    t = mk_excl(1'b1, p, 6, b + 640, max_size, big_beats - 1);
    send_wait(t);
    check(t.resp[0] == 2'b00, $sformatf("port %0d: 128-byte exclusive write: %0d", p, t.resp[0]));
    // eight reservations, the first refreshed, a ninth replaces the least recently used
    for (int i = 0; i < 8; i++) ldx(p, 8 + i, b + 1024 + 40'(64 * i), v);
    ldx(p, 8, b + 1024, v);
    ldx(p, 16, b + 1024 + 40'(64 * 8), v);
    expect_stx(p, 9, b + 1024 + 64, 64'h9, 1'b0, "least recently used reservation replaced");
    expect_stx(p, 8, b + 1024, 64'h8, 1'b1, "refreshed reservation");
    for (int i = 2; i < 9; i++) begin
      expect_stx(p, 8 + i, b + 1024 + 40'(64 * i), 64'(i), 1'b1, $sformatf("reservation %0d", i));
    end
  endtask

  // Another port's write between read and write (port p reads, port q writes)
  task cross_cases(int p, int q);
    bit [39:0] b;
    bit [63:0] v;
    b = BASE + 40'h8_0000 + 40'(p) * 40'h1000;
    ldx(p, 1, b, v);
    send_wait(mk(1'b1, q, 7, b + 32, 0, 2, AXL_BURST_INCR));
    expect_stx(p, 1, b, v + 1, 1'b0, $sformatf("plain write of port %0d in between", q));
    ldx(p, 1, b + 64, v);
    send_wait(mk_atomic(q, 7, b + 64 + 48, 2, atop_of(1, 0, 0), 64'd5));
    expect_stx(p, 1, b + 64, v + 1, 1'b0, $sformatf("atomic of port %0d in between", q));
    ldx(p, 1, b + 128, v);
    send_wait(mk_line(1'b1, q, 7, b + 192));
    expect_stx(p, 1, b + 128, v + 1, 1'b1, $sformatf("port %0d writes another line", q));
  endtask

  // Barrier rounds: all read, then all write at once; exactly one succeeds
  task contention_rounds();
    bit [63:0]  v[NP];
    axl_axi_txn w[NP];
    int         n_ok;
    int         n_done;
    bit [63:0]  v0;
    v0 = model_value(CNT_ADDR, 8);
    for (int r = 0; r < int'(ROUNDS); r++) begin
      n_done = 0;
      for (int p = 0; p < int'(NP); p++) begin
        automatic int pp = p;
        fork
          begin
            ldx(pp, 4, CNT_ADDR, v[pp]);
            n_done++;
          end
        join_none
      end
      wait (n_done == int'(NP));
      for (int p = 0; p < int'(NP); p++) begin
        check(v[p] == v0 + 64'(r), $sformatf(
              "round %0d: port %0d read %016h, expected %016h", r, p, v[p], v0 + 64'(r)));
        w[p] = mk_value_write(p, 4, CNT_ADDR, 3, v[p] + 1, 1'b1);
        env.send(w[p]);
      end
      for (int p = 0; p < int'(NP); p++) wait (w[p].closed);
      env.wait_cycles(1);  // the scoreboards enter the successful write
      n_ok = 0;
      for (int p = 0; p < int'(NP); p++) if (w[p].resp[0] == 2'b01) n_ok++;
      check(n_ok == 1, $sformatf(
            "round %0d: %0d of %0d racing exclusive writes succeeded", r, n_ok, NP));
    end
  endtask

  task loop_port(int p);
    bit [63:0] v;
    bit        ok;
    int        wins;
    int        tries;
    wins = 0;
    tries = 0;
    while (wins < int'(LOOP_WINS) && tries < 60 * int'(LOOP_WINS)) begin
      ldx(p, 4, CNT_ADDR, v);
      env.wait_cycles($urandom_range(6, 0));
      stx(p, 4, CNT_ADDR, v + 1, ok);
      tries++;
      if (ok) begin
        wins++;
        won.push_back(v);
      end
    end
    check(wins == int'(LOOP_WINS), $sformatf(
          "loops: port %0d won %0d of %0d in %0d tries", p, wins, LOOP_WINS, tries));
  endtask

  task loops();
    int         n_done;
    bit [63:0]  v0;
    axl_axi_txn r;
    env.wait_idle();
    v0 = model_value(CNT_ADDR, 8);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          loop_port(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    won.sort();
    foreach (won[i]) begin
      check(won[i] == v0 + 64'(i), $sformatf(
            "loops: value won %0d is %016h, expected %016h (lost or doubled update)",
            i,
            won[i],
            v0 + 64'(i)
            ));
    end
    r = mk(1'b0, 0, 9, CNT_ADDR, 0, 3, AXL_BURST_INCR);
    send_wait(r);
    check(read_value(r, CNT_ADDR, 8) == v0 + 64'(won.size()), $sformatf(
          "loops: counter %016h, expected %016h", read_value(r, CNT_ADDR, 8), v0 + 64'(won.size())
          ));
  endtask

  virtual task body();
    int n_done;
    set_dram(40, 1'b0, 100);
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
    // the counter line resident and known
    send_wait(mk_line(1'b1, 0, 0, CNT_ADDR));
    contention_rounds();
    loops();
    $display("excl: %0d exclusive writes succeeded, %0d failed (model)", env.model.n_excl_ok,
             env.model.n_excl_fail);
  endtask
endclass
