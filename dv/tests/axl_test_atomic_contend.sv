// -----------------------------------------------------------------------------------------------
// axl_test_atomic_contend -- every port running atomics on one address and one line at once.
// Function : phase 1: every port sends AtomicLoad-ADDs of distinct operands to one 8-byte
//            address of a never-touched line, several IDs, as fast as the port takes them,
//            with plain reads of the address among them; the returned originals must form one
//            chain from the initial value (each the previous one plus that atomic's operand:
//            init plus a permutation of prefix sums), each port's atomics in the order the
//            port accepted them, and the value read at the end is the sum. Phase 2: on one
//            resident line, each port adds to its own 4-byte counter with AtomicLoad (its
//            returns exact: the port's own earlier sum) while every port sends AtomicStore-ADDs
//            of one to a shared 8-byte counter of the same line; the shared counter must end
//            at its count. Phase 3: each port increments a shared counter with AtomicLoad-ADD 0
//            followed by AtomicCompare (old, old + 1) until it has 16 successes; every value
//            won must be distinct and the counter ends at the number of successes.
// Latency  : DRAM model latency 40 cycles; R and B backpressure in phase 1.
// Handshake: checks by the test and by the scoreboards; read-back at the end.
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_contend extends axl_test_atomic_base;
  localparam int unsigned N1 = 24;  // phase 1 atomics per port
  localparam int unsigned N2 = 16;  // phase 2 atomics per port and kind
  localparam int unsigned N3 = 16;  // phase 3 successes per port

  axl_axi_txn ph1[$];
  bit [63:0]  won[$];
  int unsigned n_cas_fail;

  function new(axl_env e);
    super.new("atomic_contend", e);
    max_cycles = 300000;
    n_cas_fail = 0;
  endfunction

  task phase1_port(int p, bit [39:0] a);
    axl_axi_txn t;
    for (int i = 0; i < int'(N1); i++) begin
      // distinct operands: port in the upper bits, a count below
      t = mk_atomic(p, i % 4, a, 3, atop_of(2, 0, 0), (64'(p + 1) << 20) + 64'(i + 1));
      ph1.push_back(t);
      env.send_throttled(t, 16);
      if (i % 6 == 5) env.send_throttled(mk(1'b0, p, 20, a, 0, 3, AXL_BURST_INCR), 16);
    end
  endtask

  task phase1(bit [39:0] a);
    int        n_done;
    bit [63:0] v;
    bit [63:0] got;
    bit        used[$];
    bit        found;
    int        pos[$];
    int        last_pos[int];
    axl_axi_txn r;
    bit [63:0] opd;
    bit [63:0] swp;
    bit [39:0] oa;
    int        n;
    v = model_value(a, 8);
    set_backpressure(70, 70, 10);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          phase1_port(pp, a);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    set_backpressure(100, 100, 0);
    // one chain from the initial value
    foreach (ph1[i]) begin
      used.push_back(1'b0);
      pos.push_back(-1);
    end
    for (int step = 0; step < ph1.size(); step++) begin
      found = 1'b0;
      foreach (ph1[i]) begin
        if (!used[i] && orig_of(ph1[i]) == v) begin
          used[i] = 1'b1;
          pos[i] = step;
          env.model.atomic_operands(ph1[i], PBYTES, oa, n, opd, swp);
          v = v + opd;
          found = 1'b1;
          break;
        end
      end
      check(found, $sformatf("phase 1: no atomic returned %016h (step %0d of the chain)", v, step));
      if (!found) break;
    end
    // each port's atomics in the order the port accepted them (ascending AW handshake)
    foreach (ph1[i]) begin
      foreach (ph1[j]) begin
        if (ph1[i].port == ph1[j].port && ph1[i].t_addr < ph1[j].t_addr && pos[i] >= 0 &&
            pos[j] >= 0) begin
          check(pos[i] < pos[j], $sformatf(
                "phase 1: port %0d atomics performed out of acceptance order", ph1[i].port));
        end
      end
    end
    r = mk(1'b0, 0, 21, a, 0, 3, AXL_BURST_INCR);
    send_wait(r);
    got = read_value(r, a, 8);
    check(got == v, $sformatf("phase 1: final value %016h, expected the sum %016h", got, v));
    $display("atomic_contend: phase 1: %0d atomics in one chain, final %016h", ph1.size(), got);
  endtask

  task phase2_port(int p, bit [39:0] line, output bit [63:0] own_sum);
    axl_axi_txn t;
    axl_axi_txn own[$];
    bit [63:0]  opds[$];
    bit [39:0]  a;
    bit [63:0]  v;
    bit [63:0]  opd;
    a = line + 40'(4 * p);
    v = model_value(a, 4);
    for (int i = 0; i < int'(N2); i++) begin
      opd = 64'($urandom_range(1000, 1));
      t = mk_atomic(p, i % 3, a, 2, atop_of(2, 0, 0), opd);
      own.push_back(t);
      opds.push_back(opd);
      env.send_throttled(t, 16);
      env.send_throttled(mk_atomic(p, 8 + i % 2, line + 32, 3, atop_of(1, 0, 0), 64'd1), 16);
    end
    env.wait_port_idle(p);
    foreach (own[i]) begin
      // one port's atomics to one line are performed in the order it accepted them
      check(orig_of(own[i]) == (v & 64'hFFFF_FFFF), $sformatf(
            "phase 2: port %0d counter returned %08h, expected %08h", p, orig_of(own[i]), v));
      v = v + opds[i];
    end
    own_sum = v & 64'hFFFF_FFFF;
  endtask

  task phase2(bit [39:0] line);
    int         n_done;
    bit [63:0]  shared0;
    bit [63:0]  sums[NP];
    axl_axi_txn r;
    send_wait(mk_line(1'b1, 0, 0, line));
    shared0 = model_value(line + 32, 8);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          phase2_port(pp, line, sums[pp]);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    r = mk_line(1'b0, 0, 22, line);
    send_wait(r);
    for (int p = 0; p < int'(NP); p++) begin
      check(read_value_line(r, line + 40'(4 * p), 4) == sums[p], $sformatf(
            "phase 2: port %0d counter %08h, expected %08h",
            p,
            read_value_line(
              r, line + 40'(4 * p), 4
            ),
            sums[p]
            ));
    end
    check(read_value_line(r, line + 32, 8) == shared0 + 64'(NP * N2), $sformatf(
          "phase 2: shared counter %016h, expected %016h",
          read_value_line(
            r, line + 32, 8
          ),
          shared0 + 64'(NP * N2)
          ));
  endtask

  // n bytes at addr from a whole-line read
  function bit [63:0] read_value_line(axl_axi_txn r, bit [39:0] addr, int n);
    bit [63:0] v;
    int        off;
    v = '0;
    for (int i = 0; i < n; i++) begin
      off = int'(addr[5:0]) + i;
      v[8*i+:8] = r.data[off/PBYTES][8*(off%PBYTES)+:8];
    end
    return v;
  endfunction

  task phase3_port(int p, bit [39:0] a);
    axl_axi_txn t;
    bit [63:0]  old;
    int         wins;
    int         tries;
    wins = 0;
    tries = 0;
    while (wins < int'(N3) && tries < 40 * int'(N3)) begin
      t = mk_atomic(p, 1, a, 3, atop_of(2, 0, 0), 64'd0);
      send_wait(t);
      old = orig_of(t);
      t = mk_atomic(p, 1, a, 3, ATOP_CMP, old + 64'd1, old);
      send_wait(t);
      tries++;
      if (orig_of(t) == old) begin
        wins++;
        won.push_back(old);
      end else begin
        n_cas_fail++;
      end
    end
    check(wins == int'(N3), $sformatf(
          "phase 3: port %0d won %0d of %0d in %0d tries", p, wins, N3, tries));
  endtask

  task phase3(bit [39:0] a);
    int         n_done;
    bit [63:0]  v0;
    axl_axi_txn r;
    v0 = model_value(a, 8);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          phase3_port(pp, a);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    won.sort();
    foreach (won[i]) begin
      check(won[i] == v0 + 64'(i), $sformatf(
            "phase 3: value won %0d is %016h, expected %016h (lost or doubled update)",
            i,
            won[i],
            v0 + 64'(i)
            ));
    end
    r = mk(1'b0, 0, 23, a, 0, 3, AXL_BURST_INCR);
    send_wait(r);
    check(read_value(r, a, 8) == v0 + 64'(won.size()), $sformatf(
          "phase 3: counter %016h, expected %016h", read_value(r, a, 8), v0 + 64'(won.size())));
    $display("atomic_contend: phase 3: %0d successful compares, %0d failed", won.size(),
             n_cas_fail);
  endtask

  virtual task body();
    set_dram(40, 1'b0, 100);
    phase1(40'h00_0700_0010);
    phase2(40'h00_0700_1000);
    phase3(40'h00_0700_2008);
  endtask
endclass
