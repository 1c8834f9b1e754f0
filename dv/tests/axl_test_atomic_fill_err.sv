// -----------------------------------------------------------------------------------------------
// axl_test_atomic_fill_err -- atomics whose refill fails downstream are answered, not performed.
// Function : the DRAM models answer reads of chosen never-touched lines with SLVERR or DECERR;
//            the reference model is told the same ranges. Per port, in its own range, one
//            atomic of every type and operation (AtomicStore and AtomicLoad with the eight
//            operations, both endiannesses, the four sizes in turn; AtomicSwap; AtomicCompare
//            matching the memory value or not) on an error line, each followed by a read of the
//            line and by an atomic of a good line with the same ID; then every port sends
//            atomics to one shared error line at once. Checks: BRESP and every R beat's RRESP of
//            each atomic equal the refill's error (from the model and from the injected range),
//            the R data of every one with a return value is zero (Atomic unit chapter), the
//            atomics of good lines answer OKAY with the model's original value, no write
//            reaches an error line in memory, each error line is fetched at most twice per
//            atomic sent to it (no refetch loop), and every access completes (watchdog).
// Latency  : DRAM model latency 30 cycles.
// Handshake: one atomic at a time per port in the first phase; add_error() on every DRAM model,
//            add_dram_error() on the model.
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_fill_err extends axl_test_atomic_base;
  bit [39:0]   base = 40'h00_0600_0000;
  bit [39:0]   shared_line;
  bit [39:0]   err_lines[$];
  int unsigned sent_to[bit [33:0]];

  function new(axl_env e);
    super.new("atomic_fill_err", e);
    max_cycles = 400000;
  endfunction

  // The error line of case k of port p: one line a 4 KiB page, so no stream forms
  function bit [39:0] err_line(int p, int k);
    return base + 40'(p) * 40'h10_0000 + 40'(k) * 40'h1000 + 40'h140;
  endfunction

  function bit [1:0] err_of(int k);
    return (k % 2 == 0) ? 2'b10 : 2'b11;
  endfunction

  function void add_err(bit [39:0] line, bit [1:0] resp);
    foreach (env.dram[m]) env.dram[m].add_error(line, line + 63, resp, 1'b1, 1'b0);
    env.model.add_dram_error(line, line + 63, resp);
    err_lines.push_back(line);
  endfunction

  // Every response of atomic t equals resp (the refill's error)
  function void check_err(axl_axi_txn t, bit [1:0] resp, string what);
    bit [1:0] exp_m;
    exp_m = env.model.write_resp(t, PBYTES);
    check(exp_m == resp, $sformatf("%s: model expects %0d, injected %0d", what, exp_m, resp));
    check(t.resp.size() == 1 && t.resp[0] == resp, $sformatf(
          "%s: BRESP %0d, expected %0d", what, t.resp[0], resp));
    if (env.model.atomic_has_rdata(t)) begin
      check(t.atomic_rdata_resp == resp, $sformatf(
            "%s: RRESP %0d, expected %0d", what, t.atomic_rdata_resp, resp));
      // the R data of an atomic answered with its refill's error is zero (Atomic unit chapter)
      check(t.atomic_rdata.size() > 0, $sformatf("%s: no R data", what));
      foreach (t.atomic_rdata[b]) begin
        check(t.atomic_rdata[b] == '0, $sformatf(
              "%s: R data %032h on beat %0d, expected zero", what, t.atomic_rdata[b], b));
      end
    end
  endfunction

  // Atomic of kind atop, 2**size bytes, at a lane of line
  function axl_axi_txn mk_case(int p, int id, bit [39:0] line, int size, bit [5:0] atop, bit match);
    bit [39:0] addr;
    bit [63:0] opd;
    bit [63:0] cmp;
    int        n;
    int        total;
    n = 1 << size;
    total = (atop == ATOP_CMP) ? 2 * n : n;
    addr = line + 40'($urandom_range(63, 0) & ~(total - 1));
    opd = corner($urandom_range(8, 0), n, 1'b0);
    // the line reads as the memory pattern nowhere (its refill fails): a matching compare value
    // is the DRAM model's bytes, which the cache never sees
    cmp = '0;
    for (int i = 0; i < n; i++) cmp[8*i+:8] = env.dram[0].peek(addr + 40'(i));
    if (!match) cmp ^= 64'd1;
    if (atop == ATOP_CMP) return mk_atomic(p, id, addr, size, atop, opd, cmp);
    return mk_atomic(p, id, addr, size, atop, opd);
  endfunction

  // One case: an atomic on error line k, a read of the line and an atomic of a good line, all
  // with one ID
  task one_case(int p, int k, int size, bit [5:0] atop, bit match);
    axl_axi_txn t;
    axl_axi_txn r;
    axl_axi_txn g;
    bit [39:0]  line;
    bit [39:0]  good;
    bit [63:0]  cur;
    bit [63:0]  got;
    string      what;
    int         id;
    id = k % 8;
    line = err_line(p, k);
    good = line + 40'h800;
    what = $sformatf("port %0d %s size %0d on error line %010h", p, atop_name(atop), 1 << size,
                     line);
    t = mk_case(p, id, line, size, atop, match);
    sent_to[line[39:6]] = 1;
    send_wait(t);
    check_err(t, err_of(k), what);
    // a later read of the line with the same ID is answered (with the refill error)
    r = mk_line(1'b0, p, id, line);
    send_wait(r);
    foreach (r.resp[b]) begin
      check(r.resp[b] == err_of(k), $sformatf(
            "%s: later read beat %0d RRESP %0d, expected %0d", what, b, r.resp[b], err_of(k)));
    end
    // an atomic of a good line with the same ID is performed
    cur = model_value(good, 1 << size);
    g = mk_atomic(p, id, good, size, atop_of(2, 0, 1'b0), 64'd1);
    send_wait(g);
    check(g.resp.size() == 1 && g.resp[0] == 2'b00, $sformatf(
          "%s: atomic of good line %010h BRESP %0d", what, good, g.resp[0]));
    got = orig_of(g);
    check(got == cur, $sformatf("%s: good line returned %016h, expected %016h", what, got, cur));
  endtask

  task port_seq(int p);
    int k;
    k = 0;
    for (int typ = 1; typ <= 2; typ++) begin
      for (int op = 0; op < 8; op++) begin
        for (int big = 0; big < 2; big++) begin
          one_case(p, k, (op + big) % 4, atop_of(typ, op, big[0]), 1'b0);
          k++;
        end
      end
    end
    for (int size = 0; size < 4; size++) begin
      one_case(p, k, size, ATOP_SWAP, 1'b0);
      k++;
      one_case(p, k, size, ATOP_CMP, 1'b1);
      k++;
      one_case(p, k, size, ATOP_CMP, 1'b0);
      k++;
    end
    $display("atomic_fill_err: port %0d ran %0d cases", p, k);
  endtask

  // Several atomics of every port at once on one error line: all wait for one failing refill
  task shared_phase();
    axl_axi_txn q[$];
    axl_axi_txn t;
    for (int p = 0; p < int'(NP); p++) begin
      for (int j = 0; j < 3; j++) begin
        case (j)
          0: t = mk_atomic(p, 16 + j, shared_line + 40'(8 * p), 3, atop_of(2, 0, 1'b0), 64'd5);
          1: t = mk_atomic(p, 16 + j, shared_line + 40'(32 + 4 * p), 2, ATOP_SWAP, 64'd7);
          default: t = mk_atomic(p, 16 + j, shared_line + 40'(16 + 8 * p), 3, atop_of(1, 3, 1'b0),
                                 64'hF0);
        endcase
        q.push_back(t);
        sent_to[shared_line[39:6]] += 1;
        env.send(t);
      end
    end
    foreach (q[i]) begin
      wait (q[i].closed);
    end
    env.wait_cycles(1);
    foreach (q[i]) begin
      check_err(q[i], 2'b10, $sformatf("shared error line atomic %0d", i));
    end
  endtask

  virtual task body();
    int          n_done;
    int unsigned n_ar;
    bit [33:0]   l;
    set_dram(30, 1'b0, 100);
    for (int p = 0; p < int'(NP); p++) begin
      for (int k = 0; k < 44; k++) add_err(err_line(p, k), err_of(k));
    end
    shared_line = base + 40'h0F0_0000;
    add_err(shared_line, 2'b10);
    sent_to[shared_line[39:6]] = 0;
    foreach (env.dram[m]) env.dram[m].clear_counters();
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
    shared_phase();
    foreach (err_lines[i]) begin
      l = err_lines[i][39:6];
      n_ar = 0;
      foreach (env.dram[m]) begin
        if (env.dram[m].ar_per_line.exists(l)) n_ar += env.dram[m].ar_per_line[l];
        check(!env.dram[m].aw_per_line.exists(l), $sformatf(
              "error line %010h written to memory", err_lines[i]));
      end
      if (sent_to.exists(l)) begin
        // one read of the line beside each atomic in the first phase
        check(n_ar <= 2 * sent_to[l] + 1, $sformatf(
              "error line %010h fetched %0d times for %0d atomics", err_lines[i], n_ar, sent_to[l]
              ));
      end
    end
    $display("atomic_fill_err: %0d error lines, %0d test checks", err_lines.size(), n_checks);
  endtask
endclass
