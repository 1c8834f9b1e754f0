// -----------------------------------------------------------------------------------------------
// axl_test_perf_latency -- unloaded read-hit latency (Gateway requirement: at most 9 cycles).
// Function : on every port, for several lines: a read brings the line in (miss), the port goes
//            idle, then one read of the resident line is sent alone with RREADY always high.
//            The figure is the number of cycles from its AR handshake to its first R handshake;
//            the test prints the worst figure and fails if it exceeds 9 (on every preset the
//            same pipeline applies, so the bound is checked everywhere it runs).
// Latency  : DRAM model latency 30 cycles (misses only warm the lines).
// Handshake: data checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_latency extends axl_test_base;
  localparam int unsigned TARGET = 9;
  localparam int unsigned N_LINES = 8;

  function new(axl_env e);
    super.new("perf_latency", e);
    max_cycles = 40000;
    do_readback = 1'b0;
  endfunction

  virtual task body();
    axl_axi_txn t;
    bit [39:0]  a;
    longint     lat;
    longint     worst;
    int         n;
    set_backpressure(100, 100, 0);
    set_dram(30, 1'b0, 100);
    worst = 0;
    n = 0;
    for (int p = 0; p < int'(NP); p++) begin
      for (int i = 0; i < int'(N_LINES); i++) begin
        a = 40'h00_0600_0000 + 40'(p) * 40'h1_0000 + 40'(i) * 40'h440;
        env.send(mk_line(1'b0, p, i, a));
        env.wait_port_idle(p);
        env.wait_cycles(20);
        t = mk(1'b0, p, i, a + 40'(PBYTES * (i % (64 / PBYTES))), 0, max_size, AXL_BURST_INCR);
        env.send(t);
        env.wait_port_idle(p);
        lat = t.t_first - t.t_addr;
        if (lat > worst) worst = lat;
        n++;
        check(lat <= TARGET, $sformatf(
              "read-hit latency %0d cycles on port %0d (target <= %0d)", lat, p, TARGET));
      end
    end
    $display("PERF perf_latency: worst read-hit latency %0d cycles over %0d reads %s%0d)", worst,
             n, "(AR handshake to first R handshake, target <= ", TARGET);
  endtask
endclass
