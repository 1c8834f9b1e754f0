// -----------------------------------------------------------------------------------------------
// axl_test_pf_adapt -- adaptive prefetch depth: a fast stream's depth grows at the expense of
// slower streams (Gateway: 16 streams, 64-line budget).
// Function : sixteen ascending whole-line read streams, four per port, each in its own
//            never-touched region; stream 0 reads one line every 12 cycles, the fifteen others
//            one line every 48 cycles, all with the stream hint (AxUSER hint 2: allocated on the
//            first miss). Stream 0 starts first (stream table entry 0), the others 100 cycles
//            later. Sixteen streams of the initial depth use up the budget, so a depth raise is
//            taken from another stream. The stream table (stream_valid_o and stream_depth_o,
//            copied by the testbench top, which only observes) is compared cycle by cycle: a
//            transfer is a cycle in which, with all sixteen streams valid and the depths summing
//            to the whole budget before and after, entry 0's depth rises by one and one other
//            entry's falls by one. Passes when at least MIN_DEPTH - D0 transfers are seen, entry
//            0 reaches at least MIN_DEPTH (twice the initial depth) with all streams valid, the
//            other fifteen then hold at least that growth less than their initial total, and the
//            depths never sum above the budget. The depths are printed every 1000 cycles.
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
  localparam int unsigned SAMPLE = 1000;  // cycles between two printed samples
  localparam int unsigned BUDGET = 64;  // Gateway line budget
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
    int sum;
    int prev_sum;
    int prev_depth[16];
    bit prev_all;
    int transfers;
    int over_budget;
    int donor;
    int n_down;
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
    transfers = 0;
    over_budget = 0;
    prev_all = 1'b0;
    prev_sum = 0;
    foreach (prev_depth[s]) prev_depth[s] = 0;
    while (n_done < int'(N_STREAMS)) begin
      env.wait_cycles(1);
      others = 0;
      sum = 0;
      for (int s = 0; s < int'(N_STREAMS); s++) begin
        d = pf_valid[s] ? int'(pf_depth[s]) : 0;
        if (s > 0) others += d;
        sum += d;
      end
      if (sum > int'(BUDGET)) over_budget++;
      // a transfer: no free budget before or after, entry 0 up by one, one other down by one
      if (prev_all && pf_valid == 16'hFFFF && prev_sum == int'(BUDGET) && sum == int'(BUDGET) &&
          int'(pf_depth[0]) == prev_depth[0] + 1) begin
        n_down = 0;
        donor = -1;
        for (int s = 1; s < int'(N_STREAMS); s++) begin
          if (int'(pf_depth[s]) == prev_depth[s] - 1) begin
            n_down++;
            donor = s;
          end else if (int'(pf_depth[s]) != prev_depth[s]) begin
            n_down = 2;  // another change in the same cycle: not a plain transfer
          end
        end
        if (n_down == 1) begin
          transfers++;
          if (transfers <= 8) begin
            $display("pf_adapt: cycle %0d: a line of depth moves from stream %0d %s%0d)",
                     env.cycle(), donor, "to stream 0 (now ", pf_depth[0]);
          end
        end
      end
      if ((env.cycle() % SAMPLE) == 0) begin
        line = "";
        for (int s = 0; s < int'(N_STREAMS); s++) begin
          line = {line, $sformatf(" %0d", pf_valid[s] ? int'(pf_depth[s]) : 0)};
        end
        $display("pf_adapt: cycle %0d depths%s", env.cycle(), line);
      end
      if (pf_valid == 16'hFFFF && int'(pf_depth[0]) > fast_max) begin
        fast_max = int'(pf_depth[0]);
        others_at_max = others;
      end
      prev_all = (pf_valid == 16'hFFFF);
      prev_sum = sum;
      for (int s = 0; s < int'(N_STREAMS); s++) prev_depth[s] = int'(pf_depth[s]);
    end
    env.wait_idle();
    $display("PERF pf_adapt: fast stream depth up to %0d (initial %0d, required >= %0d); %s%0d",
             fast_max, D0, MIN_DEPTH, "the other fifteen streams then held ", others_at_max);
    $display("PERF pf_adapt: %0d transfers from another stream to stream 0 with no free budget",
             transfers);
    check(transfers >= int'(MIN_DEPTH - D0), $sformatf(
          "%0d depth transfers to the fast stream with the budget used up, need %0d",
          transfers,
          MIN_DEPTH - D0
          ));
    check(over_budget == 0, $sformatf("depths summed above the budget in %0d cycles", over_budget));
    check(fast_max >= int'(MIN_DEPTH), $sformatf(
          "fast stream depth reached %0d with all streams valid, below %0d", fast_max, MIN_DEPTH));
    check(others_at_max <= int'((N_STREAMS - 1) * D0) - (fast_max - int'(D0)), $sformatf(
          "the other streams held %0d lines when the fast one had %0d", others_at_max, fast_max));
  endtask
endclass
