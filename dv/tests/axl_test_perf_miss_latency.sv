// -----------------------------------------------------------------------------------------------
// axl_test_perf_miss_latency -- unloaded read-miss latency (Gateway, specification figure: the
// memory model's latency plus 20 cycles at most, AR handshake to the first R beat).
// Function : on every port, for several never-touched lines, one read of one beat (its beat
//            position varies, so the critical beat of the refill varies) is sent alone, with
//            RREADY always high and the DRAM model at a fixed 100-cycle latency; the port and the
//            memory go idle before the next read. The figure is the number of cycles from the
//            AR handshake to the first R handshake. The test also splits each read into the
//            cycles before the memory-side AR handshake, the memory's cycles (that AR to its
//            first R beat) and the cycles from that beat to the first R beat of the port, and
//            prints the worst and mean of each part; it fails if any read exceeds the figure.
// Latency  : DRAM model latency 100 cycles.
// Handshake: data checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_miss_latency extends axl_test_base;
  localparam int unsigned MEM_LAT = 100;
  localparam int unsigned TARGET = MEM_LAT + 20;
  localparam int unsigned N_LINES = 8;

  function new(axl_env e);
    super.new("perf_miss_latency", e);
    max_cycles = 60000;
    do_readback = 1'b0;
  endfunction

  virtual task body();
    axl_axi_txn t;
    bit [39:0]  a;
    longint     lat;
    longint     worst;
    longint     sum;
    longint     pre;
    longint     mem;
    longint     post;
    longint     worst_pre;
    longint     worst_post;
    longint     sum_pre;
    longint     sum_post;
    longint     off;
    int         n;
    int         m_hit;
    bit         ok;
    set_backpressure(100, 100, 0);
    set_dram(int'(MEM_LAT), 1'b0, 100);
    worst = 0;
    sum = 0;
    worst_pre = 0;
    worst_post = 0;
    sum_pre = 0;
    sum_post = 0;
    n = 0;
    for (int p = 0; p < int'(NP); p++) begin
      for (int i = 0; i < int'(N_LINES); i++) begin
        a = 40'h00_0700_0000 + 40'(p) * 40'h1_0000 + 40'(i) * 40'h1040;
        foreach (env.dram[m]) env.dram[m].clear_counters();
        t = mk(1'b0, p, i, a + 40'(PBYTES * (i % (64 / PBYTES))), 0, max_size, AXL_BURST_INCR);
        env.send(t);
        env.wait_port_idle(p);
        wait_dram_idle(2000, ok);
        check(ok, "the DRAM model did not go idle");
        lat = t.t_first - t.t_addr;
        // The one DRAM model that served the refill: its first R beat came MEM_LAT cycles after
        // its AR handshake (no backpressure, nothing else in flight).
        m_hit = -1;
        foreach (env.dram[m]) if (env.dram[m].rd_first_cycle >= 0) m_hit = m;
        check(m_hit >= 0, $sformatf("read of %h on port %0d reached no DRAM model", a, p));
        if (m_hit >= 0) begin
          off  = env.cycle() - env.dram[m_hit].cyc;
          mem  = longint'(MEM_LAT);
          pre  = env.dram[m_hit].rd_first_cycle + off - mem - t.t_addr;
          post = t.t_first - (env.dram[m_hit].rd_first_cycle + off);
          sum_pre += pre;
          sum_post += post;
          if (pre > worst_pre) worst_pre = pre;
          if (post > worst_post) worst_post = post;
        end
        if (lat > worst) worst = lat;
        sum += lat;
        n++;
        check(lat <= TARGET, $sformatf(
              "read-miss latency %0d cycles on port %0d, line %h (target <= %0d)", lat, p, a, TARGET
              ));
      end
    end
    $display("PERF perf_miss_latency: worst %0d, mean %0.1f cycles over %0d reads %s%0d)", worst,
             real'(sum) / real'(n), n, "(AR handshake to first R handshake, target <= ", TARGET);
    $display(
      "PERF perf_miss_latency: before the memory AR worst %0d mean %0.1f; memory %0d; %s%0d %s%0.1f",
      worst_pre, real'(sum_pre) / real'(n), MEM_LAT, "first memory R beat to first R beat worst ",
      worst_post, "mean ", real'(sum_post) / real'(n));
  endtask
endclass
