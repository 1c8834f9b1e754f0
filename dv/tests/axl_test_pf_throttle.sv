// -----------------------------------------------------------------------------------------------
// axl_test_pf_throttle -- prefetch throttle: prefetches stop while a bank's free MSHRs are at or
// below PF_MSHR_RESERVE and resume after, and demand misses keep their bandwidth meanwhile
// (Gateway; miss target 0.9 beats a cycle per manager port, 100-cycle memory).
// Function : PF_MSHR_RESERVE keeps its reset value (read and printed). Ports other than the
//            last send whole-line reads of random never-touched lines (nearly all misses, 32
//            open per port); the last port runs two ascending streams, one line every 24 cycles
//            each, from the start to well after the random reads end. Bandwidth window (inside
//            the random phase, which must still run at its end): the demand miss bandwidth is
//            the manager ports' R beats minus the beats of the prefetch refills (PF_ISSUED_COUNT
//            times the manager beats of a line), per manager port; at least 0.9. Throttle window
//            (warm-up to the end of the streams, across the end of the random phase): each cycle
//            and bank, the bank's free MSHR count and prefetch MSHR allocations (testbench copy
//            of the bank's count and S3 allocation). Passes only when no prefetch allocates an
//            MSHR in a cycle whose free count is at or below the reserve, prefetch requests waited
//            at a bank in such cycles (stopped), and prefetches allocated after them (resumed).
// Latency  : DRAM model latency 100 cycles.
// Handshake: data checked by the scoreboards as usual; free_cnt, pf_alloc and pf_wait are
//            written by the testbench top every cycle.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_throttle extends axl_test_base;
  localparam real TARGET = 0.9;
  localparam int unsigned N_READS = 500;  // random reads per port
  localparam int unsigned N_LINES = 300;  // lines per stream
  localparam int unsigned PERIOD = 24;
  localparam int unsigned WARMUP = 500;
  localparam int unsigned WINDOW = 2000;
  localparam int unsigned RESUME_GAP = 1000;  // an allocation this soon after a stop resumes it
  localparam bit [11:0] R_PF_MSHR_RESERVE = 12'h084;
  localparam bit [11:0] R_PF_ISSUED = 12'h14C;
  bit [39:0] base = 40'h05_0000_0000;

  // Bank state, copied by the testbench top every cycle
  static int free_cnt[AXL_MAX_BANKS];
  static bit pf_alloc[AXL_MAX_BANKS];
  static bit pf_wait[AXL_MAX_BANKS];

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
    int              reserve;
    bit [31:0]       pf0;
    bit [31:0]       pf1;
    real             bw;
    real             demand;
    int              n_rand_done;
    int              n_done;
    int              sp;
    bit              observe;
    longint          short_cycles;
    longint          stopped;  // bank cycles with a prefetch waiting at or below the reserve
    longint          violations;  // prefetch allocations at or below the reserve
    longint          resumed;  // prefetch allocations soon after a stopped cycle
    longint          allocs;  // prefetch allocations in the window
    longint          last_stop[AXL_MAX_BANKS];
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    reg_read(R_PF_MSHR_RESERVE, rd);
    reserve = int'(rd);
    check(rd == 32'd1, $sformatf("PF_MSHR_RESERVE reads %0d, reset value 1", rd));
    sp = int'(NP) - 1;
    n_done = 0;
    n_rand_done = 0;
    for (int p = 0; p < sp; p++) begin
      automatic int pp = p;
      fork
        begin
          port_reads(pp);
          n_rand_done++;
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
    // throttle observation, every cycle from the warm-up to the end of the streams
    observe = 1'b0;
    short_cycles = 0;
    stopped = 0;
    violations = 0;
    resumed = 0;
    allocs = 0;
    foreach (last_stop[b]) last_stop[b] = -longint'(RESUME_GAP) - 1;
    fork
      begin
        while (n_done < sp + 2) begin
          @(posedge env.s_vif[0].clk);
          if (!observe) continue;
          for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
            if (free_cnt[b] <= reserve) begin
              short_cycles++;
              if (pf_alloc[b]) violations++;
              if (pf_wait[b]) begin
                stopped++;
                last_stop[b] = env.cycle();
              end
            end else if (pf_alloc[b]) begin
              allocs++;
              if (env.cycle() - last_stop[b] <= longint'(RESUME_GAP)) resumed++;
            end
          end
        end
      end
    join_none
    env.wait_cycles(WARMUP);
    observe = 1'b1;
    reg_read(R_PF_ISSUED, pf0);
    foreach (b0[m]) b0[m] = env.m_rbeats[m];
    env.wait_cycles(WINDOW);
    reg_read(R_PF_ISSUED, pf1);
    check(n_rand_done == 0, "the random reads ended inside the bandwidth window");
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
    observe = 1'b0;
    env.wait_idle();
    reg_read(R_PF_ISSUED, pf1);
    $display("PERF pf_throttle: PF_MSHR_RESERVE %0d; throttle window: %0d bank cycles at or %s",
             reserve, short_cycles,
             $sformatf(
               "below it, %0d of them with a prefetch waiting, %0d prefetch allocations in them",
               stopped, violations));
    $display("PERF pf_throttle: %0d prefetch allocations above it, %0d within %0d cycles %s",
             allocs, resumed, RESUME_GAP,
             $sformatf("of a stop; %0d prefetches issued in the whole run", pf1));
    check(violations == 0, $sformatf(
          "%0d prefetches allocated an MSHR at or below the reserve", violations));
    check(stopped > 0, "no prefetch was seen held back at or below the reserve");
    check(resumed > 0, "prefetching did not resume after being held back");
  endtask
endclass
