// -----------------------------------------------------------------------------------------------
// axl_test_err_fixed -- FIXED bursts are answered SLVERR and not performed.
// Function : every port writes known data into its range, then sends FIXED writes (1 to 8
//            beats, every size) over those bytes and FIXED reads, interleaved on the same IDs
//            with normal INCR reads and writes. Then, on several IDs, a read and a partial write
//            of a never-touched line (misses, answered after the memory latency) each followed
//            at once by a FIXED burst of the same ID and another length (answered by the front
//            end without memory access). Checks: BRESP SLVERR and every R beat SLVERR for FIXED,
//            OKAY for the others, same-ID ordering (an error response overtaking the miss of its
//            ID would be given to the miss by the monitor: wrong response code and beat count),
//            and the bytes a FIXED write addressed still hold the earlier data (read-back).
// Latency  : DRAM model latency 30 cycles.
// Handshake: checks by the scoreboards (the model answers FIXED with SLVERR, no write).
// -----------------------------------------------------------------------------------------------
class axl_test_err_fixed extends axl_test_base;
  function new(axl_env e);
    super.new("err_fixed", e);
    max_cycles = 60000;
  endfunction

  task port_seq(int p);
    bit [39:0]  base;
    bit [39:0]  a;
    axl_axi_txn t;
    int         size;
    base = 40'h00_0400_0000 + 40'(p) * 40'h1_0000;
    for (int i = 0; i < 8; i++) begin
      env.send_throttled(mk_line(1'b1, p, 0, base + 40'(i) * 64), 8);
    end
    env.wait_port_idle(p);
    for (int i = 0; i < 24; i++) begin
      size = $urandom_range(max_size, 0);
      a = base + 40'($urandom_range(7, 0)) * 64 + 40'($urandom_range(63, 0));
      a = a & ~40'((1 << size) - 1);
      t = mk(1'b1, p, i % 3, a, $urandom_range(7, 0), size, AXL_BURST_FIXED);
      env.send_throttled(t, 8);
      t = mk(1'b0, p, i % 3, a, $urandom_range(7, 0), size, AXL_BURST_FIXED);
      env.send_throttled(t, 8);
      env.send_throttled(mk_line(1'b0, p, i % 3, a), 8);
    end
    env.wait_port_idle(p);
    // Same-ID ordering: a slow miss, then a fast error response on the same ID
    for (int i = 0; i < 8; i++) begin
      a = base + 40'h8000 + 40'(i) * 64;
      env.send_throttled(mk_line(1'b0, p, 8 + i, a), 16);
      env.send_throttled(mk(1'b0, p, 8 + i, a, 1, max_size, AXL_BURST_FIXED), 16);
      a = base + 40'h9000 + 40'(i) * 64;
      env.send_throttled(mk(1'b1, p, 16 + i, a + 40'(8 * (i % 8)), 0, 3, AXL_BURST_INCR), 16);
      env.send_throttled(mk(1'b1, p, 16 + i, a, 1, max_size, AXL_BURST_FIXED), 16);
    end
    env.wait_port_idle(p);
  endtask

  virtual task body();
    int n_done;
    set_dram(30, 1'b0, 100);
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
  endtask
endclass
