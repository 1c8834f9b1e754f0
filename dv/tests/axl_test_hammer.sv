// -----------------------------------------------------------------------------------------------
// axl_test_hammer -- many ports hammering few lines: MSHR secondary targets and their limit.
// Function : one_line rounds, several at once in different sets: every port sends, at the same
//            time, reads (line, WRAP from a random beat, narrow word) of one never-touched line,
//            and in half of the rounds partial writes to its own words of that line as well,
//            then a read of the line; at least seven accesses per line, so that the targets of
//            its MSHR (primary and four secondary) fill up and the rest wait and replay. Each
//            line must make exactly one AR on the manager ports (counted by the DRAM models).
//            hot phase: every port sends random reads, partial and whole-line writes to a few
//            lines: ways + 4 lines of one set (misses, dirty evictions, refills of lines just
//            written back) and a few lines of other banks, with backpressure and reordering.
//            Checks: data by the scoreboards (the reference model gives the legal values of
//            raced bytes); on every manager port no AR of a line while a write of it has no B
//            (ordering rule 4), no AW of a line while another write of it has no B (rule 5) or
//            while a read of it is open; the DRAM model performs writes at the B, so a refill
//            that overtook the write-back of its line returns stale data; read-back.
// Latency  : DRAM model latency 100 cycles.
// Handshake: transactions through the environment; the DRAM models count requests per line.
// -----------------------------------------------------------------------------------------------
class axl_test_hammer extends axl_test_base;
  localparam int unsigned MIN_TARGETS = 7;  // accesses per one_line round (over 1 + 4 targets)
  localparam int unsigned ROUND_BATCH = 4;  // one_line rounds at once
  localparam int unsigned ONE_TAG = 32'h240;  // tag of the one_line lines
  localparam int unsigned HOT_TAG = 32'h2C0;  // first tag of the hot lines
  localparam int unsigned HOT_SET = 3;  // set of the hot lines of the thrashed set
  localparam int unsigned N_SPREAD = 6;  // hot lines outside the thrashed set

  int unsigned n_rounds = 24;
  int unsigned n_hot_per_port = 160;
  bit [33:0]   hot[$];
  int unsigned n_one_ok;  // one_line rounds with exactly one AR
  int unsigned n_targets_max;  // most accesses sent to one line in a round

  function new(axl_env e);
    super.new("hammer", e);
    max_cycles = 300000;
  endfunction

  // A partial write of line la by port p, only to the 8-byte words w with w % NP == p, so that
  // ports never write the same byte (exact data): one word with random strobes, or a whole
  // line burst with strobes on some bytes of those words
  function axl_axi_txn mk_own_write(int p, bit [33:0] la);
    axl_axi_txn t;
    bit [15:0]  s;
    int         w;
    int         byte_idx;
    int         beat;
    bit         any;
    if ($urandom_range(1, 0) == 0) begin
      w = p + int'(NP) * $urandom_range((8 - p - 1) / int'(NP), 0);
      t = mk(1'b1, p, rand_id(), {la, 6'd0} + 40'(8 * w), 0, 3, AXL_BURST_INCR);
      if ($urandom_range(1, 0) == 0) fill_write(t, 1'b0);
      if (t.strb[0] == '0) t.strb[0] = axl_ref_model::beat_lanes(t.addr, 3'd3, PBYTES);
      return t;
    end
    t = mk_line(1'b1, p, rand_id(), {la, 6'd0});
    any = 1'b0;
    foreach (t.strb[b]) begin
      s = '0;
      for (int i = 0; i < int'(PBYTES); i++) begin
        byte_idx = b * int'(PBYTES) + i;
        if ((byte_idx >> 3) % int'(NP) == p && $urandom_range(99, 0) < 60) s[i] = 1'b1;
      end
      t.strb[b] = s;
      if (s != '0) any = 1'b1;
    end
    if (!any) begin
      byte_idx = 8 * p;
      beat = byte_idx >> $clog2(PBYTES);
      s = t.strb[beat];
      s[byte_idx-beat*int'(PBYTES)] = 1'b1;
      t.strb[beat] = s;
    end
    return t;
  endfunction

  task wait_closed(axl_axi_txn ts[$]);
    foreach (ts[i]) begin
      while (!ts[i].closed) @(posedge env.s_vif[0].clk);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // one_line: every port on one missing line at once
  // ---------------------------------------------------------------------------------------------
  task one_round(int unsigned r);
    axl_axi_txn  ts[$];
    bit [33:0]   x;
    bit          with_writes;
    int unsigned per_port;
    int unsigned n_ar;
    x = line_at(r % DV_CFG.num_banks, (5 * r + 1) % DV_CFG.sets_per_bank, ONE_TAG + r);
    with_writes = (r % 2 == 1);
    per_port = (MIN_TARGETS + NP - 1) / NP;
    // all requests queued in the same cycle: each port issues one per cycle
    for (int k = 0; k < int'(per_port); k++) begin
      for (int p = 0; p < int'(NP); p++) begin
        if (with_writes && k % 2 == 1) ts.push_back(mk_own_write(p, x));
        else ts.push_back(mk_rand_read(p, x));
      end
    end
    // a read after the writes of every port
    if (with_writes) for (int p = 0; p < int'(NP); p++) ts.push_back(mk_rand_read(p, x));
    foreach (ts[i]) env.send(ts[i]);
    if (ts.size() > n_targets_max) n_targets_max = ts.size();
    wait_closed(ts);
    env.wait_cycles(8);
    n_ar = ars_of(x);
    check(n_ar == 1, $sformatf(
          "one_line round %0d: line %09h (%0d accesses, %s) made %0d ARs on the manager ports, %s",
          r,
          x,
          ts.size(),
          with_writes ? "reads and partial writes" : "reads",
          n_ar,
          "expected 1"
          ));
    if (n_ar == 1) n_one_ok++;
  endtask

  task one_phase();
    int          n_done;
    int unsigned r;
    set_dram(100, 1'b1, 90);
    r = 0;
    while (r < n_rounds) begin
      n_done = 0;
      for (int j = 0; j < int'(ROUND_BATCH); j++) begin
        automatic int unsigned rr = r + j;
        fork
          begin
            one_round(rr);
            n_done++;
          end
        join_none
      end
      wait (n_done == int'(ROUND_BATCH));
      r += ROUND_BATCH;
    end
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // hot: random traffic of every port on a few lines
  // ---------------------------------------------------------------------------------------------
  function void build_hot();
    int unsigned ways;
    ways = DV_CFG.num_ways;
    for (int unsigned t = 0; t < ways + 4; t++) hot.push_back(line_at(0, HOT_SET, HOT_TAG + t));
    for (int unsigned k = 0; k < N_SPREAD; k++) begin
      hot.push_back(
        line_at(k % DV_CFG.num_banks, (HOT_SET + 1 + k) % DV_CFG.sets_per_bank, HOT_TAG + 32'h40 + k
        ));
    end
  endfunction

  task hot_port(int p);
    axl_axi_txn  t;
    bit [33:0]   la;
    int unsigned r;
    for (int i = 0; i < int'(n_hot_per_port); i++) begin
      la = hot[$urandom_range(hot.size() - 1, 0)];
      r = $urandom_range(99, 0);
      if (r < 40) t = mk_rand_read(p, la);
      else if (r < 75) t = mk_own_write(p, la);
      else if (r < 85) t = mk_line(1'b1, p, rand_id(), {la, 6'd0});
      else begin
        // a random burst inside the line, any bytes (cross-port races on bytes)
        wr_pct = 50;
        t = rand_txn(p, {la, 6'd0}, {la, 6'd0} + 64);
        t.cache = 4'b1111;
      end
      env.send_throttled(t, 16);
    end
  endtask

  task hot_phase();
    int n_done;
    build_hot();
    set_dram(100, 1'b1, 90);
    set_backpressure(85, 85, 5);
    wrap_pct = 25;
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          hot_port(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test body
  // ---------------------------------------------------------------------------------------------
  virtual task body();
    int unsigned n;
    int unsigned rd_wr;
    int unsigned wr_wr;
    int unsigned wr_rd;
    if ($value$plusargs("HAMMER_ROUNDS=%d", n)) n_rounds = n;
    n_rounds = (n_rounds + ROUND_BATCH - 1) / ROUND_BATCH * ROUND_BATCH;
    n_one_ok = 0;
    n_targets_max = 0;
    set_backpressure(100, 100, 0);
    foreach (env.dram[m]) env.dram[m].clear_counters();
    one_phase();
    $display("hammer: one_line: %0d rounds, %0d with exactly one AR, up to %0d accesses a line",
             n_rounds, n_one_ok, n_targets_max);
    hot_phase();
    rd_wr = 0;
    wr_wr = 0;
    wr_rd = 0;
    foreach (env.dram[m]) begin
      rd_wr += env.dram[m].n_rd_over_wr;
      wr_wr += env.dram[m].n_wr_over_wr;
      wr_rd += env.dram[m].n_wr_over_rd;
      $display("hammer: manager port %0d: %0d read bursts, %0d write bursts", m,
               env.dram[m].rd_bursts, env.dram[m].wr_bursts);
    end
    $display("hammer: manager ports: %0d AR over an open write of the line, %0d AW over an open %s",
             rd_wr, wr_wr, "write of the line");
    $display("hammer: manager ports: %0d AW over an open read of the line", wr_rd);
    check(rd_wr == 0, $sformatf(
          "%0d refills issued while a write-back of the line had no B (ordering rule 4)", rd_wr));
    check(wr_wr == 0, $sformatf(
          "%0d write-backs issued while another of the line had no B (ordering rule 5)", wr_wr));
    check(wr_rd == 0, $sformatf("%0d write-backs issued while a refill of the line was open", wr_rd
          ));
  endtask
endclass
