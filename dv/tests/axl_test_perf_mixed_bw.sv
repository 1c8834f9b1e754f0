// -----------------------------------------------------------------------------------------------
// axl_test_perf_mixed_bw -- hits beside misses (Gateway specification figure: with two ports
// missing at random over a large footprint and two ports reading resident lines, 100-cycle
// memory, each hitting port sustains at least 0.85 beats a cycle and each manager port 0.9).
// Function : 512 lines (32 KiB) are read once to make them resident. Then the first half of
//            the ports (the missing ports) send whole-line reads of random lines of their own
//            64 MiB slices (many times the capacity, so nearly every read misses), and the other
//            ports (the hitting ports) whole-line reads of random resident lines, all with
//            their 32 reads outstanding and no backpressure. Over a window after warm-up, R
//            beats per cycle of each hitting port and of each manager port are counted; each
//            must meet its figure. The missing ports' figures are printed too.
// Latency  : DRAM model latency 100 cycles (reads in order, no B delay).
// Handshake: data (the never-written content) checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_mixed_bw extends axl_test_base;
  localparam real HIT_TARGET = 0.85;
  localparam real MGR_TARGET = 0.9;
  localparam int unsigned N_LINES = 512;  // resident lines
  localparam int unsigned N_MISS_READS = 650;  // per missing port
  localparam int unsigned N_HIT_READS = 900;  // per hitting port
  localparam int unsigned WARMUP = 500;  // cycles after the timed phase starts
  localparam int unsigned WINDOW = 1500;  // cycles counted
  bit [39:0] hit_base = 40'h00_0900_0000;
  bit [39:0] miss_base = 40'h02_0000_0000;

  function new(axl_env e);
    super.new("perf_mixed_bw", e);
    max_cycles = 80000;
    do_readback = 1'b0;
  endfunction

  function bit is_hit_port(int p);
    return p >= int'(NP) / 2;
  endfunction

  task miss_reads(int p);
    bit [39:0] a;
    for (int i = 0; i < int'(N_MISS_READS); i++) begin
      a = miss_base + 40'(p) * 40'h400_0000 + 40'($urandom & 32'hF_FFFF) * 64;
      env.send_throttled(mk_line(1'b0, p, i % 32, a), 32);
    end
  endtask

  task hit_reads(int p);
    for (int i = 0; i < int'(N_HIT_READS); i++) begin
      env.send_throttled(
        mk_line(1'b0, p, $urandom_range(15, 0), hit_base + 40'($urandom_range(N_LINES - 1, 0)) * 64
        ), 32);
    end
  endtask

  virtual task body();
    longint unsigned s0[NP];
    longint unsigned m0[NM];
    real             bw;
    int              n_done;
    set_backpressure(100, 100, 0);
    set_dram(30, 1'b1, 100);
    for (int i = 0; i < int'(N_LINES); i++) begin
      env.send_throttled(mk_line(1'b0, i % int'(NP), i % 16, hit_base + 40'(i) * 64), 16);
    end
    env.wait_idle();
    set_dram(100, 1'b0, 100);
    foreach (env.dram[m]) env.dram[m].b_delay_max = 0;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          if (is_hit_port(pp)) hit_reads(pp);
          else miss_reads(pp);
          n_done++;
        end
      join_none
    end
    env.wait_cycles(WARMUP);
    foreach (s0[p]) s0[p] = env.s_rbeats[p];
    foreach (m0[m]) m0[m] = env.m_rbeats[m];
    env.wait_cycles(WINDOW);
    for (int p = 0; p < int'(NP); p++) begin
      bw = real'(env.s_rbeats[p] - s0[p]) / real'(WINDOW);
      if (is_hit_port(p)) begin
        $display("PERF perf_mixed_bw: hitting port %0d: %0.3f R beats per cycle over %0d %s%0.2f)",
                 p, bw, WINDOW, "cycles (target >= ", HIT_TARGET);
        check(bw >= HIT_TARGET, $sformatf(
              "hit bandwidth of port %0d %0.3f below %0.2f beside misses", p, bw, HIT_TARGET));
      end else begin
        $display("PERF perf_mixed_bw: missing port %0d: %0.3f R beats per cycle over %0d cycles",
                 p, bw, WINDOW);
      end
    end
    for (int m = 0; m < int'(NM); m++) begin
      bw = real'(env.m_rbeats[m] - m0[m]) / real'(WINDOW);
      $display("PERF perf_mixed_bw: manager port %0d: %0.3f R beats per cycle over %0d %s%0.2f)",
               m, bw, WINDOW, "cycles (target >= ", MGR_TARGET);
      check(bw >= MGR_TARGET, $sformatf(
            "miss bandwidth of manager port %0d %0.3f below %0.2f beside hits", m, bw, MGR_TARGET));
    end
    wait (n_done == int'(NP));
  endtask
endclass
