// -----------------------------------------------------------------------------------------------
// axl_test_atomic_base -- shared helpers of the atomic and exclusive tests.
// Function : builders of legal atomics for the port width (AMBA AXI Protocol Specification,
//            section on atomic transactions: one transfer when the data fits the bus, else
//            full-width transfers, Compare WRAP when AWADDR is the upper half) and of exclusive
//            accesses; send-and-wait; the original value an atomic returned; the exact value the
//            reference model holds for n bytes once no write is in flight; the ALU of the model
//            for expected values; corner operands. Turns on the model's atomic and exclusive
//            behaviour (the specification's).
// Latency  : none.
// Handshake: tests derive from it and override body().
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_base extends axl_test_base;
  localparam bit [5:0] ATOP_SWAP = 6'b110000;
  localparam bit [5:0] ATOP_CMP = 6'b110001;

  function new(string test_name, axl_env e);
    super.new(test_name, e);
    env.model.atomics_enabled = 1'b1;
    env.model.excl_enabled = 1'b1;
  endfunction

  // AtomicStore (type 1) or AtomicLoad (type 2) operation op, big-endian when big
  static function bit [5:0] atop_of(int typ, int op, bit big);
    return {2'(typ), big, 3'(op)};
  endfunction

  // Legal atomic of a 2**size-byte value at addr (Compare: cmp at addr, op the swap value)
  function axl_axi_txn mk_atomic(int port, int id, bit [39:0] addr, int size, bit [5:0] atop,
                                 bit [63:0] op, bit [63:0] cmp = 0);
    axl_axi_txn t;
    t = axl_axi_seq_lib::make_atomic(port, 6'(id), addr, 3'(size), atop, op, cmp, PDW);
    return t;
  endfunction

  // Exclusive read or write of 2**size bytes at addr (one beat; len beats of the port width)
  function axl_axi_txn mk_excl(bit wr, int port, int id, bit [39:0] addr, int size, int len = 0);
    axl_axi_txn t;
    t = mk(wr, port, id, addr, len, size, AXL_BURST_INCR);
    t.lock = 1'b1;
    return t;
  endfunction

  // Exclusive or plain single-beat write of an n-byte number v at addr (n <= port width)
  function axl_axi_txn mk_value_write(int port, int id, bit [39:0] addr, int size, bit [63:0] v,
                                      bit lock);
    axl_axi_txn t;
    bit [7:0]   by[$];
    for (int i = 0; i < (1 << size); i++) by.push_back(v[8*i+:8]);
    t = axl_axi_seq_lib::make_write(port, 6'(id), addr, 8'd0, 3'(size), AXL_BURST_INCR, by, PDW);
    t.lock = lock;
    return t;
  endfunction

  // Send and wait for the completion; one more cycle lets the scoreboard enter it in the model
  task send_wait(axl_axi_txn t);
    env.send(t);
    wait (t.closed);
    env.wait_cycles(1);
  endtask

  // Original value an atomic returned (n bytes at its address, address order)
  function bit [63:0] orig_of(axl_axi_txn t);
    return env.model.atomic_rdata_value(t, PBYTES);
  endfunction

  // n-byte number a read returned at addr (read of one beat at addr)
  function bit [63:0] read_value(axl_axi_txn t, bit [39:0] addr, int n);
    bit [63:0] v;
    v = '0;
    for (int i = 0; i < n; i++) v[8*i+:8] = t.data[0][8*int'((addr+40'(i))%40'(PBYTES))+:8];
    return v;
  endfunction

  // Exact n bytes at addr in the model (no write in flight)
  function bit [63:0] model_value(bit [39:0] addr, int n);
    bit [63:0] v;
    v = '0;
    for (int i = 0; i < n; i++) v[8*i+:8] = env.model.final_value(addr + 40'(i), env.cycle());
    return v;
  endfunction

  // Corner number k of an n-byte operand, in address order for the given endianness
  function bit [63:0] corner(int k, int n, bit big);
    bit [63:0] top;
    bit [63:0] ones;
    bit [63:0] v;
    ones = (n == 8) ? '1 : ((64'd1 << (8 * n)) - 64'd1);
    top = 64'd1 << (8 * n - 1);
    case (k % 9)
      0: v = 0;
      1: v = 1;
      2: v = ones;
      3: v = top;
      4: v = top - 1;
      5: v = top + 1;
      6: v = ones - 1;
      7: v = 64'h0123_4567_89AB_CDEF & ones;
      default: v = {$urandom, $urandom} & ones;
    endcase
    return big ? axl_ref_model::byte_swap(v, n) : v;
  endfunction

  // Readable name of an AWATOP value
  static function string atop_name(bit [5:0] a);
    string ops[8] = '{"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
    if (a == ATOP_SWAP) return "Swap";
    if (a == ATOP_CMP) return "Compare";
    return $sformatf(
      "%s.%s%s", (a[5:4] == 2'b01) ? "Store" : "Load", ops[a[2:0]], a[3] ? ".BE" : ""
    );
  endfunction
endclass
