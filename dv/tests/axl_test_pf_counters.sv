// -----------------------------------------------------------------------------------------------
// axl_test_pf_counters -- prefetch event counters against ascending demand streams.
// Function : the counters are cleared, then every port reads one ascending stream of 48
//            never-touched lines within one 4 KiB page (default AxUSER hint, so streams are
//            found through the recent-miss filter), a line every 40 cycles, DRAM latency 100.
//            By the Registers chapter (PF_*_COUNT, PF_MSHR_RESERVE) and the Prefetcher chapter
//            (detection, issue, throttle): the streams must be detected and prefetched
//            (PF_ISSUED_COUNT above 0); each line is read once, so a prefetched line is met by
//            at most one demand read, either in flight (PF_LATE_COUNT) or as a first hit
//            (PF_USEFUL_COUNT): PF_USEFUL_COUNT + PF_LATE_COUNT never exceeds PF_ISSUED_COUNT.
//            Whether some demand reads must hit prefetched lines (PF_USEFUL_COUNT above 0)
//            depends on the MSHRs (see mshr_bound()): where the demand misses alone need more
//            MSHRs than a bank keeps above PF_MSHR_RESERVE, the specification lets every
//            prefetch wait behind them, and none is required to be useful. Data by the
//            scoreboards.
// Latency  : a line every 40 cycles per port; DRAM model latency 100 cycles.
// Handshake: APB reads of the counters after the traffic drains.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_counters extends axl_test_base;
  localparam int unsigned N_LINES = 48;
  localparam int unsigned PERIOD = 40;
  localparam int unsigned MEM_LAT = 100;
  localparam bit [11:0] R_PF_ISSUED = 12'h14C;
  localparam bit [11:0] R_PF_USEFUL = 12'h150;
  localparam bit [11:0] R_PF_LATE = 12'h154;
  localparam int unsigned RESERVE_RST = 1;  // reset PF_MSHR_RESERVE (Registers chapter)

  function new(axl_env e);
    super.new("pf_counters", e);
    max_cycles = 200000;
  endfunction

  // MSHRs a bank's demand misses hold at once, at least, when every demand read misses: each
  // holds its MSHR from allocation to its FILL, which is at least the memory latency, and a bank
  // receives NP / banks lines every PERIOD cycles (the hash spreads the lines of a stream over
  // the banks). Rounded up.
  function int unsigned demand_mshrs();
    return (NP * MEM_LAT + DV_CFG.num_banks * PERIOD - 1) / (DV_CFG.num_banks * PERIOD);
  endfunction

  // The stimulus is MSHR-bound when the demand misses alone need more MSHRs than a bank keeps
  // above the reset PF_MSHR_RESERVE (1 on every configuration). The bank then allocates an MSHR for
  // a prefetch only while its free MSHRs exceed the reserve (Registers chapter,
  // PF_MSHR_RESERVE), and demand misses waiting for an MSHR take each one as it is freed, so
  // free MSHRs stay at or below the reserve while the demand runs. The lines are also fetched
  // no faster than the MSHRs allow (fewer lines per cycle than the demand asks for), so the
  // demand reaches every line before or while it is fetched: prefetches are issued when the
  // demand leaves MSHRs free (its start, and once it has drained, the windows of the streams
  // past their last lines), and the specification requires none of them to be useful.
  // Controller: two ports on one bank need at least 2 x 100 / 40 = 5 MSHRs, against 4 MSHRs and
  // a reserve of 1; Midpoint needs 4 of 8, Gateway 3 of 16 (reserve 1).
  function bit mshr_bound();
    return demand_mshrs() > DV_CFG.num_mshr - RESERVE_RST;
  endfunction

  virtual task body();
    bit [31:0] issued;
    bit [31:0] useful;
    bit [31:0] late;
    bit [31:0] issued_sent;
    int        n_done;
    longint    lat;
    longint    lat_max;
    longint    lat_sum;
    longint    t_end;
    int        n_rd;
    set_dram(MEM_LAT, 1'b0, 100);
    reg_write(R_PF_ISSUED, 32'h0);
    reg_write(R_PF_USEFUL, 32'h0);
    reg_write(R_PF_LATE, 32'h0);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          // one page per port, far from every other test region
          stream_reads(pp, pp, 0, 40'h20_0000_0000 + 40'(pp) * 40'h10_0000, N_LINES, PERIOD, 5'd0);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    reg_read(R_PF_ISSUED, issued_sent);  // issued while the demand was being sent
    env.wait_idle();
    reg_read(R_PF_ISSUED, issued);
    reg_read(R_PF_USEFUL, useful);
    reg_read(R_PF_LATE, late);
    // the demand reads' latencies show whether they waited for MSHRs
    lat_max = 0;
    lat_sum = 0;
    t_end = 0;
    n_rd = 0;
    for (int p = 0; p < int'(NP); p++) begin
      foreach (stream_txn[p][k]) begin
        lat = read_latency(stream_txn[p][k]);
        lat_sum += lat;
        if (lat > lat_max) lat_max = lat;
        if (stream_txn[p][k].t_done > t_end) t_end = stream_txn[p][k].t_done;
        n_rd++;
      end
    end
    $display("pf_counters: %0d streams of %0d lines: PF_ISSUED %0d (%0d when the last %s", NP,
             N_LINES, issued, issued_sent,
             $sformatf("demand read was sent), PF_USEFUL %0d, PF_LATE %0d", useful, late));
    $display("pf_counters: demand reads AR to first R mean %0d, worst %0d cycles; %0d %s %0d",
             (n_rd > 0) ? lat_sum / n_rd : 0, lat_max, t_end - stream_txn[0][0].t_issue,
             "cycles from the first send to the last read, the demand sent over",
             (N_LINES - 1) * PERIOD);
    $display(
      "pf_counters: demand misses need at least %0d MSHRs a bank, %0d above the %s: %s",
      demand_mshrs(), DV_CFG.num_mshr - RESERVE_RST, "reserve",
      mshr_bound() ? "MSHR-bound, no useful prefetch required" : "useful prefetches required");
    check(issued > 0, "no prefetch issued for ascending demand miss streams");
    if (!mshr_bound()) check(useful > 0, "no demand read hit a prefetched line");
    check(useful + late <= issued, $sformatf(
          "PF_USEFUL %0d + PF_LATE %0d above PF_ISSUED %0d (each line is read once)",
          useful,
          late,
          issued
          ));
    check(late <= NP * N_LINES, $sformatf(
          "PF_LATE %0d above the %0d demand reads", late, NP * N_LINES));
  endtask
endclass
