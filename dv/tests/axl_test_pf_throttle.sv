// -----------------------------------------------------------------------------------------------
// axl_test_pf_throttle -- prefetch throttle: demand misses keep their bandwidth while streams
// run (Gateway; miss target 0.9 beats a cycle per manager port, 100-cycle memory).
// Function : PF_MSHR_RESERVE is set to 2 (small: prefetches may take all but two MSHRs of a
//            bank). Ports other than the last send whole-line reads of random never-touched
//            lines (nearly all misses, 32 open per port); the last port runs two ascending
//            streams, one line every 24 cycles each, so the prefetcher has streams to serve all
//            the time. Over a window after warm-up, the demand miss bandwidth is the manager
//            ports' R beats minus the beats of the prefetch refills (PF_ISSUED_COUNT times the
//            manager beats of a line, the counter read over APB at both ends of the window),
//            per manager port; it must be at least 0.9. Each manager port's total R beats are
//            also printed, and at least one prefetch must have been issued over the run (once
//            the random reads end, the streams are served). Without the throttle the
//            prefetches would take MSHRs that the demand misses need, and the demand share
//            would fall.
// Latency  : DRAM model latency 100 cycles.
// Handshake: data checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_throttle extends axl_test_base;
  localparam real TARGET = 0.9;
  localparam int unsigned RESERVE = 2;
  localparam int unsigned N_READS = 400;  // random reads per port
  localparam int unsigned N_LINES = 220;  // lines per stream
  localparam int unsigned PERIOD = 24;
  localparam int unsigned WARMUP = 500;
  localparam int unsigned WINDOW = 2000;
  localparam bit [11:0] R_PF_MSHR_RESERVE = 12'h084;
  localparam bit [11:0] R_PF_ISSUED = 12'h14C;
  bit [39:0] base = 40'h05_0000_0000;

  function new(axl_env e);
    super.new("pf_throttle", e);
    max_cycles = 40000;
    do_readback = 1'b0;
  endfunction

  task port_reads(int p);
    bit [39:0] a;
    for (int i = 0; i < int'(N_READS); i++) begin
      a = base + 40'(p) * 40'h100_0000 + 40'($urandom & 32'h3_FFFF) * 64;
      env.send_throttled(mk_line(1'b0, p, i % 32, a), 32);
    end
  endtask

  virtual task body();
    longint unsigned b0[NM];
    longint unsigned tot;
    bit [31:0]       rd;
    bit [31:0]       pf0;
    bit [31:0]       pf1;
    real             bw;
    real             demand;
    int              n_done;
    int              sp;
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    reg_write(R_PF_MSHR_RESERVE, RESERVE);
    reg_read(R_PF_MSHR_RESERVE, rd);
    check(rd == RESERVE, $sformatf("PF_MSHR_RESERVE reads %0d after writing %0d", rd, RESERVE));
    sp = int'(NP) - 1;
    n_done = 0;
    for (int p = 0; p < sp; p++) begin
      automatic int pp = p;
      fork
        begin
          port_reads(pp);
          n_done++;
        end
      join_none
    end
    for (int s = 0; s < 2; s++) begin
      automatic int ss = s;
      fork
        begin
          env.wait_cycles(5 * ss);
          stream_reads(ss, sp, 8 * ss, base + 40'h10_0000_0000 + 40'(ss) * 40'h100_0000, N_LINES,
                       PERIOD, 5'd0);
          n_done++;
        end
      join_none
    end
    env.wait_cycles(WARMUP);
    reg_read(R_PF_ISSUED, pf0);
    foreach (b0[m]) b0[m] = env.m_rbeats[m];
    env.wait_cycles(WINDOW);
    reg_read(R_PF_ISSUED, pf1);
    tot = 0;
    for (int m = 0; m < int'(NM); m++) begin
      bw = real'(env.m_rbeats[m] - b0[m]) / real'(WINDOW);
      tot += env.m_rbeats[m] - b0[m];
      $display("PERF pf_throttle: manager port %0d: %0.3f R beats per cycle (all reads)", m, bw);
    end
    demand = (real'(tot) - real'(pf1 - pf0) * real'(axl_mem_beats(DV_CFG))) /
      (real'(WINDOW) * real'(NM));
    $display("PERF pf_throttle: %0d prefetches issued in the window; demand miss bandwidth %s",
             pf1 - pf0, $sformatf("%0.3f beats per cycle per manager port (target >= %0.2f)",
                                  demand, TARGET));
    check(
      demand >= TARGET, $sformatf(
      "demand miss bandwidth %0.3f per manager port below %0.2f with prefetching", demand, TARGET));
    wait (n_done == sp + 2);
    env.wait_idle();
    reg_read(R_PF_ISSUED, pf1);
    $display("PERF pf_throttle: %0d prefetches issued in the whole run", pf1);
    check(pf1 > 0, "no prefetch was issued in the whole run (the streams were not served)");
  endtask
endclass
