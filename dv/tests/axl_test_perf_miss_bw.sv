// -----------------------------------------------------------------------------------------------
// axl_test_perf_miss_bw -- read-miss bandwidth (Gateway requirement: 0.9 beats a cycle on each
// manager port with a 100-cycle memory).
// Function : every port sends whole-line reads of random never-touched lines (its own 16 MiB
//            slice, so nearly every read misses), with no backpressure anywhere and the DRAM
//            model at a fixed 100-cycle latency. R handshakes on each manager port are counted
//            over a window after warm-up; the figure of each manager port must be at least 0.9.
// Latency  : DRAM model latency 100 cycles.
// Handshake: data (the never-written content) checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_miss_bw extends axl_test_base;
  localparam real TARGET = 0.9;
  localparam int unsigned N_READS = 350;  // per port
  localparam int unsigned WARMUP = 400;
  localparam int unsigned WINDOW = 1500;
  bit [39:0] base = 40'h01_0000_0000;

  function new(axl_env e);
    super.new("perf_miss_bw", e);
    max_cycles = 60000;
    do_readback = 1'b0;
  endfunction

  // Random lines, a different 16 MiB slice per port (a repeat is rare and only a hit)
  task port_reads(int p);
    bit [39:0] a;
    for (int i = 0; i < int'(N_READS); i++) begin
      a = base + 40'(p) * 40'h100_0000 + 40'($urandom & 32'h3_FFFF) * 64;
      env.send_throttled(mk_line(1'b0, p, i % 32, a), 32);
    end
  endtask

  virtual task body();
    longint unsigned b0[NM];
    real             bw;
    int              n_done;
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_reads(pp);
          n_done++;
        end
      join_none
    end
    env.wait_cycles(WARMUP);
    foreach (b0[m]) b0[m] = env.m_rbeats[m];
    env.wait_cycles(WINDOW);
    for (int m = 0; m < int'(NM); m++) begin
      bw = real'(env.m_rbeats[m] - b0[m]) / real'(WINDOW);
      $display("PERF perf_miss_bw: manager port %0d: %0.3f R beats per cycle over %0d %s%0.2f)", m,
               bw, WINDOW, "cycles (target >= ", TARGET);
      check(bw >= TARGET, $sformatf(
            "miss bandwidth of manager port %0d %0.3f below %0.2f", m, bw, TARGET));
    end
    wait (n_done == int'(NP));
  endtask
endclass
