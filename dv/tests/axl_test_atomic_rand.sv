// -----------------------------------------------------------------------------------------------
// axl_test_atomic_rand -- random atomics mixed with random reads and writes from every port.
// Function : every port sends random legal traffic (INCR and WRAP, narrow, unaligned, partial
//            strobes, random attributes) and random legal atomics of every type, operation,
//            size, endianness and Compare half (corner and random operands; Compare values
//            either the value the model holds at send time or another one), 70% into its own
//            range and 30% into 64 lines shared by all ports, so that atomics race with
//            atomics, reads and writes of other ports on the same bytes. R and B backpressure,
//            AW/W/AR gaps, DRAM reordering and backpressure. The scoreboards check every
//            response, every returned original against the legal values and every read.
// Latency  : DRAM model latency 60 cycles, reordering on.
// Handshake: at most 12 transactions open per port; read-back at the end.
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_rand extends axl_test_atomic_base;
  localparam int unsigned N_TXN = 400;  // per port
  localparam int unsigned ATOMIC_PCT = 35;
  localparam int unsigned SHARED_PCT = 30;
  localparam bit [39:0] SHARED_BASE = 40'h00_0280_0000;
  localparam bit [39:0] SHARED_SIZE = 40'h1000;
  localparam bit [39:0] PRIV_BASE = 40'h00_0380_0000;
  localparam bit [39:0] PRIV_SIZE = 40'h4000;

  int unsigned n_at_sent;

  function new(axl_env e);
    super.new("atomic_rand", e);
    max_cycles = 400000;
    n_at_sent = 0;
  endfunction

  // A random legal atomic inside [lo, hi)
  function axl_axi_txn rand_atomic(int p, bit [39:0] lo, bit [39:0] hi);
    int        typ;
    int        size;
    int        n;
    int        total;
    bit        big;
    bit [5:0]  atop;
    bit [39:0] cont;
    bit [39:0] addr;
    bit [63:0] opd;
    bit [63:0] cmp;
    typ = $urandom_range(3, 0);
    size = $urandom_range(3, 0);
    n = 1 << size;
    total = (typ == 3) ? 2 * n : n;
    big = $urandom_range(1, 0);
    case (typ)
      0: atop = atop_of(1, $urandom_range(7, 0), big);
      1: atop = atop_of(2, $urandom_range(7, 0), big);
      2: atop = ATOP_SWAP;
      default: atop = ATOP_CMP;
    endcase
    if (typ >= 2) big = 1'b0;
    cont = (lo + ({$urandom, $urandom} % (hi - lo))) & ~40'(total - 1);
    addr = (typ == 3 && $urandom_range(1, 0)) ? cont + 40'(n) : cont;
    opd = corner($urandom_range(9, 0), n, big);
    if (typ == 3 && $urandom_range(1, 0)) begin
      cmp = '0;
      for (int i = 0; i < n; i++) cmp[8*i+:8] = env.model.final_value(addr + 40'(i), env.cycle());
    end else begin
      cmp = corner($urandom_range(9, 0), n, 1'b0);
    end
    return mk_atomic(p, $urandom_range(id_range - 1, 0), addr, size, atop, opd, cmp);
  endfunction

  task port_traffic(int p);
    bit [39:0]  lo;
    bit [39:0]  hi;
    axl_axi_txn t;
    for (int i = 0; i < int'(N_TXN); i++) begin
      if ($urandom_range(99, 0) < SHARED_PCT) begin
        lo = SHARED_BASE;
        hi = SHARED_BASE + SHARED_SIZE;
      end else begin
        lo = PRIV_BASE + 40'(p) * 40'h1_0000;
        hi = lo + PRIV_SIZE;
      end
      if ($urandom_range(99, 0) < ATOMIC_PCT) begin
        t = rand_atomic(p, lo, hi);
        n_at_sent++;
      end else begin
        t = rand_txn(p, lo, hi);
      end
      env.send_throttled(t, 12);
    end
  endtask

  virtual task body();
    int n_done;
    set_backpressure(80, 80, 10);
    set_dram(60, 1'b1, 80);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_traffic(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    $display("atomic_rand: %0d atomics sent, %0d entered, %0d AtomicStores with any result",
             n_at_sent, env.model.n_atomics, env.model.n_wild);
    check(env.model.n_atomics > 0, "no atomic was performed");
  endtask
endclass
