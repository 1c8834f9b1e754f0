// -----------------------------------------------------------------------------------------------
// axl_test_pwr_cg -- idle clock gating of the banks, enabled and disabled (PWR_CTRL.CG_DIS;
// Way power gating chapter, Idle clock gating).
// Function : prefetcher off, no backpressure, DRAM model latency fixed, no reordering. The same
//            measurement with gating enabled (reset) and then disabled, on lines of their own
//            (the same bank and set pattern):
//              - a quiet window of Q cycles: every bank's CG_GATED_CYCLES grows by at least
//                Q - GATE_SLACK with gating enabled, by 0 with it disabled;
//              - unloaded read misses, one at a time after a quiet window: AR to first R;
//              - unloaded read hits of the same lines, one at a time after a quiet window (the
//                gate closed when the AR arrives): AR to first R, at most 9 cycles on Gateway;
//              - a burst of random whole-line hits from every port (resident lines): the cycles
//                from the first AR to the last R, and the R beats per cycle.
//            Each single-access latency must be the same with gating enabled and disabled
//            (the chapter: no path gains a cycle), the burst within BURST_TOL; data checked by
//            the scoreboards throughout.
// Latency  : DRAM model latency 50 cycles, no reordering.
// Handshake: APB through axl_pwr_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_pwr_cg extends axl_test_pwr_base;
  localparam int unsigned Q = 2000;  // quiet window
  localparam int unsigned GATE_SLACK = 64;  // cycles the gate may stay open in a quiet window
  localparam int unsigned N_SINGLE = 8;  // single accesses per port
  localparam int unsigned N_BURST = 48;  // burst reads per port
  localparam int unsigned HIT_TARGET = 9;  // Gateway read-hit latency (requirements)
  localparam real BURST_TOL = 0.02;  // burst duration, enabled against disabled
  localparam bit [39:0] BASE_ON = 40'h00_0A00_0000;
  localparam bit [39:0] BASE_OFF = 40'h00_0B00_0000;

  longint miss_lat[2][$];  // [gating disabled][access]
  longint hit_lat[2][$];
  longint burst_cyc[2];
  real    burst_bw[2];

  function new(axl_env e);
    super.new(e, "pwr_cg");
    max_cycles = 1000000;
  endfunction

  // CG_GATED_CYCLES of every bank over a quiet window of Q cycles
  task quiet_window(bit dis, string what);
    bit [31:0] g0[AXL_MAX_BANKS];
    bit [31:0] g1[AXL_MAX_BANKS];
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) pctl.gated_cycles(b, g0[b]);
    env.wait_cycles(Q);
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) pctl.gated_cycles(b, g1[b]);
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      if (dis) begin
        check(g1[b] == g0[b], $sformatf(
              "%s: bank %0d CG_GATED_CYCLES %0d -> %0d with gating disabled", what, b, g0[b], g1[b]
              ));
      end else begin
        check(g1[b] - g0[b] + GATE_SLACK >= Q, $sformatf(
              "%s: bank %0d gated %0d of %0d quiet cycles", what, b, g1[b] - g0[b], Q));
        if (g1[b] != g0[b]) axl_cov_points::pwr(axl_cov_points::PW_CG_CLOSED);
      end
    end
    $display("%s: %s: CG_GATED_CYCLES of bank 0 %0d -> %0d over %0d quiet cycles", name, what,
             g0[0], g1[0], Q);
  endtask

  // Line k of port p in the region at base (the same bank and set pattern in both regions)
  function bit [39:0] line_addr(bit [39:0] base, int p, int k);
    return base + 40'(p) * 40'h1_0000 + 40'(k) * 40'h440;
  endfunction

  // One read alone after a quiet spell; its AR to first R
  task single(bit [39:0] a, int p, int id, output longint lat);
    axl_axi_txn t;
    env.wait_cycles(40);
    t = mk(1'b0, p, id, a, 0, max_size, AXL_BURST_INCR);
    env.send(t);
    wait (t.closed);
    lat = read_latency(t);
  endtask

  task measure(bit dis, bit [39:0] base);
    longint     lat;
    axl_axi_txn ts[$];
    axl_axi_txn t;
    longint     t_first;
    longint     t_last;
    longint     beats0;
    longint     beats1;
    string      what;
    what = dis ? "gating disabled" : "gating enabled";
    pctl.cg_set(dis);
    env.wait_cycles(8);
    quiet_window(dis, what);
    for (int p = 0; p < int'(NP); p++) begin
      for (int k = 0; k < int'(N_SINGLE); k++) begin
        single(line_addr(base, p, k), p, k, lat);
        miss_lat[dis].push_back(lat);
      end
    end
    for (int p = 0; p < int'(NP); p++) begin
      for (int k = 0; k < int'(N_SINGLE); k++) begin
        single(line_addr(base, p, k), p, k, lat);
        hit_lat[dis].push_back(lat);
        if (PRESET_NAME == "gateway") begin
          check(
            lat <= HIT_TARGET, $sformatf(
            "%s: read-hit latency %0d cycles on port %0d (target <= %0d)", what, lat, p, HIT_TARGET
            ));
        end
      end
    end
    // warm the burst lines, quiet, then the burst
    for (int p = 0; p < int'(NP); p++) begin
      for (int k = 0; k < 16; k++) begin
        t = mk_line(1'b0, p, k % 8, line_addr(base + 40'h80_0000, p, k));
        env.send_throttled(t, 16);
      end
    end
    env.wait_idle();
    env.wait_cycles(200);
    beats0 = 0;
    foreach (env.s_rbeats[p]) beats0 += longint'(env.s_rbeats[p]);
    for (int p = 0; p < int'(NP); p++) begin
      for (int k = 0; k < int'(N_BURST); k++) begin
        t = mk_line(1'b0, p, k % 16, line_addr(base + 40'h80_0000, p, (k * 5) % 16));
        ts.push_back(t);
      end
    end
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        for (int k = 0; k < int'(N_BURST); k++) env.send_throttled(ts[pp*N_BURST+k], 32);
      join_none
    end
    foreach (ts[i]) wait (ts[i].closed);
    t_first = ts[0].t_addr;
    t_last = 0;
    foreach (ts[i]) begin
      if (ts[i].t_addr < t_first) t_first = ts[i].t_addr;
      if (ts[i].t_done > t_last) t_last = ts[i].t_done;
    end
    beats1 = 0;
    foreach (env.s_rbeats[p]) beats1 += longint'(env.s_rbeats[p]);
    burst_cyc[dis] = t_last - t_first;
    burst_bw[dis] = real'(beats1 - beats0) / real'(burst_cyc[dis]);
    $display("%s: %s: burst of %0d line reads in %0d cycles, %0.3f R beats per cycle", name, what,
             ts.size(), burst_cyc[dis], burst_bw[dis]);
  endtask

  virtual task body();
    real d;
    pf_enable(1'b0);
    set_backpressure(100, 100, 0);
    set_dram(50, 1'b0, 100);
    measure(1'b0, BASE_ON);
    measure(1'b1, BASE_OFF);
    pctl.cg_set(1'b0);
    foreach (miss_lat[0][i]) begin
      check(miss_lat[0][i] == miss_lat[1][i], $sformatf(
            "read miss %0d: %0d cycles with gating enabled, %0d disabled",
            i,
            miss_lat[0][i],
            miss_lat[1][i]
            ));
      check(hit_lat[0][i] == hit_lat[1][i], $sformatf(
            "read hit %0d: %0d cycles with gating enabled, %0d disabled",
            i,
            hit_lat[0][i],
            hit_lat[1][i]
            ));
    end
    d = real'(burst_cyc[0] - burst_cyc[1]) / real'(burst_cyc[1]);
    if (d < 0.0) d = -d;
    check(d <= BURST_TOL, $sformatf(
          "hit burst: %0d cycles with gating enabled, %0d disabled (tolerance %0.1f%%)",
          burst_cyc[0],
          burst_cyc[1],
          100.0 * BURST_TOL
          ));
    $display("PERF pwr_cg: read-hit latency %0d (enabled) %0d (disabled), read miss %0d %0d, %s",
             hit_lat[0][0], hit_lat[1][0], miss_lat[0][0], miss_lat[1][0],
             $sformatf("hit burst %0.3f %0.3f R beats per cycle", burst_bw[0], burst_bw[1]));
    pwr_final_checks();
  endtask
endclass
