// -----------------------------------------------------------------------------------------------
// axl_test_pf_adapt -- adaptive prefetch depth: a fast stream's depth grows at the expense of
// slower streams (Gateway: 16 streams, 64-line budget).
// Function : sixteen ascending whole-line read streams, four per port, each in its own
//            never-touched region; stream 0 reads one line every 12 cycles, the fifteen others
//            one line every 48 cycles (four times slower), all with the stream hint (AxUSER
//            hint 2: allocated on the first miss). Stream 0 starts first, so it takes
//            stream table entry 0; the others start 100 cycles later. With sixteen streams of
//            the initial depth the budget is used up, so any depth raise is taken from another
//            stream. The stream table (axl_prefetcher's stream_valid_o and stream_depth_o,
//            copied by the testbench top, which only observes) is sampled every 100 cycles.
//            Passes when, with all sixteen streams valid, entry 0 reaches a depth of at least
//            MIN_DEPTH (twice the initial depth) and the other fifteen together hold at least
//            that growth less than their initial total. The depths are printed over time.
// Latency  : DRAM model latency 100 cycles.
// Handshake: data checked by the scoreboards as usual; the stream table copy (pf_valid,
//            pf_depth) is written by the testbench top every cycle.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_adapt extends axl_test_base;
  localparam int unsigned N_STREAMS = 16;
  localparam int unsigned FAST_PERIOD = 12;
  localparam int unsigned SLOW_PERIOD = 48;
  localparam int unsigned FAST_LINES = 480;
  localparam int unsigned SLOW_LINES = 118;
  localparam int unsigned D0 = 4;  // initial depth: budget / streams
  localparam int unsigned MIN_DEPTH = 2 * D0;
  localparam int unsigned SAMPLE = 100;
  // AxUSER {hint, partition}: the stream hint, so that each stream is allocated on its first
  // miss. Without it fifteen interleaved slow streams push more misses between two lines of
  // one stream than the recent-miss filter holds (8 entries), and they are never detected.
  localparam bit [4:0] USER_STREAM = {2'd2, 3'd0};

  // Stream table of the prefetcher, copied by the testbench top
  static bit [15:0] pf_valid;
  static bit [15:0][6:0] pf_depth;

  bit [39:0] base = 40'h07_0000_0000;

  function new(axl_env e);
    super.new("pf_adapt", e);
    max_cycles = 30000;
    do_readback = 1'b0;
  endfunction

  virtual task body();
    int n_done;
    int fast_max;
    int others_at_max;
    int others;
    int d;
    bit done;
    string line;
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    n_done = 0;
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      automatic int ss = s;
      fork
        begin
          if (ss > 0) env.wait_cycles(100 + 2 * ss);
          stream_reads(ss, ss % int'(NP), 8 * (ss / int'(NP)), base + 40'(ss) * 40'h100_0000,
                       (ss == 0) ? FAST_LINES : SLOW_LINES, (ss == 0) ? FAST_PERIOD : SLOW_PERIOD,
                       USER_STREAM);
          n_done++;
        end
      join_none
    end
    fast_max = 0;
    others_at_max = 0;
    done = 1'b0;
    while (n_done < int'(N_STREAMS)) begin
      env.wait_cycles(SAMPLE);
      others = 0;
      line = "";
      for (int s = 0; s < int'(N_STREAMS); s++) begin
        d = pf_valid[s] ? int'(pf_depth[s]) : 0;
        if (s > 0) others += d;
        line = {line, $sformatf(" %0d", d)};
      end
      if ((env.cycle() / SAMPLE) % 10 == 0)
        $display("pf_adapt: cycle %0d depths%s", env.cycle(), line);
      if (pf_valid == 16'hFFFF && int'(pf_depth[0]) > fast_max) begin
        fast_max = int'(pf_depth[0]);
        others_at_max = others;
      end
    end
    env.wait_idle();
    $display("PERF pf_adapt: fast stream depth up to %0d (initial %0d, required >= %0d); %s%0d",
             fast_max, D0, MIN_DEPTH, "the other fifteen streams then held ", others_at_max);
    check(fast_max >= int'(MIN_DEPTH), $sformatf(
          "fast stream depth reached %0d with all streams valid, below %0d", fast_max, MIN_DEPTH));
    check(others_at_max <= int'((N_STREAMS - 1) * D0) - (fast_max - int'(D0)), $sformatf(
          "the other streams held %0d lines when the fast one had %0d", others_at_max, fast_max));
  endtask
endclass
