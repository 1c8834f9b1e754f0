// -----------------------------------------------------------------------------------------------
// axl_test_excl_clear -- every kind of write to a reserved line clears the reservation.
// Function : the bank's slot table is cleared by any write to the line at S2 (architecture,
//            Exclusive accesses), whatever path the write takes in the bank. Port p reads a
//            fresh line exclusively (EXOKAY), port q = p + 1 then writes it one way, and p's
//            exclusive write of the line must fail (OKAY) and leave q's bytes: a partial write
//            that hits; a non-allocating write (AWCACHE allocate bits clear) to a line that is
//            not resident (an eviction buffer write-back); a whole-line write that allocates
//            without a refill; a partial write sent while the refill of the exclusive read is
//            outstanding (it meets the line's MSHR at S2 after the read); an AtomicStore to a
//            resident line; an AtomicLoad that must fetch its line first; a successful
//            exclusive write of q (q read the line exclusively after p). Control cases: a write
//            of q to the neighbouring line, and a read of q of the line, leave p's write to
//            succeed. The scoreboards check every response and the model's exclusive rules;
//            the test checks each outcome and the bytes read back.
// Latency  : DRAM model latency 100 cycles (the MSHR case needs the refill to be slow).
// Handshake: every step completes before the next; ports in turn; read-back at the end.
// -----------------------------------------------------------------------------------------------
class axl_test_excl_clear extends axl_test_atomic_base;
  localparam bit [39:0] BASE = 40'h00_0C00_0000;
  localparam bit [3:0] CACHE_NOALLOC = 4'b0010;  // modifiable, no read or write allocate

  int unsigned n_cases;

  function new(axl_env e);
    super.new("excl_clear", e);
    max_cycles = 300000;
    n_cases = 0;
  endfunction

  // Exclusive read of 8 bytes at a, with AxCACHE cache; checks EXOKAY
  task ldx(int p, int id, bit [39:0] a, bit [3:0] cache, output bit [63:0] v);
    axl_axi_txn t;
    t = mk_excl(1'b0, p, id, a, 3);
    t.cache = cache;
    send_wait(t);
    v = read_value(t, a, 8);
    check(t.resp.size() == 1 && t.resp[0] == 2'b01, $sformatf(
          "port %0d: exclusive read of %010h answered %0d, expected EXOKAY", p, a, t.resp[0]));
  endtask

  // Exclusive write of v (8 bytes at a); checks the outcome and what a read then returns
  task stx_expect(int p, int id, bit [39:0] a, bit [63:0] v, bit exp_ok, string what);
    axl_axi_txn t;
    axl_axi_txn r;
    bit         ok;
    bit [63:0]  old_v;
    r = mk(1'b0, p, 30, a, 0, 3, AXL_BURST_INCR);
    send_wait(r);
    old_v = read_value(r, a, 8);
    t = mk_value_write(p, id, a, 3, v, 1'b1);
    send_wait(t);
    ok = (t.resp.size() == 1 && t.resp[0] == 2'b01);
    check(ok == exp_ok, $sformatf(
          "port %0d: %s: exclusive write %s, expected %s",
          p,
          what,
          ok ? "succeeded" : "failed",
          exp_ok ? "success" : "failure"
          ));
    r = mk(1'b0, p, 30, a, 0, 3, AXL_BURST_INCR);
    send_wait(r);
    check(read_value(r, a, 8) == (exp_ok ? v : old_v), $sformatf(
          "port %0d: %s: line reads %016h after the exclusive write", p, what, read_value(r, a, 8)
          ));
    n_cases++;
  endtask

  // 8-byte plain write of q at a with AxCACHE cache
  function axl_axi_txn wr8(int q, bit [39:0] a, bit [3:0] cache);
    axl_axi_txn t;
    t = mk(1'b1, q, 7, a, 0, 3, AXL_BURST_INCR);
    t.cache = cache;
    return t;
  endfunction

  task port_cases(int p, int q);
    bit [39:0]  b;
    bit [39:0]  a;
    bit [63:0]  v;
    bit [63:0]  w;
    axl_axi_txn t;
    axl_axi_txn rd;
    b = BASE + 40'(p) * 40'h1_0000;
    // partial write of q that hits the resident line
    a = b + 40'h000;
    ldx(p, 1, a, 4'b1111, v);
    send_wait(wr8(q, a + 16, 4'b1111));
    stx_expect(p, 1, a, v + 1, 1'b0, "partial write hit");
    // non-allocating write of q to a line that is not resident: eviction buffer write-back
    a = b + 40'h100;
    ldx(p, 1, a, CACHE_NOALLOC, v);
    send_wait(wr8(q, a + 24, CACHE_NOALLOC));
    stx_expect(p, 1, a, v + 1, 1'b0, "non-allocating write-back");
    // whole-line write of q to a line that is not resident: allocated without a refill
    a = b + 40'h200;
    ldx(p, 1, a, CACHE_NOALLOC, v);
    send_wait(mk_line(1'b1, q, 7, a));
    stx_expect(p, 1, a, v + 1, 1'b0, "whole-line write allocated without a refill");
    // partial write of q while the refill of the exclusive read is outstanding
    a = b + 40'h300;
    rd = mk_excl(1'b0, p, 1, a, 3);
    env.send(rd);
    while (rd.t_addr == 0) env.wait_cycles(1);
    env.wait_cycles(20);
    check(!rd.closed, $sformatf("port %0d: the exclusive read completed before its refill", p));
    t = wr8(q, a + 40, 4'b1111);
    env.send(t);
    wait (rd.closed && t.closed);
    env.wait_cycles(1);
    check(rd.resp.size() == 1 && rd.resp[0] == 2'b01, $sformatf(
          "port %0d: exclusive read of %010h answered %0d, expected EXOKAY", p, a, rd.resp[0]));
    v = read_value(rd, a, 8);
    stx_expect(p, 1, a, v + 1, 1'b0, "write during the refill of the exclusive read");
    // AtomicStore of q on the resident line
    a = b + 40'h400;
    ldx(p, 1, a, 4'b1111, v);
    send_wait(mk_atomic(q, 8, a + 8, 3, atop_of(1, 0, 0), 64'd3));
    stx_expect(p, 1, a, v + 1, 1'b0, "AtomicStore");
    // AtomicLoad of q on a line that is not resident (fetched first, then performed)
    a = b + 40'h500;
    ldx(p, 1, a, CACHE_NOALLOC, v);
    send_wait(mk_atomic(q, 8, a + 32, 2, atop_of(2, 3, 0), 64'h10));
    stx_expect(p, 1, a, v + 1, 1'b0, "AtomicLoad that fetches its line");
    // successful exclusive write of q
    a = b + 40'h600;
    ldx(p, 1, a, 4'b1111, v);
    ldx(q, 2, a, 4'b1111, w);
    t = mk_value_write(q, 2, a, 3, w + 5, 1'b1);
    send_wait(t);
    check(t.resp[0] == 2'b01, $sformatf("port %0d: exclusive write answered %0d", q, t.resp[0]));
    stx_expect(p, 1, a, v + 1, 1'b0, "exclusive write of another port");
    // control: q writes the neighbouring line, then reads the line
    a = b + 40'h700;
    ldx(p, 1, a, 4'b1111, v);
    send_wait(wr8(q, a + 64, 4'b1111));
    send_wait(mk(1'b0, q, 9, a, 0, 3, AXL_BURST_INCR));
    stx_expect(p, 1, a, v + 1, 1'b1, "write of the next line and a read of the line");
  endtask

  virtual task body();
    set_dram(100, 1'b0, 100);
    for (int p = 0; p < int'(NP); p++) port_cases(p, (p + 1) % int'(NP));
    $display("excl_clear: %0d cases, %0d exclusive writes succeeded, %0d failed (model)", n_cases,
             env.model.n_excl_ok, env.model.n_excl_fail);
  endtask
endclass
