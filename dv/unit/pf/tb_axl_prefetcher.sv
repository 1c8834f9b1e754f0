// -----------------------------------------------------------------------------------------------
// tb_axl_prefetcher -- self-checking unit test of the stream prefetcher against a model.
// Function : drives the bank event inputs, bank ready and pause and the configuration of
//            axl_prefetcher directly and checks it against axl_pf_model, written from the
//            specification: after every event the unit settles and the multiset of requests the
//            banks took (line, partition, bank from the XOR hash) must equal the model's;
//            stream_valid_o / stream_depth_o follow the model's stream table cycle by cycle at
//            one constant latency (measured on the first event); evt_drop_o counts the events
//            the model's event queues drop. Directed: allocation by filter and hint, NOPF,
//            filter depth, 4 KiB stop and follow, stop boundary and hint 3, page continuation,
//            depth raise and steal, replacement, intake with every bank sending each cycle,
//            issue rate, pause, refusal (the stream's next line stays, nothing behind it issues,
//            a line the demand passed is taken without advancing, pf_enable = 0 keeps a shown
//            request), credit (one take per ready pulse), urgency order (the stream whose next
//            line is nearest its last demand line first). Random: walker streams with noise,
//            events from several banks at once, random ready, pause, pf_enable, boundary and
//            hash masks; back-to-back bursts checked by bounds; reset under traffic. Gateway,
//            or +define+AXL_CONTROLLER / AXL_MIDPOINT.
// Latency  : not applicable (testbench); a cycle watchdog ends a hang with TEST FAILED.
// -----------------------------------------------------------------------------------------------
`include "axl_pf_model.sv"

module tb_axl_prefetcher;
  import axl_pkg::*;

`ifdef AXL_CONTROLLER
  localparam axl_cfg_t Cfg = AXL_CFG_CONTROLLER;
  localparam string Preset = "controller";
`elsif AXL_MIDPOINT
  localparam axl_cfg_t Cfg = AXL_CFG_MIDPOINT;
  localparam string Preset = "midpoint";
`else
  localparam axl_cfg_t Cfg = AXL_CFG_GATEWAY;
  localparam string Preset = "gateway";
`endif

  localparam int NB = int'(Cfg.num_banks);
  localparam int NS = int'(Cfg.num_streams);
  localparam int Budget = int'(Cfg.pf_budget);
  localparam int D0 = Budget / NS;
  localparam int MaxStreams = 16;  // AXL_MAX_STREAMS of the specification
  localparam int DepthW = 7;  // AXL_PF_DEPTH_W of the specification
  localparam int MaxDepth = 32;  // AXL_PF_MAX_DEPTH of the specification
  localparam int NChoose = (NB >= 2) ? 2 : 1;  // streams chosen a cycle (per pair of banks)
  localparam int Open = 1 << 20;  // room of a bank that drains
  localparam int Quiet = 24;  // cycles without a request that end a settle
  localparam int SettleMax = 3000;
  localparam int MaxLat = 8;
  localparam longint Watchdog = 2000000;
  localparam int NRandom = (NS >= 16) ? 1600 : 900;
  localparam int NBurst = 400;

  // ---------------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  axl_reg_cfg_t                              cfg;
  logic         [NB-1:0]                     evt_valid;
  axl_pf_evt_t  [NB-1:0]                     evt;
  logic         [NB-1:0]                     req_valid;
  axl_pf_req_t  [NB-1:0]                     req;
  logic         [NB-1:0]                     req_ready;
  logic         [NB-1:0]                     pause;
  logic         [AXL_BANK_IDX_W:0]           evt_drop;
  logic         [MaxStreams-1:0]             stream_valid;
  logic         [MaxStreams-1:0][DepthW-1:0] stream_depth;

  axl_prefetcher #(
    .Cfg(Cfg)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cfg_i         (cfg),
    .evt_valid_i   (evt_valid),
    .evt_i         (evt),
    .req_valid_o   (req_valid),
    .req_o         (req),
    .req_ready_i   (req_ready),
    .pause_i       (pause),
    .evt_drop_o    (evt_drop),
    .stream_valid_o(stream_valid),
    .stream_depth_o(stream_depth)
  );

  // ---------------------------------------------------------------------------------------------
  // Error reporting
  // ---------------------------------------------------------------------------------------------
  int errors = 0;
  string section = "reset";

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("[%0d] ERROR (%s): %s", cyc, section, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model and testbench state
  // ---------------------------------------------------------------------------------------------
  axl_pf_model model;
  axl_pf_model::req_t exp_q[$];  // requests the model expects since the last compare
  axl_pf_model::req_t obs_q[$];  // request handshakes seen since the last compare
  longint drops_exp;
  longint drops_obs;
  longint drops_total;  // events dropped over the whole run (expected)
  bit issued_since_reset[longint];  // lines handshaked since the last reset
  bit model_on;  // lockstep comparison of the stream table
  bit burst_on;  // the monitor records the streams' ranges after each event (burst check)
  int lat = -1;  // cycles from an event's edge to its effect on stream_valid_o/stream_depth_o
  bit cal_pending;
  longint cal_edge;
  longint mcyc;  // monitor edges since the reset release
  bit [NB-1:0] blocked;  // ready held low by the test
  int pulse_n[NB];  // cycles of ready still to give a blocked bank (credit case)
  bit [NB-1:0] pulse_on;  // ready of a blocked bank is such a cycle
  bit rand_ready;
  int hs_per_cycle[longint];  // request handshakes in each cycle that had some
  bit [NB-1:0] hold_v;
  axl_pf_req_t hold_p[NB];
  int lockstep_errors;

  // Model snapshots for the lockstep comparison, indexed by monitor edge modulo 64
  bit [MaxStreams-1:0] snap_valid[64];
  int snap_depth[64][MaxStreams];

  function automatic bit [38:0] key_of(axl_pf_model::req_t r);
    return {34'(r.la), 3'(r.part), 2'(r.bank)};
  endfunction

  function automatic string req_str(axl_pf_model::req_t r);
    return $sformatf("line %h part %0d bank %0d", r.la, r.part, r.bank);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Monitor: request handshakes, hold rule, drops, budget, lockstep stream table
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin : monitor
    axl_pf_model::req_t r;
    int n_hs;
    int sum;
    int idx;
    if (!rst_n) begin
      mcyc = 0;
      hold_v = '0;
    end else begin
      n_hs = 0;
      for (int b = 0; b < NB; b++) begin
        if (req_valid[b] && req_ready[b]) begin
          r.la = longint'(req[b].la);
          r.part = int'(req[b].part);
          r.bank = b;
          obs_q.push_back(r);
          issued_since_reset[r.la] = 1'b1;
          n_hs++;
          if (model.bank_of(r.la) != b) begin
            fail($sformatf(
                 "request for line %h on bank %0d, the hash gives bank %0d",
                 r.la,
                 b,
                 model.bank_of(
                   r.la
                 )
                 ));
          end
        end
        if (blocked[b] && req_ready[b] && !pulse_on[b]) fail("ready driven while blocked");
        // valid and payload held until ready, whatever pf_enable does
        if (hold_v[b]) begin
          if (!req_valid[b]) fail($sformatf("bank %0d: request valid dropped before ready", b));
          else if (req[b] != hold_p[b])
            fail($sformatf("bank %0d: payload changed before ready", b));
        end
        hold_v[b] = req_valid[b] && !req_ready[b];
        hold_p[b] = req[b];
      end
      if (n_hs > 0) hs_per_cycle[cyc] = n_hs;
      drops_obs += longint'(evt_drop);
      // the model's event queues take this edge's events (after the take of this edge)
      begin
        bit v[4];
        axl_pf_model::evt_t e[4];
        int nd;
        for (int b = 0; b < 4; b++) begin
          v[b] = (b < NB) ? evt_valid[b] : 1'b0;
          e[b].kind = (b < NB) ? int'(evt[b].kind) : 0;
          e[b].la = (b < NB) ? longint'(evt[b].la) : 0;
          e[b].part = (b < NB) ? int'(evt[b].part) : 0;
          e[b].hint = (b < NB) ? int'(evt[b].hint) : 0;
        end
        nd = model.intake_step(v, e);
        drops_exp += longint'(nd);
        drops_total += longint'(nd);
        if (burst_on) lives_update();
        // calibration: the edge at which the model took the first event
        if (cal_pending && cal_edge < 0 && model.valid[0]) cal_edge = mcyc;
      end
      // budget invariant and unused entries
      sum = 0;
      for (int s = 0; s < MaxStreams; s++) begin
        if (s >= NS && (stream_valid[s] || stream_depth[s] != '0)) begin
          fail($sformatf("stream entry %0d at or above the stream count reads non-zero", s));
        end
        if (stream_valid[s]) begin
          sum += int'(stream_depth[s]);
          if (stream_depth[s] == '0 || int'(stream_depth[s]) > MaxDepth) begin
            fail($sformatf("stream %0d depth %0d outside 1..%0d", s, stream_depth[s], MaxDepth));
          end
        end
      end
      if (sum > Budget) fail($sformatf("depth sum %0d above the budget %0d", sum, Budget));
      // snapshot of the model after the events driven before this edge
      idx = int'(mcyc % 64);
      for (int s = 0; s < MaxStreams; s++) begin
        snap_valid[idx][s] = (s < NS) ? model.valid[s] : 1'b0;
        snap_depth[idx][s] = (s < NS && model.valid[s]) ? model.depth[s] : 0;
      end
      if (cal_pending && cal_edge >= 0 && stream_valid != '0) begin
        cal_pending = 1'b0;
        if (lat < 0) begin
          lat = int'(mcyc - cal_edge);
          $display("latency from an event to the stream table outputs: %0d cycles", lat);
          if (lat < 1 || lat > MaxLat) fail($sformatf("event latency %0d cycles", lat));
        end else if (lat != int'(mcyc - cal_edge)) begin
          fail($sformatf("event latency %0d cycles, was %0d", mcyc - cal_edge, lat));
        end
      end
      if (model_on && lat >= 0 && mcyc >= longint'(lat)) begin
        idx = int'((mcyc - longint'(lat)) % 64);
        for (int s = 0; s < MaxStreams; s++) begin
          if (stream_valid[s] != snap_valid[idx][s] ||
              (stream_valid[s] && int'(stream_depth[s]) != snap_depth[idx][s])) begin
            lockstep_errors++;
            fail($sformatf(
                 "stream %0d: valid %0d depth %0d, model valid %0d depth %0d",
                 s,
                 stream_valid[s],
                 stream_depth[s],
                 snap_valid[idx][s],
                 snap_depth[idx][s]
                 ));
          end
        end
      end
      mcyc++;
    end
  end

  // Ready: held low for blocked banks except for the cycles of pulse_n; random or high
  // otherwise (driven after each falling edge)
  always @(negedge clk) begin : ready_driver
    for (int b = 0; b < NB; b++) begin
      pulse_on[b] <= 1'b0;
      if (blocked[b]) begin
        req_ready[b] <= (pulse_n[b] > 0);
        if (pulse_n[b] > 0) begin
          pulse_on[b] <= 1'b1;
          pulse_n[b]--;
        end
      end else if (rand_ready) begin
        req_ready[b] <= ($urandom_range(99, 0) < 65);
      end else begin
        req_ready[b] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers (called at a falling edge; return at a falling edge)
  // ---------------------------------------------------------------------------------------------
  // The model takes the driven events at the next rising edge (monitor).
  task automatic drive_evt(int kind, longint la, int pt, int hint, bit [NB-1:0] mask);
    for (int b = 0; b < NB; b++) begin
      evt_valid[b] = mask[b];
      evt[b].kind = axl_pf_evt_e'(kind);
      evt[b].la = AXL_LA_W'(la);
      evt[b].part = AXL_PART_W'(pt);
      evt[b].hint = axl_hint_e'(hint);
    end
  endtask

  // Wait until the model's event queues are empty, then for the unit's table pipeline
  task automatic drain();
    int n;
    n = 0;
    while (!model.evq_empty() && n < 100) begin
      @(negedge clk);
      n++;
    end
    if (!model.evq_empty()) fail("the model's event queues did not drain");
    cycles(4);
  endtask

  task automatic idle_evt();
    evt_valid = '0;
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Room of every bank for the model's issue: paused banks and banks that refuse (ready held
  // low) take nothing, others drain
  function automatic void room(output int cap[4]);
    for (int b = 0; b < 4; b++) cap[b] = (b < NB && (pause[b] || blocked[b])) ? 0 : Open;
  endfunction

  // Let the model issue everything it wants with the given room; collect the requests
  function automatic void model_issue(int cap[4]);
    bit amb;
    model.issue_all(cfg.pf_enable, cap, amb);
    if (amb) fail("model issue ambiguous (testbench stimulus error)");
    while (model.issued.size() > 0) exp_q.push_back(model.issued.pop_front());
  endfunction

  // Wait until no request is handshaked and none waits on a bank that may take it, for Quiet
  // cycles
  task automatic settle();
    int quiet;
    int n;
    bit busy;
    quiet = 0;
    n = 0;
    while (quiet < Quiet) begin
      @(negedge clk);
      n++;
      busy = 1'b0;
      for (int b = 0; b < NB; b++) if (req_valid[b] && !blocked[b]) busy = 1'b1;
      quiet = busy ? 0 : quiet + 1;
      if (n > SettleMax) begin
        fail("the unit did not settle (requests keep coming or wait forever)");
        break;
      end
    end
  endtask

  // Compare the handshaked requests with the expected ones as multisets, then clear both
  function automatic void compare_reqs(string what);
    int cnt[bit [38:0]];
    int nbad;
    nbad = 0;
    foreach (exp_q[i]) begin
      if (cnt.exists(key_of(exp_q[i]))) cnt[key_of(exp_q[i])]++;
      else cnt[key_of(exp_q[i])] = 1;
    end
    foreach (obs_q[i]) begin
      if (!cnt.exists(key_of(obs_q[i])) || cnt[key_of(obs_q[i])] == 0) begin
        if (nbad++ < 4) fail($sformatf("%s: unexpected request %s", what, req_str(obs_q[i])));
      end else begin
        cnt[key_of(obs_q[i])]--;
      end
    end
    foreach (exp_q[i]) begin
      if (cnt[key_of(exp_q[i])] > 0) begin
        if (nbad++ < 8) fail($sformatf("%s: missing request %s", what, req_str(exp_q[i])));
        cnt[key_of(exp_q[i])] = 0;
      end
    end
    exp_q.delete();
    obs_q.delete();
  endfunction

  function automatic void compare_drops(string what);
    if (drops_obs != drops_exp) begin
      fail($sformatf("%s: %0d events dropped, expected %0d", what, drops_obs, drops_exp));
      drops_obs = drops_exp;
    end
  endfunction

  // One event on the banks of mask, then settle and compare everything. The unit takes the
  // copies of an event from several banks in successive cycles and may issue between them,
  // which the untimed model cannot order: every bank is paused while they are taken.
  task automatic ev_mask(int kind, longint la, int pt, int hint, bit [NB-1:0] mask, string what);
    int cap[4];
    bit [NB-1:0] p;
    bit multi;
    multi = !$onehot0(mask);
    p = pause;
    if (multi) begin
      pause = '1;
      cycles(2);
    end
    drive_evt(kind, la, pt, hint, mask);
    @(negedge clk);
    idle_evt();
    drain();
    pause = p;
    if (multi) cycles(2);
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs(what);
    compare_drops(what);
  endtask

  task automatic ev(int kind, longint la, int pt, int hint, string what);
    ev_mask(kind, la, pt, hint, NB'(1), what);
  endtask

  // Change pf_enable or pause at a settled point; lines held back issue on release
  task automatic set_ctrl(bit en, bit [NB-1:0] p, string what);
    int cap[4];
    cfg.pf_enable = en;
    pause = p;
    cycles(4);
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs(what);
  endtask

  // Reset the unit and the model together; the first event after it measures the latency
  task automatic do_reset(string what);
    section = what;
    evt_valid = '0;
    rst_n = 1'b0;
    cycles(3);
    model.reset();
    exp_q.delete();
    obs_q.delete();
    drops_exp = 0;
    drops_obs = 0;
    issued_since_reset.delete();
    rst_n = 1'b1;
    cycles(4);
  endtask

  task automatic calibrate(longint la);
    cal_pending = 1'b1;
    cal_edge = -1;
    ev(0, la, 1, 2, "first allocation");
    if (cal_pending) begin
      fail("no stream became valid after a MISS with the stream hint");
      cal_pending = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed parts
  // ---------------------------------------------------------------------------------------------
  localparam int KMiss = 0;
  localparam int KHitPf = 1;
  localparam int KHitInfl = 2;
  localparam int HDef = 0;
  localparam int HNopf = 1;
  localparam int HStream = 2;
  localparam int HRsvd = 3;

  function automatic longint pg(longint n);  // first line of page n
    return n * 64;
  endfunction

  task automatic directed_alloc();
    longint a;
    section = "allocation rules";
    // filter: a miss whose previous line missed recently allocates
    a = pg(3000) + 20;
    ev(KMiss, a, 2, HDef, "single miss");
    ev(KMiss, a + 1, 2, HDef, "miss after miss of the previous line");
    // NOPF events are ignored, so their line is not in the filter
    a = pg(3100) + 30;
    ev(KMiss, a, 3, HNopf, "NOPF miss");
    ev(KMiss, a + 1, 3, HDef, "miss after a NOPF miss");
    ev(KMiss, a + 2, 3, HNopf, "NOPF miss after a filter miss");
    // hits never allocate, even with the stream hint
    a = pg(3200) + 5;
    ev(KHitPf, a, 4, HStream, "HIT_PF with the stream hint");
    ev(KHitInfl, a + 1, 4, HStream, "HIT_INFL with the stream hint");
    ev(KMiss, a + 2, 4, HDef, "miss after hits");
    // hint 3 acts as the default
    a = pg(3300) + 40;
    ev(KMiss, a, 5, HRsvd, "hint 3 miss");
    ev(KMiss, a + 1, 5, HRsvd, "hint 3 miss after miss");
    // filter depth (twice the streams, at least 8): as many other misses push the line out
    a = pg(3400) + 1;
    ev(KMiss, a, 6, HDef, "miss to be aged out");
    for (int i = 0; i < int'(model.filter_len); i++) begin
      ev(KMiss, pg(3500 + 7 * i) + 9, 0, HDef, "filler");
    end
    ev(KMiss, a + 1, 6, HDef, "miss after the filter forgot");
    ev(KMiss, pg(3800) + 3, 7, HDef, "filter miss");
    for (int i = 0; i < int'(model.filter_len) - 1; i++) begin
      ev(KMiss, pg(3900 + 7 * i) + 9, 0, HDef, "filler");
    end
    ev(KMiss, pg(3800) + 4, 7, HDef, "miss with the line oldest in the filter");
  endtask

  task automatic directed_page();
    longint a;
    section = "page stop and follow";
    a = pg(4000) + 60;
    ev(KMiss, a, 1, HStream, "stream near a page end");
    ev(KHitPf, a + 1, 1, HDef, "demand in the last lines");
    ev(KHitPf, a + 3, 1, HDef, "demand at the last line");
    ev(KHitInfl, a + 4, 1, HDef, "demand crosses into the next page");
    ev(KHitPf, a + 5, 1, HDef, "demand in the next page");
    a = pg(4100) + 62;
    ev(KMiss, a, 2, HStream, "second stream near a page end");
    ev(KMiss, a + 3, 2, HDef, "miss two lines into the next page");
    ev(KHitPf, a + 10, 2, HDef, "demand beyond the window");
  endtask

  // Change the stop boundary at a settled point; streams stopped at the old one may go on
  task automatic set_boundary(int v, string what);
    int cap[4];
    cfg.pf_boundary = AXL_PF_BOUND_W'(v);
    model.boundary = v;
    cycles(4);
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs(what);
  endtask

  // Stop boundary, hint 3, page continuation
  task automatic directed_boundary();
    longint a;
    int s0;
    int d0;
    bit seen;
    section = "stop boundary and hint 3";
    // hint 3: a stream allocated by the filter near a 4 KiB end issues across it
    a = pg(50000) + 57;
    ev(KMiss, a, 1, HRsvd, "hint 3 miss");
    ev(KMiss, a + 1, 1, HRsvd, "hint 3 stream near a page end");
    for (int i = 2; i < 6; i++) ev(KHitInfl, a + i, 1, HRsvd, "hint 3 raise across the page end");
    // a default-hint demand of the same stream takes the permission away again
    ev(KHitPf, a + 6, 1, HDef, "hint 0 demand of a hint 3 stream");
    // a hint 3 stream stops at a 2 MiB boundary
    a = (longint'(3) << 15) - 4;
    ev(KMiss, a, 2, HRsvd, "hint 3 miss near 2 MiB");
    ev(KMiss, a + 1, 2, HRsvd, "hint 3 stream near a 2 MiB end");
    ev(KHitInfl, a + 2, 2, HRsvd, "hint 3 raise at a 2 MiB end");
    ev(KHitPf, a + 4, 2, HRsvd, "hint 3 demand across 2 MiB");
    // larger boundaries: hint 0 streams cross 4 KiB ends inside the region, stop at its end
    set_boundary(2, "boundary 16 KiB");
    a = pg(50100) + 60;
    ev(KMiss, a, 3, HStream, "stream at a 4 KiB end inside 16 KiB");
    ev(KHitInfl, a + 1, 3, HDef, "raise inside 16 KiB");
    a = pg(50200 + 3) + 61;  // pages 50200 to 50203 are one 16 KiB region
    ev(KMiss, a, 4, HStream, "stream at a 16 KiB end");
    ev(KHitInfl, a + 1, 4, HDef, "raise at a 16 KiB end");
    set_boundary(9, "boundary 2 MiB");
    a = (longint'(5) << 15) - 3;
    ev(KMiss, a, 5, HStream, "stream at a 2 MiB end");
    ev(KHitInfl, a + 1, 5, HDef, "raise at a 2 MiB end");
    set_boundary(0, "boundary 4 KiB");
    // continuation: a stream stopped at its page end goes on in the same entry with the same
    // depth when a demand lands on the first line of the next page, and issues at once
    section = "page continuation";
    a = pg(50300) + 56;
    ev(KMiss, a, 6, HStream, "stream before a page end");
    ev(KHitInfl, a + 1, 6, HDef, "raise before a page end");
    ev(KHitInfl, a + 2, 6, HDef, "raise before a page end");
    for (int i = 3; i < 8; i++) ev(KHitPf, a + i, 6, HDef, "demand up to the page end");
    s0 = -1;
    for (int i = 0; i < NS; i++) if (model.valid[i] && model.last[i] == a + 7) s0 = i;
    if (s0 < 0) begin
      fail("continuation: no stream at the page end (testbench)");
      return;
    end
    d0 = int'(stream_depth[s0]);
    drive_evt(KMiss, pg(50301), 6, HDef, NB'(1));
    @(negedge clk);
    idle_evt();
    seen = 1'b0;
    for (int c = 0; c < 12 && !seen; c++) begin
      foreach (obs_q[i]) if (obs_q[i].la == pg(50301) + 1) seen = 1'b1;
      @(negedge clk);
    end
    if (!seen) fail("continuation: no prefetch of the next page within 12 cycles of its demand");
    drain();
    if (!stream_valid[s0] || int'(stream_depth[s0]) != d0 || model.last[s0] != pg(50301)) begin
      fail($sformatf(
           "continuation: entry %0d valid %0d depth %0d (was %0d), model last %h",
           s0,
           stream_valid[s0],
           stream_depth[s0],
           d0,
           model.last[s0]
           ));
    end
    begin
      int cap[4];
      room(cap);
      model_issue(cap);
    end
    settle();
    compare_reqs("continuation into the next page");
  endtask

  // Depth raise to the maximum and beyond, stealing, allocation with an empty pool,
  // replacement of the least recently hit stream
  task automatic directed_depth();
    longint a[MaxStreams + 4];
    section = "depth and replacement";
    for (int s = 0; s < NS + 3; s++) a[s] = pg(6000 + 100 * s) + 2;
    for (int s = 0; s < 2; s++) begin
      ev(KMiss, a[s], s, HStream, "allocate");
      for (int i = 0; i < MaxDepth + 2; i++) begin
        a[s]++;
        ev(KHitInfl, a[s], s, HDef, "raise");
      end
    end
    // every further stream: allocation from whatever the pool holds, then raises steal
    for (int s = 2; s < NS + 3; s++) begin
      ev(KMiss, a[s], s % 8, HStream, "allocate with a small pool");
      for (int i = 0; i < 3; i++) begin
        a[s]++;
        ev(KHitInfl, a[s], s % 8, HDef, "raise by stealing");
      end
    end
    // hit the oldest streams again so that the replacement victim changes
    for (int s = 0; s < NS + 3; s++) begin
      if ((s % 3) == 0) begin
        a[s]++;
        ev(KHitPf, a[s], s % 8, HDef, "touch");
      end
    end
    for (int s = 0; s < 4; s++) ev(KMiss, pg(7900 + s) + 7, 1, HStream, "replace");
  endtask

  // Intake: every bank sends a distinct stream-hinted miss in each of NCyc cycles, with every
  // bank paused so that nothing issues in between. While a bank's queue has room no event is
  // dropped; once it is full, the drops are those of the model's queues. Afterwards the queued
  // events drain into the stream table (compared cycle by cycle) and the streams issue as the
  // model says.
  task automatic directed_intake();
    localparam int QDepthEv = 2;  // event queue entries per bank (specification)
    localparam int NCyc = 3 * QDepthEv;
    int cap[4];
    longint d0;
    section = "event intake";
    if (NB == 1) return;
    pause = '1;
    cycles(2);
    d0 = drops_obs;
    for (int c = 0; c < NCyc; c++) begin
      for (int b = 0; b < NB; b++) begin
        evt_valid[b] = 1'b1;
        evt[b].kind = AXL_PF_EVT_MISS;
        evt[b].la = AXL_LA_W'(pg(1000 * (c * NB + b + 1)) + 5);
        evt[b].part = AXL_PART_W'(b);
        evt[b].hint = AXL_HINT_STREAM;
      end
      @(negedge clk);
      // cycle c's events were offered at the edge just passed: the queues had room for them
      // in the first QDepthEv cycles
      if (c < QDepthEv && drops_obs != d0) begin
        fail($sformatf("intake: %0d events dropped in cycle %0d, queues had room", drops_obs - d0, c
             ));
      end
    end
    idle_evt();
    drain();
    if (drops_obs == d0) fail("intake: no event dropped with every queue full");
    compare_drops("every bank sending each cycle");
    pause = '0;
    cycles(2);
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs("issue after the intake burst");
  endtask

  // Issue rate: all streams trained with pf_enable low, then enabled. One stream is chosen a
  // cycle per pair of banks (per bank with two banks, one with one bank); a bank's request
  // register takes a new request at most every second cycle (the take frees it at the edge after
  // the handshake), and a stream issues its next line only after the take of its previous one is
  // applied and its candidate renewed (at most one line every four cycles). The whole set issues
  // within the largest of those bounds plus the wait of one round-robin round.
  task automatic directed_issue_rate();
    int per_bank[4];
    int per_stream[longint];
    int busiest;
    int longest;
    int bound;
    longint t0;
    longint t_last;
    section = "issue rate";
    set_ctrl(1'b0, '0, "disable");
    for (int i = 0; i < NS; i++) ev(KMiss, pg(20000 + 10 * i) + 3, i % 8, HStream, "train");
    cfg.pf_enable = 1'b1;
    t0 = cyc;
    begin
      int cap[4];
      room(cap);
      model_issue(cap);
    end
    for (int b = 0; b < 4; b++) per_bank[b] = 0;
    foreach (exp_q[i]) begin
      per_bank[exp_q[i].bank]++;
      if (per_stream.exists(exp_q[i].la >> 6)) per_stream[exp_q[i].la>>6]++;
      else per_stream[exp_q[i].la>>6] = 1;
    end
    busiest = 0;
    for (int b = 0; b < 4; b++) if (per_bank[b] > busiest) busiest = per_bank[b];
    longest = 0;
    foreach (per_stream[k]) if (per_stream[k] > longest) longest = per_stream[k];
    bound = (exp_q.size() + NChoose - 1) / NChoose;
    if (2 * busiest > bound) bound = 2 * busiest;
    if (4 * longest > bound) bound = 4 * longest;
    t_last = t0;
    while (obs_q.size() < exp_q.size() && cyc < t0 + 4000) begin
      @(posedge clk);
      #0;
      if (obs_q.size() > 0) t_last = cyc;
    end
    settle();
    compare_reqs("issue after enable");
    foreach (hs_per_cycle[c]) begin
      if (c >= t0 && hs_per_cycle[c] > NChoose && !rand_ready) begin
        // with every bank ready at once, each choice is taken the cycle after it
        fail($sformatf("issue: %0d requests taken in one cycle", hs_per_cycle[c]));
      end
    end
    if (t_last - t0 > longint'(bound + NS + 8)) begin
      fail($sformatf(
           "issue: the requests took %0d cycles, bound %0d (%0d requests, busiest bank %0d)",
           t_last - t0,
           bound + NS + 8,
           exp_q.size(),
           busiest
           ));
    end
    hs_per_cycle.delete();
  endtask

  // Pause: a paused bank is given no new request; the stream stops at its first line there
  task automatic directed_pause();
    longint a;
    int pb;
    int cap[4];
    section = "pause";
    a = pg(30000) + 10;
    pb = model.bank_of(a + 2);
    set_ctrl(1'b1, NB'(1) << pb, "pause one bank");
    ev(KMiss, a, 3, HStream, "allocate with a bank paused");
    ev(KHitInfl, a + 1, 3, HDef, "raise with a bank paused");
    set_ctrl(1'b1, '0, "release the pause");
    a = pg(30100) + 10;
    set_ctrl(1'b1, '1, "pause all banks");
    ev(KMiss, a, 4, HStream, "allocate with all banks paused");
    set_ctrl(1'b1, '0, "release all");
  endtask

  // First line of a stream's window (last + 1 to last + depth) that is in bank bb, or -1
  function automatic longint first_in_bank(longint last, int depth, int bb);
    for (int i = 1; i <= depth; i++) if (model.bank_of(last + i) == bb) return last + i;
    return -1;
  endfunction

  // A start line whose first line after it is on another bank than bb and whose window of
  // depth lines has a line on bank bb (so that the stream issues, then waits on bb)
  function automatic longint start_for(longint from, int depth, int bb);
    longint a;
    a = from;
    for (int t = 0; t < 256; t++) begin
      if (NB == 1 || model.bank_of(a + 1) != bb) begin
        if (first_in_bank(a, depth, bb) > a + 1 || NB == 1) return a;
      end
      a += 64;
    end
    return -1;
  endfunction

  // Refusal: a bank that does not take a request keeps its stream's next line there; the
  // stream issues nothing behind it (its next line does not advance) until the bank takes it.
  // A request whose line the demand then passes is still taken (valid is held until ready) but
  // moves nothing: the stream goes on from the line after its demand. With pf_enable low a
  // request already shown stays until the bank takes it, and nothing else is issued.
  task automatic directed_refusal();
    longint a;
    longint p;
    int bb;
    int cap[4];
    axl_pf_model::req_t rq;
    section = "refusal";
    bb = NB - 1;
    a = start_for(pg(40000) + 1, int'(model.d0), bb);
    if (a < 0) begin
      fail("refusal: no suitable start line (testbench)");
      return;
    end
    blocked = '0;
    blocked[bb] = 1'b1;
    cycles(2);
    // allocation: the stream issues up to its first line on bank bb, which waits there
    ev(KMiss, a, 5, HStream, "allocate, one bank refuses");
    p = first_in_bank(a, int'(model.d0), bb);
    if (!req_valid[bb]) fail("refusal: no request waits on the bank that refuses");
    else if (longint'(req[bb].la) != p) begin
      fail($sformatf("refusal: waiting request line %h, expected %h", req[bb].la, p));
    end
    // a raise on a line before the waiting one: still nothing behind the waiting line
    if (p > a + 1) begin
      ev(KHitInfl, a + 1, 5, HDef, "raise while refused");
      if (!req_valid[bb] || longint'(req[bb].la) != p) fail("refusal: the waiting request moved");
    end
    // the bank takes it: the stream goes on from that line (the model stopped there)
    blocked[bb] = 1'b0;
    cycles(2);
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs("refusal released");
    // the demand passes a waiting line: taken later, it moves nothing
    section = "refusal, demand passes";
    a = start_for(pg(40200) + 1, int'(model.d0), bb);
    blocked[bb] = 1'b1;
    cycles(2);
    ev(KMiss, a, 6, HStream, "allocate, one bank refuses");
    p = first_in_bank(a, int'(model.d0), bb);
    if (!req_valid[bb] || longint'(req[bb].la) != p) fail("refusal: no request waits (2)");
    // a demand on the waiting line's successor: the stream's next becomes that line + 1
    ev(KHitPf, p + 1, 6, HDef, "demand past the waiting line");
    if (!req_valid[bb] || longint'(req[bb].la) != p) fail("refusal: the waiting request moved");
    // lines after the demand not on bank bb went out; release: the stale one is taken too
    blocked[bb] = 1'b0;
    cycles(2);
    rq.la = p;
    rq.part = 6;
    rq.bank = bb;
    exp_q.push_back(rq);
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs("refusal, stale request taken");
    // pf_enable falls while a request waits: it stays until taken, nothing else issues
    section = "refusal, disable";
    a = start_for(pg(40400) + 1, int'(model.d0), bb);
    blocked[bb] = 1'b1;
    cycles(2);
    ev(KMiss, a, 7, HStream, "allocate, one bank refuses");
    p = first_in_bank(a, int'(model.d0), bb);
    obs_q.delete();
    exp_q.delete();
    cfg.pf_enable = 1'b0;
    cycles(6);
    if (!req_valid[bb] || longint'(req[bb].la) != p) fail("refusal: request withdrawn on disable");
    blocked[bb] = 1'b0;
    cycles(12);
    if (obs_q.size() != 1 || obs_q[0].la != p) begin
      fail($sformatf(
           "refusal: %0d requests taken after disable, expected the waiting one", obs_q.size()));
    end
    obs_q.delete();
    model.next[model_stream(a+1)] = p + 1;  // the bank took it: next advanced
    set_ctrl(1'b1, '0, "enable again");
  endtask

  // Stream of the model whose last line is la (after its event)
  function automatic int model_stream(longint la);
    for (int s = 0; s < NS; s++) if (model.valid[s] && model.last[s] == la - 1) return s;
    for (int s = 0; s < NS; s++) if (model.valid[s] && model.last[s] == la) return s;
    fail($sformatf("no model stream at line %h (testbench)", la));
    return 0;
  endfunction

  // Credit: each cycle of ready takes one request, each take advances its stream by one line:
  // after k single-cycle ready pulses a refusing bank has taken exactly the stream's first k
  // lines there (the model issues with room k on that bank).
  task automatic directed_credit();
    longint a;
    int bb;
    int k;
    int cap[4];
    section = "credit";
    bb = NB - 1;
    a = pg(41000) + 1;
    // a deep stream trained with prefetching off, then one bank refuses
    set_ctrl(1'b0, '0, "disable");
    ev(KMiss, a, 2, HStream, "allocate");
    for (int i = 1; i <= 10; i++) ev(KHitInfl, a + i, 2, HDef, "raise");
    blocked = '0;
    blocked[bb] = 1'b1;
    set_ctrl(1'b1, '0, "enable with one bank refusing");
    k = (NB == 1) ? 3 : 2;
    for (int i = 0; i < k; i++) begin
      // one cycle of ready once a request waits there
      for (int c = 0; c < 40 && !req_valid[bb]; c++) cycles(1);
      if (!req_valid[bb]) fail("credit: no request waits on the refusing bank");
      pulse_n[bb] = 1;
      cycles(4);
    end
    room(cap);
    cap[bb] = k;
    model_issue(cap);
    settle();
    compare_reqs("credit pulses");
    blocked[bb] = 1'b0;
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs("credit released");
  endtask

  // Urgency: with every bank paused, stream B issues its window and is raised (its next line is
  // then several lines ahead of its demand) and stream A is allocated (next line right after its
  // demand). On release A's line goes first, then B's; with equal distance the streams take
  // turns (checked by the issue rate part and the bursts).
  task automatic directed_urgency();
    longint a;
    longint b;
    int sb;
    int ahead_b;
    int cap[4];
    longint t_a;
    longint t_b;
    section = "urgency order";
    set_ctrl(1'b1, '0, "start");
    b = pg(42000) + 1;
    ev(KMiss, b, 1, HStream, "stream B");
    set_ctrl(1'b1, '1, "pause every bank");
    ev(KHitInfl, b + 1, 1, HDef, "raise B");
    ev(KHitInfl, b + 2, 1, HDef, "raise B");
    sb = model_stream(b + 2);
    ahead_b = int'(model.next[sb] - model.last[sb]);
    a = pg(42100) + 1;
    ev(KMiss, a, 2, HStream, "stream A");
    if (ahead_b <= 1) fail("urgency: stream B not ahead (testbench)");
    pause = '0;
    t_a = -1;
    t_b = -1;
    for (int c = 0; c < 40 && (t_a < 0 || t_b < 0); c++) begin
      @(posedge clk);
      #0;
      foreach (obs_q[i]) begin
        if (t_a < 0 && obs_q[i].la == a + 1) t_a = cyc;
        if (t_b < 0 && obs_q[i].la == model.next[sb]) t_b = cyc;
      end
    end
    if (t_a < 0 || t_b < 0) fail("urgency: the two first lines were not taken");
    else if (t_a > t_b) begin
      fail($sformatf(
           "urgency: line %0d ahead taken at %0d before line 1 ahead at %0d", ahead_b, t_b, t_a));
    end
    room(cap);
    model_issue(cap);
    settle();
    compare_reqs("urgency");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random parts
  // ---------------------------------------------------------------------------------------------
  localparam int NW = NS + 3;  // walkers: more than streams, so streams are replaced
  longint wpos[NW];
  int wpart[NW];

  function automatic longint region(int w);
    return longint'(w + 1) << 26;
  endfunction

  function automatic void walkers_init();
    for (int w = 0; w < NW; w++) begin
      wpos[w] = region(w) + longint'($urandom_range(300, 0)) * 64 + longint'($urandom_range(63, 0));
      wpart[w] = $urandom_range(7, 0);
    end
  endfunction

  function automatic void gen_event(output int kind, output longint la, output int pt,
                                    output int hint);
    int r;
    int w;
    r = $urandom_range(99, 0);
    if (r < 85) begin
      w = $urandom_range(NW - 1, 0);
      r = $urandom_range(99, 0);
      if (r < 62) wpos[w] += 1;
      else if (r < 78) wpos[w] += longint'($urandom_range(4, 2));
      else if (r < 86) wpos[w] += longint'($urandom_range(14, 5));
      else if (r < 92) wpos[w] -= longint'($urandom_range(3, 0));
      else if (r < 96) wpos[w] = (wpos[w] | 63) - longint'($urandom_range(2, 0));
      else
        wpos[w] = region(
          w
        ) + longint'($urandom_range(
          300, 0
        )) * 64 + longint'($urandom_range(
          63, 0
        ));
      la = wpos[w];
      pt = ($urandom_range(9, 0) == 0) ? $urandom_range(7, 0) : wpart[w];
    end else begin
      la = (longint'(1) << 33) + longint'($urandom);
      pt = $urandom_range(7, 0);
    end
    r = $urandom_range(99, 0);
    kind = (r < 45) ? KMiss : ((r < 70) ? KHitPf : KHitInfl);
    r = $urandom_range(99, 0);
    hint = (r < 72) ? HDef : ((r < 82) ? HStream : ((r < 92) ? HNopf : HRsvd));
  endfunction

  function automatic bit [NB-1:0] rand_mask();
    bit [NB-1:0] m;
    if (NB == 1 || $urandom_range(99, 0) < 75) return NB'(1) << $urandom_range(NB - 1, 0);
    m = NB'($urandom);
    if (m == '0) m = '1;
    return m;
  endfunction

  // Settled random events with random duplicates, ready, pause and pf_enable
  task automatic random_settled(int n, string what);
    int kind;
    longint la;
    int pt;
    int hint;
    bit [NB-1:0] p;
    section = what;
    walkers_init();
    rand_ready = 1'b1;
    for (int i = 0; i < n; i++) begin
      gen_event(kind, la, pt, hint);
      ev_mask(kind, la, pt, hint, rand_mask(), what);
      if ($urandom_range(99, 0) < 8) begin
        p = ($urandom_range(99, 0) < 50) ? '0 : (NB'(1) << $urandom_range(NB - 1, 0));
        set_ctrl(cfg.pf_enable, p, "pause change");
      end
      if ($urandom_range(99, 0) < 3 || (!cfg.pf_enable && $urandom_range(99, 0) < 15)) begin
        set_ctrl(!cfg.pf_enable, pause, "pf_enable change");
      end
      if ($urandom_range(99, 0) < 2) begin
        set_boundary(($urandom_range(3, 0) == 0) ? 9 : $urandom_range(3, 0), "boundary change");
      end
    end
    set_ctrl(1'b1, '0, "end of random part");
    set_boundary(0, "end of random part");
    rand_ready = 1'b0;
  endtask

  // Back-to-back events (one or none a cycle, duplicates): the stream table is compared cycle
  // by cycle; requests must come from some stream's allowed range, and at the end every
  // stream has issued its whole window
  longint life_lo[int];
  longint life_hi[int];
  int life_part[int];

  function automatic void lives_update();
    int id;
    for (int s = 0; s < NS; s++) begin
      if (!model.valid[s]) continue;
      id = model.life[s];
      if (!life_lo.exists(id)) begin
        life_lo[id] = model.last[s] + 1;
        life_hi[id] = model.last[s];
        life_part[id] = model.part[s];
      end
      if (model.bound(s) > life_hi[id]) life_hi[id] = model.bound(s);
    end
  endfunction

  task automatic random_burst(int n, bit with_reset, string what);
    int kind;
    longint la;
    int pt;
    int hint;
    int covered;
    bit ok;
    int seen[longint];
    section = what;
    walkers_init();
    life_lo.delete();
    life_hi.delete();
    life_part.delete();
    rand_ready = 1'b1;
    burst_on = 1'b1;
    for (int i = 0; i < n; i++) begin
      if ($urandom_range(99, 0) < 80) begin
        gen_event(kind, la, pt, hint);
        drive_evt(kind, la, pt, hint, rand_mask());
      end else begin
        idle_evt();
      end
      if ($urandom_range(99, 0) < 5) pause = NB'($urandom);
      if ($urandom_range(99, 0) < 20) pause = '0;
      @(negedge clk);
      if (with_reset && i == n / 2) begin
        // reset under traffic: the unit and the model restart from an empty table
        idle_evt();
        do_reset({what, " (after reset)"});
        life_lo.delete();
        life_hi.delete();
        life_part.delete();
        obs_q.delete();
      end
    end
    idle_evt();
    pause = '0;
    drain();
    burst_on = 1'b0;
    settle();
    rand_ready = 1'b0;
    compare_drops(what);
    foreach (obs_q[i]) begin
      ok = 1'b0;
      foreach (life_lo[id]) begin
        if (obs_q[i].la >= life_lo[id] && obs_q[i].la <= life_hi[id] &&
            obs_q[i].part == life_part[id]) begin
          ok = 1'b1;
          break;
        end
      end
      if (!ok) fail($sformatf("burst: request %s outside every stream's range", req_str(obs_q[i])));
      if (seen.exists(obs_q[i].la)) seen[obs_q[i].la]++;
      else seen[obs_q[i].la] = 1;
    end
    foreach (seen[l]) begin
      covered = 0;
      foreach (life_lo[id]) if (l >= life_lo[id] && l <= life_hi[id]) covered++;
      if (seen[l] > covered) begin
        fail($sformatf("burst: line %h issued %0d times by %0d streams", l, seen[l], covered));
      end
    end
    for (int s = 0; s < NS; s++) begin
      if (!model.valid[s]) continue;
      for (longint l = model.last[s] + 1; l <= model.bound(s); l++) begin
        if (!issued_since_reset.exists(l)) begin
          fail($sformatf("burst: stream %0d line %h of its window never issued", s, l));
          break;
        end
      end
    end
    obs_q.delete();
    exp_q.delete();
  endtask

  // After a burst the model's next pointers are not known exactly: start over
  task automatic burst_section(bit with_reset, string what);
    do_reset(what);
    calibrate(pg(90000) + 1);
    exp_q.delete();
    obs_q.delete();
    random_burst(NBurst, with_reset, what);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------------------------
  initial begin : main
    int unsigned seed;
    process p;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    p = process::self();
    p.srandom(seed);
    model = new(NS, Budget, NB);
    cfg = '0;
    cfg.hash_mask[0] = AXL_HASH_MASK_W'(32'h8421_0842);
    cfg.hash_mask[1] = AXL_HASH_MASK_W'(32'h1084_2108);
    cfg.pf_enable = 1'b1;
    cfg.pf_mshr_reserve = '0;
    cfg.pf_boundary = '0;
    evt_valid = '0;
    evt = '0;
    pause = '0;
    blocked = '0;
    rand_ready = 1'b0;
    model_on = 1'b0;
    burst_on = 1'b0;
    lockstep_errors = 0;
    drops_total = 0;
    cycles(2);
    do_reset("calibration");
    calibrate(pg(100) + 7);
    model_on = 1'b1;
    directed_alloc();
    directed_page();
    directed_boundary();
    do_reset("depth");
    directed_depth();
    do_reset("intake");
    directed_intake();
    do_reset("issue rate");
    model_on = 1'b1;
    directed_issue_rate();
    do_reset("pause");
    directed_pause();
    do_reset("refusal");
    directed_refusal();
    do_reset("credit");
    directed_credit();
    do_reset("urgency");
    directed_urgency();
    do_reset("random");
    random_settled(NRandom, "random, reset hash masks");
    do_reset("random hash");
    cfg.hash_mask[0] = AXL_HASH_MASK_W'($urandom);
    cfg.hash_mask[1] = AXL_HASH_MASK_W'($urandom);
    model.hash_mask[0] = cfg.hash_mask[0];
    model.hash_mask[1] = cfg.hash_mask[1];
    random_settled(NRandom / 4, "random, random hash masks");
    cfg.hash_mask[0] = AXL_HASH_MASK_W'(32'h8421_0842);
    cfg.hash_mask[1] = AXL_HASH_MASK_W'(32'h1084_2108);
    model.hash_mask[0] = cfg.hash_mask[0];
    model.hash_mask[1] = cfg.hash_mask[1];
    burst_section(1'b0, "burst");
    burst_section(1'b1, "burst with reset");
    cycles(10);
    finish();
  end

  // Every rule of the specification must have been exercised
  function automatic void need(int unsigned n, int unsigned min, string what);
    if (n < min) fail($sformatf("coverage: %s seen %0d times, need %0d", what, n, min));
  endfunction

  task automatic finish();
    section = "end";
    model.report(Preset);
    need(model.n_ignored_nopf, 5, "NOPF events");
    need(model.n_window, 100, "window matches");
    need(model.n_follow, 5, "stream follows into the next page");
    need(model.n_alloc_filter, 5, "allocation by the recent-miss filter");
    need(model.n_alloc_hint, 5, "allocation by the stream hint");
    need(model.n_alloc_invalid, 10, "allocation into an invalid entry");
    need(model.n_alloc_replace, 5, "replacement of the least recently hit stream");
    need(model.n_alloc_steal, 1, "allocation taking a line from another stream");
    need(model.n_raise_pool, 10, "depth raise from the pool");
    need(model.n_raise_steal, 5, "depth raise taken from another stream");
    need(model.n_raise_max + model.n_raise_none, 1, "depth raise refused");
    need(model.n_page_stop, 5, "issue stopped at a page end");
    need(model.n_cross_pass, 3, "hint 3 stream issuing past its stop boundary");
    need(model.n_cross_stop, 1, "hint 3 stream stopped at a 2 MiB boundary");
    if (NB > 1) need(model.n_evq_wait, 20, "events waiting behind others in the event queues");
    if (NB > 1) need(model.n_evq_full, 5, "events dropped at a full event queue");
    need(model.n_issued, 500, "requests");
    if (model.n_model_errors != 0) fail("model errors");
    $display("lockstep mismatches: %0d", lockstep_errors);
    if (errors == 0) $display("TEST PASSED tb_axl_prefetcher (%s)", Preset);
    else $display("TEST FAILED tb_axl_prefetcher (%s): %0d errors", Preset, errors);
    $finish;
  endtask

  initial begin : watchdog
    #(2 * Watchdog);
    $display("TEST FAILED tb_axl_prefetcher (%s): watchdog in %s", Preset, section);
    $finish;
  end
endmodule
