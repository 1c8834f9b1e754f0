// -----------------------------------------------------------------------------------------------
// axl_test_err_aperture -- DECERR in the scratchpad aperture while the window is empty.
// Function : with no scratchpad ways (reset state) the window is empty, so every access inside
//            the aperture [base, base + capacity) (base at its reset value) gets DECERR and
//            touches nothing. Every port reads and writes at the first and last bytes of the
//            aperture and at random offsets in it, and accesses the lines just below and just
//            above it, which are ordinary cached memory. Checks: DECERR on every beat and on
//            B inside, OKAY and correct data outside; no aperture write shows up anywhere
//            (read-back of the written lines).
// Latency  : DRAM model latency 30 cycles.
// Handshake: checks by the scoreboards (the model decodes the aperture and window).
// -----------------------------------------------------------------------------------------------
class axl_test_err_aperture extends axl_test_base;
  function new(axl_env e);
    super.new("err_aperture", e);
    max_cycles = 60000;
  endfunction

  task port_seq(int p);
    bit [39:0] lo;
    bit [39:0] hi;
    bit [39:0] a;
    lo = env.model.sp_base;
    hi = env.model.sp_base + 40'(DV_CAPACITY);
    // edges of the aperture
    env.send_throttled(mk_line(1'b1, p, 0, lo), 8);
    env.send_throttled(mk_line(1'b0, p, 0, lo), 8);
    env.send_throttled(mk_line(1'b1, p, 1, hi - 64), 8);
    env.send_throttled(mk_line(1'b0, p, 1, hi - 64), 8);
    // just outside: ordinary memory (one line per port to avoid races), one at a time
    env.send_throttled(mk_line(1'b0, p, 2, lo - 64 * (p + 1)), 8);
    env.wait_port_idle(p);
    env.send_throttled(mk_line(1'b1, p, 2, lo - 64 * (p + 1)), 8);
    env.wait_port_idle(p);
    env.send_throttled(mk_line(1'b0, p, 2, lo - 64 * (p + 1)), 8);
    env.send_throttled(mk_line(1'b1, p, 3, hi + 64 * p), 8);
    env.wait_port_idle(p);
    env.send_throttled(mk_line(1'b0, p, 3, hi + 64 * p), 8);
    // random accesses inside
    for (int i = 0; i < 24; i++) begin
      a = lo + 40'({$urandom, $urandom} % (DV_CAPACITY - 4096));
      a = {a[39:12], 12'd0};
      env.send_throttled(rand_txn(p, a, a + 4096), 8);
    end
    env.wait_port_idle(p);
  endtask

  virtual task body();
    int n_done;
    set_dram(30, 1'b0, 100);
    check(env.model.window_bytes() == 0, "scratchpad window not empty at reset");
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
