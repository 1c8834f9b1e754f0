// -----------------------------------------------------------------------------------------------
// axl_test_perf_prefetch -- prefetch hit rate (Gateway requirement: with eight concurrent
// ascending streams, at least 90% of demand reads hit after each stream's first four lines).
// Function : eight streams, two per port, each in its own never-touched 16 MiB region starting
//            at a page boundary, each reading whole lines upward, one line every 24 cycles, for
//            four 4 KiB pages (256 lines, three page ends where the prefetcher must wait for the
//            demand). +PF_PLACE: 0 (default) each stream at the start of its region, 1 at a
//            random page of its region's first MiB. No backpressure. Every read after a
//            stream's first four lines is classified by its latency from AR handshake to first
//            R handshake: a hit is at most HIT_MAX cycles (the unloaded hit latency plus the
//            queueing under this load, below); a read that waits for memory takes at least the
//            DRAM model's latency plus the pipeline, so a miss cannot pass as a hit. Reads above
//            HIT_MAX and below MISS_MIN are late, the others misses. The figure, per stream and
//            in total, fails below 90% in total; traces (h hit, l late, m miss), the prefetch and
//            demand counters and each page crossing's cost are printed. +PF_HINT (default 0; 3
//            crosses the 4 KiB stop boundary, at its reset value); +PF_RESERVE=<n> sets
//            PF_MSHR_RESERVE (reset value otherwise) for measurements beside the figure.
// Latency  : DRAM model latency 100 cycles.
// Handshake: data checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_prefetch extends axl_test_base;
  localparam real TARGET = 0.90;
  localparam int unsigned N_STREAMS = 8;
  localparam int unsigned N_LINES = 256;  // four pages per stream
  localparam int unsigned PERIOD = 24;  // cycles between two lines of a stream
  localparam int unsigned SKIP = 4;  // first lines of each stream not counted
  // A hit: the unloaded hit latency of 9 cycles plus 11 cycles for queueing behind other ports'
  // responses and fills in the bank under this load. A late prefetch (its refill already in
  // flight) can pass as a hit only when its data was at most about 11 cycles from landing.
  localparam int unsigned HIT_MAX = 20;  // 9 cycles unloaded hit latency + 11 queueing
  localparam int unsigned MISS_MIN = 100;  // DRAM model latency
  localparam bit [11:0] R_HIT = 12'h140;
  localparam bit [11:0] R_MISS = 12'h144;
  localparam bit [11:0] R_PF_ISSUED = 12'h14C;
  localparam bit [11:0] R_PF_USEFUL = 12'h150;
  localparam bit [11:0] R_PF_LATE = 12'h154;
  localparam bit [11:0] R_PF_DROP = 12'h158;
  bit [39:0] base = 40'h03_0000_0000;
  localparam bit [39:0] REGION = 40'h100_0000;  // 16 MiB a stream
  localparam int unsigned PLACE_PAGES = 256;  // pages of the first MiB of a region
  localparam bit [39:0] PAGE_BYTES = 40'h1000;
  bit [39:0] start[N_STREAMS];
  int unsigned place = 0;
  int unsigned hint = 0;
  int unsigned reserve = 0;
  localparam bit [11:0] R_PF_RESERVE = 12'h084;

  // Lines not hit after the start and after each page crossing of one stream's trace: the
  // start counts lines SKIP to 31, a crossing the first half page after it (a stream crosses
  // a page end every 64 lines). For the printout only; the figure is the hit count above.
  function string crossing_costs(string trace);
    int    lost;
    int    first;
    string r;
    r = "";
    for (int pg = 0; pg < int'(N_LINES / 64); pg++) begin
      lost = 0;
      first = (pg == 0) ? int'(SKIP) : 64 * pg;
      for (int k = first; k < 64 * pg + 32; k++) begin
        if (trace[k-int'(SKIP)] != "h") lost++;
      end
      if (pg == 0) r = $sformatf("start %0d", lost);
      else r = {r, $sformatf(", crossing %0d: %0d", pg, lost)};
    end
    return {r, " (first half page each)"};
  endfunction

  function new(axl_env e);
    super.new("perf_prefetch", e);
    max_cycles = 30000;
    do_readback = 1'b0;
  endfunction

  virtual task body();
    int        n_done;
    int        hit[N_STREAMS];
    int        late[N_STREAMS];
    int        miss[N_STREAMS];
    int        tot_hit;
    int        tot;
    int        tot_late;
    int        tot_miss;
    longint    lat;
    longint    worst_hit;
    bit [31:0] c_hit;
    bit [31:0] c_miss;
    bit [31:0] c_issued;
    bit [31:0] c_useful;
    bit [31:0] c_late;
    bit [31:0] c_drop;
    real       rate;
    string     msg;
    string     trace;
    bit [31:0] rd;
    bit [4:0]  user;
    string     layout;
    void'($value$plusargs("PF_HINT=%d", hint));
    void'($value$plusargs("PF_PLACE=%d", place));
    check(place <= 1, $sformatf("+PF_PLACE=%0d is not a placement", place));
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      start[s] = base + 40'(s) * REGION;
      if (place == 1) start[s] += 40'($urandom_range(PLACE_PAGES - 1, 0)) * PAGE_BYTES;
      $display("PERF perf_prefetch: stream %0d from 0x%010h", s, start[s]);
    end
    if ($value$plusargs("PF_RESERVE=%d", reserve)) reg_write(R_PF_RESERVE, reserve);
    reg_read(R_PF_RESERVE, rd);
    check(hint <= 3, $sformatf("+PF_HINT=%0d is not a hint", hint));
    user = {2'(hint), 3'd0};
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    n_done = 0;
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      automatic int ss = s;
      fork
        begin
          // stream s on port s % NP, IDs 0-7 or 8-15; streams start 3 cycles apart
          env.wait_cycles(3 * ss);
          stream_reads(ss, ss % int'(NP), 8 * ((ss / int'(NP)) % 2), start[ss], N_LINES, PERIOD,
                       user);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(N_STREAMS));
    env.wait_idle();
    tot_hit = 0;
    tot = 0;
    tot_late = 0;
    tot_miss = 0;
    worst_hit = 0;
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      hit[s] = 0;
      late[s] = 0;
      miss[s] = 0;
      trace = "";
      foreach (stream_txn[s][k]) begin
        if (k < int'(SKIP)) continue;
        lat = read_latency(stream_txn[s][k]);
        if (lat <= longint'(HIT_MAX)) begin
          hit[s]++;
          trace = {trace, "h"};
          if (lat > worst_hit) worst_hit = lat;
        end else if (lat < longint'(MISS_MIN)) begin
          late[s]++;
          trace = {trace, "l"};
        end else begin
          miss[s]++;
          trace = {trace, "m"};
        end
      end
      $display("PERF perf_prefetch: stream %0d trace (line %0d on): %s", s, SKIP, trace);
      $display("PERF perf_prefetch: stream %0d lines lost (not hit) %s", s, crossing_costs(trace));
      tot_hit += hit[s];
      tot_late += late[s];
      tot_miss += miss[s];
      tot += hit[s] + late[s] + miss[s];
      msg = $sformatf(
        "stream %0d (port %0d): %0d of %0d reads hit",
        s,
        s % int'(NP),
        hit[s],
        hit[s] + late[s] + miss[s]
      );
      $display("PERF perf_prefetch: %s (%0.1f%%), %0d late, %0d misses", msg,
               100.0 * real'(hit[s]) / real'(hit[s] + late[s] + miss[s]), late[s], miss[s]);
    end
    rate = (tot > 0) ? real'(tot_hit) / real'(tot) : 0.0;
    reg_read(R_HIT, c_hit);
    reg_read(R_MISS, c_miss);
    reg_read(R_PF_ISSUED, c_issued);
    reg_read(R_PF_USEFUL, c_useful);
    reg_read(R_PF_LATE, c_late);
    reg_read(R_PF_DROP, c_drop);
    msg = $sformatf(
      "hits %0d misses %0d, prefetches issued %0d useful %0d late %0d",
      c_hit,
      c_miss,
      c_issued,
      c_useful,
      c_late
    );
    $display("PERF perf_prefetch: counters: %s, dropped events %0d", msg, c_drop);
    msg = $sformatf(
      "%0d of %0d reads after each stream's first %0d lines hit (%0.1f%%)",
      tot_hit,
      tot,
      SKIP,
      100.0 * rate
    );
    $display("PERF perf_prefetch: %s; %0d late, %0d misses; hit: <= %0d cycles %s%0d, %s%0.0f%%)",
             msg, tot_late, tot_miss, HIT_MAX, "AR to first R, slowest hit ", worst_hit,
             "(target >= ", 100.0 * TARGET);
    layout = (place == 1) ? "random placement" : "own layout";
    $display("PERF perf_prefetch: AxUSER hint %0d, stop boundary 4 KiB, PF_MSHR_RESERVE %0d, %s",
             hint, rd, layout);
    check(tot == int'(N_STREAMS * (N_LINES - SKIP)), $sformatf("%0d reads measured", tot));
    check(rate >= TARGET, $sformatf(
          "prefetch hit rate %0.1f%% below %0.0f%%", 100.0 * rate, 100.0 * TARGET));
  endtask
endclass
