// -----------------------------------------------------------------------------------------------
// axl_test_atomic_directed -- every atomic type, operation, size and endianness, hits and
// misses, on every port.
// Function : per port, in its own range, one fresh line per case: AtomicStore and AtomicLoad
//            with each of the eight operations, both endiannesses and the four sizes; AtomicSwap
//            of each size; AtomicCompare of each value size (16 bytes of data: two transfers on
//            a 64-bit port), matching and not, AWADDR in the lower and the upper half. Even cases
//            miss (never-touched line), odd ones hit (line written first); the operand sits at
//            a random word and aligned lane; memory and operand values are corner numbers
//            (zero, one, all ones, sign boundaries, a pattern, random). The test knows the value
//            before each atomic (model, nothing in flight) and checks the returned original and
//            the value read back after it against the model's ALU; the scoreboard checks every
//            response, return and read as well. The ports run in parallel.
// Latency  : DRAM model latency 40 cycles.
// Handshake: one atomic at a time per port; read-back at the end.
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_directed extends axl_test_atomic_base;
  function new(axl_env e);
    super.new("atomic_directed", e);
    max_cycles = 400000;
  endfunction

  // One case: line la_addr, operand of 2**size bytes, atop; hit: line written first
  task one_case(int p, int k, bit [39:0] line, int size, bit [5:0] atop, bit hit, bit upper,
                bit match);
    axl_axi_txn t;
    axl_axi_txn r;
    bit [39:0]  addr;
    bit [39:0]  cont;
    bit [7:0]   by[$];
    bit [63:0]  cur;
    bit [63:0]  opd;
    bit [63:0]  cmp;
    bit [63:0]  exp_new;
    bit [63:0]  got;
    bit         wr;
    bit         big;
    int         n;
    int         total;
    n = 1 << size;
    total = (atop == ATOP_CMP) ? 2 * n : n;
    big = (atop[5:4] != 2'b11) && atop[3];
    cont = line + 40'($urandom_range(63, 0) & ~(total - 1));
    addr = (atop == ATOP_CMP && upper) ? cont + 40'(n) : cont;
    if (hit) begin
      // the line resident and dirty, the operand bytes a corner number
      cur = corner($urandom_range(8, 0), n, big);
      for (int i = 0; i < AXL_LINE_BYTES; i++) begin
        if (i >= int'(addr[5:0]) && i < int'(addr[5:0]) + n) begin
          by.push_back(cur[8*(i-int'(addr[5:0]))+:8]);
        end else begin
          by.push_back(8'($urandom));
        end
      end
      t = axl_axi_seq_lib::make_write(p, 6'(k % 8), line, 8'(AXL_LINE_BYTES / PBYTES - 1),
                                      3'(max_size), AXL_BURST_INCR, by, PDW);
      send_wait(t);
    end
    cur = model_value(addr, n);
    opd = corner($urandom_range(8, 0), n, big);
    cmp = match ? cur : (cur ^ (64'd1 << $urandom_range(8 * n - 1, 0)));
    if (atop == ATOP_CMP) t = mk_atomic(p, k % 8, addr, size, atop, opd, cmp);
    else t = mk_atomic(p, k % 8, addr, size, atop, opd);
    send_wait(t);
    exp_new = axl_ref_model::atomic_alu(atop, n, cur, (atop == ATOP_CMP) ? cmp : opd, opd, wr);
    check(t.resp.size() == 1 && t.resp[0] == 2'b00, $sformatf(
          "%s size %0d at %010h: BRESP %0d", atop_name(atop), n, addr, t.resp[0]));
    if (env.model.atomic_has_rdata(t)) begin
      got = orig_of(t);
      check(
        got == cur, $sformatf(
        "%s size %0d at %010h: returned %016h, expected %016h", atop_name(atop), n, addr, got, cur
        ));
    end
    // the value after the atomic (a one-beat read of the operand's container)
    r = mk(1'b0, p, 8 + k % 8, addr & ~40'(n - 1), 0, size, AXL_BURST_INCR);
    send_wait(r);
    got = read_value(r, addr, n);
    check(got == (wr ? exp_new : cur), $sformatf(
          "%s size %0d at %010h (mem %016h opd %016h cmp %016h): reads %016h, expected %016h",
          atop_name(
            atop
          ),
          n,
          addr,
          cur,
          opd,
          cmp,
          got,
          wr ? exp_new : cur
          ));
  endtask

  task port_seq(int p);
    bit [39:0] base;
    int        k;
    base = 40'h00_0500_0000 + 40'(p) * 40'h10_0000;
    k = 0;
    for (int typ = 1; typ <= 2; typ++) begin
      for (int big = 0; big < 2; big++) begin
        for (int op = 0; op < 8; op++) begin
          for (int size = 0; size < 4; size++) begin
            one_case(p, k, base + 40'(k) * 64, size, atop_of(typ, op, big[0]), k[0], 1'b0, 1'b0);
            k++;
          end
        end
      end
    end
    for (int size = 0; size < 4; size++) begin
      for (int h = 0; h < 2; h++) begin
        one_case(p, k, base + 40'(k) * 64, size, ATOP_SWAP, h[0], 1'b0, 1'b0);
        k++;
      end
    end
    for (int size = 0; size < 4; size++) begin
      for (int c = 0; c < 8; c++) begin
        // c[0]: hit, c[1]: upper half, c[2]: match
        one_case(p, k, base + 40'(k) * 64, size, ATOP_CMP, c[0], c[1], c[2]);
        k++;
      end
    end
    $display("atomic_directed: port %0d ran %0d cases", p, k);
  endtask

  virtual task body();
    int n_done;
    set_dram(40, 1'b0, 100);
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
    $display("atomic_directed: %0d atomics entered in the model, %0d test checks",
             env.model.n_atomics, n_checks);
  endtask
endclass
