// -----------------------------------------------------------------------------------------------
// axl_test_race -- directed races of the miss path: write-back open, and writes into a refill.
// Function : victim_wb rounds, each in a fresh set of one bank: a dirty line A and W-1 clean
//            lines fill the W ways; A, then a clean line Z, are read (Z most recently used); W-1
//            misses to new lines of the set evict every way but Z, so A is written back while
//            the long DRAM latency holds its B; A is accessed again (line, WRAP or narrow read,
//            partial or whole-line write; same or another port) while the write-back is open.
//            write_fill rounds: a read miss of a new line and, once its refill is on the manager
//            port, partial and whole-line writes to it from the reading port and another port
//            (and a read) while the refill arrives. fill_beat rounds: the same, with one-word
//            writes of two ports timed to reach the bank while the fill beats land (DRAM R gaps
//            spread them). Checks: data by the scoreboards; ordering rule 4 on every manager
//            port; each race counted at least MIN_RACES times by the coverage collector, by the
//            test's own timing (request handshakes against the write-back B, or the refill AR
//            and last R beat) and, for writes between fill beats, by the testbench's cover block
//            at the bank boundary (a write line request entering the bank after the first and
//            before the last fill beat of its line); read-back of every line written.
// Latency  : DRAM model latency WB_LATENCY (victim_wb) and FILL_LATENCY (write_fill) cycles.
// Handshake: transactions through the environment; passive watchers on the manager ports.
// -----------------------------------------------------------------------------------------------
class axl_test_race extends axl_test_base;
  localparam int unsigned MIN_RACES = 8;  // required count of each race, per source
  localparam int unsigned WB_LATENCY = 240;
  localparam int unsigned FILL_LATENCY = 200;
  localparam int unsigned EVICT_TIMEOUT = 300;  // cycles to wait for the write-back AW of A
  localparam int unsigned REFILL_TIMEOUT = 200;  // cycles to wait for the refill AR of a line
  localparam int unsigned SLACK = 8;  // cycles from a port handshake to the bank, at least
  localparam int unsigned FILL_BATCH = 4;  // write_fill rounds run in parallel
  localparam int unsigned MAX_ORDER_PRINT = 10;
  localparam int unsigned FILL_BEATS = AXL_LINE_BYTES * 8 / MDW;  // manager beats of a line
  localparam int unsigned WB_TAG = 32'h100;  // first tag of the victim_wb lines (even sets)
  localparam int unsigned FILL_TAG = 32'h180;  // tag of the write_fill lines (odd sets)
  localparam int unsigned BEAT_TAG = 32'h1C0;  // tag of the fill_beat lines (odd sets)
  localparam int unsigned BEAT_GAP_PCT = 75;  // DRAM R idle cycles in the fill_beat rounds
  localparam int unsigned BEAT_WRITES = 6;  // one-word writes per port in a fill_beat round
  localparam int unsigned BEAT_DELAY_MAX = 4;  // cycles after the first fill beat they start
  localparam int unsigned MAX_BEATS = 16;  // manager beats of a line, at most

  // Cover block of the testbench top (counting only): write line requests entering bank b
  // while k beats of their line's refill have landed (0 < k < beats of a line); and before the
  // first beat (k = 0)
  static int unsigned cov_wr_beat[AXL_MAX_BANKS][MAX_BEATS];

  int unsigned n_wb_rounds = 24;
  int unsigned n_fill_rounds = 24;
  int unsigned n_beat_rounds = 24;

  // Manager-port observations per line, in cycles of env.cycle()
  longint      wb_aw_t[bit [33:0]][$];  // write-back AW handshakes
  longint      wb_b_t[bit [33:0]][$];  // their B handshakes
  longint      rf_ar_t[bit [33:0]][$];  // refill AR handshakes
  longint      rf_end_t[bit [33:0]][$];  // their last R beats
  longint      rf_first_t[bit [33:0]][$];  // their first R beats
  bit          r_started[NM][64];  // a burst of this ID has sent its first R beat
  int          wb_open[bit [33:0]];
  int          rf_open[bit [33:0]];
  bit [33:0]   aw_la[NM][64];
  bit [33:0]   ar_la[NM][64];
  int unsigned n_order_err;

  // Results
  int unsigned n_wb_evicted;  // victim_wb rounds whose line A was written back
  int unsigned n_wb_strict;  // re-accesses accepted before that write-back's B, refilled after
  int unsigned n_fill_writes;  // writes sent into a refill
  int unsigned n_fill_strict;  // writes accepted after the refill AR, complete before its end
  int unsigned n_beat_writes;  // one-word writes sent in fill_beat rounds

  function new(axl_env e);
    super.new("race", e);
    max_cycles = 400000;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager-port watcher: per-line timing and ordering rule 4 (both directions)
  // ---------------------------------------------------------------------------------------------
  function void order_error(string msg);
    n_order_err++;
    if (n_order_err <= MAX_ORDER_PRINT) fail(msg);
    else n_fails++;
  endfunction

  task watch_mport(int m);
    bit [33:0] l;
    longint    now;
    forever begin
      @(posedge env.m_vif[m].clk);
      if (env.m_vif[m].rst_n !== 1'b1) continue;
      now = env.cycle();
      // requests first: a response of this edge is seen by the design one cycle later at best
      if (env.m_vif[m].arvalid === 1'b1 && env.m_vif[m].arready === 1'b1) begin
        l = env.m_vif[m].araddr[39:6];
        ar_la[m][env.m_vif[m].arid] = l;
        if (wb_open.exists(l) && wb_open[l] > 0) begin
          order_error($sformatf(
                      {
                        "manager port %0d cycle %0d: refill AR of line %09h (address %010h) ",
                        "while its write-back (AW at cycle %0d) has no B"
                      },
                      m,
                      now,
                      l,
                      {
                        l, 6'd0
                      },
                      wb_aw_t[l][$]
                      ));
        end
        if (!rf_open.exists(l)) rf_open[l] = 0;
        rf_open[l]++;
        rf_ar_t[l].push_back(now);
      end
      if (env.m_vif[m].awvalid === 1'b1 && env.m_vif[m].awready === 1'b1) begin
        l = env.m_vif[m].awaddr[39:6];
        aw_la[m][env.m_vif[m].awid] = l;
        if (rf_open.exists(l) && rf_open[l] > 0) begin
          order_error($sformatf(
                      {
                        "manager port %0d cycle %0d: write-back AW of line %09h (address %010h) ",
                        "while its refill (AR at cycle %0d) is open"
                      },
                      m,
                      now,
                      l,
                      {
                        l, 6'd0
                      },
                      rf_ar_t[l][$]
                      ));
        end
        if (!wb_open.exists(l)) wb_open[l] = 0;
        wb_open[l]++;
        wb_aw_t[l].push_back(now);
      end
      if (env.m_vif[m].bvalid === 1'b1 && env.m_vif[m].bready === 1'b1) begin
        l = aw_la[m][env.m_vif[m].bid];
        if (wb_open.exists(l) && wb_open[l] > 0) wb_open[l]--;
        wb_b_t[l].push_back(now);
      end
      if (env.m_vif[m].rvalid === 1'b1 && env.m_vif[m].rready === 1'b1) begin
        l = ar_la[m][env.m_vif[m].rid];
        if (!r_started[m][env.m_vif[m].rid]) rf_first_t[l].push_back(now);
        r_started[m][env.m_vif[m].rid] = (env.m_vif[m].rlast !== 1'b1);
        if (env.m_vif[m].rlast === 1'b1) begin
          if (rf_open.exists(l) && rf_open[l] > 0) rf_open[l]--;
          rf_end_t[l].push_back(now);
        end
      end
    end
  endtask

  function int unsigned n_of(ref longint q[bit [33:0]][$], input bit [33:0] l);
    if (!q.exists(l)) return 0;
    return q[l].size();
  endfunction

  // A write-back AW of line l after the first n0 of them
  function bit wb_started(bit [33:0] l, int unsigned n0);
    return n_of(wb_aw_t, l) > n0;
  endfunction

  // A refill AR of line l after the first n0 of them
  function bit rf_started(bit [33:0] l, int unsigned n0);
    return n_of(rf_ar_t, l) > n0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------------
  task put(axl_axi_txn t, ref axl_axi_txn ts[$]);
    env.send(t);
    ts.push_back(t);
  endtask

  task wait_closed(axl_axi_txn ts[$]);
    foreach (ts[i]) begin
      while (!ts[i].closed) @(posedge env.s_vif[0].clk);
    end
  endtask

  function int other_port(int p);
    return (p + 1 + $urandom_range(NP - 2, 0)) % int'(NP);
  endfunction

  // Whole-line burst with strobes on a random subset of the bytes of the 8-byte words of one
  // parity (at least one byte), so that two ports' partial writes never share a byte
  function axl_axi_txn mk_part_burst(int port, bit [33:0] la, int parity);
    axl_axi_txn t;
    bit [15:0]  s;
    int         byte_idx;
    int         beat;
    bit         any;
    t = mk_line(1'b1, port, rand_id(), {la, 6'd0});
    any = 1'b0;
    foreach (t.strb[b]) begin
      s = '0;
      for (int i = 0; i < int'(PBYTES); i++) begin
        byte_idx = b * int'(PBYTES) + i;
        if (((byte_idx >> 3) & 1) == parity && $urandom_range(99, 0) < 50) s[i] = 1'b1;
      end
      t.strb[b] = s;
      if (s != '0) any = 1'b1;
    end
    if (!any) begin
      byte_idx = 8 * parity + $urandom_range(7, 0);
      beat = byte_idx >> $clog2(PBYTES);
      s = t.strb[beat];
      s[byte_idx-beat*int'(PBYTES)] = 1'b1;
      t.strb[beat] = s;
    end
    return t;
  endfunction

  // One 8-byte write of a random word of the given parity
  function axl_axi_txn mk_part_word(int port, bit [33:0] la, int parity);
    int w;
    w = 2 * $urandom_range(3, 0) + parity;
    return mk(1'b1, port, rand_id(), {la, 6'd0} + 40'(8 * w), 0, 3, AXL_BURST_INCR);
  endfunction

  function axl_axi_txn mk_part(int port, bit [33:0] la, int parity);
    if ($urandom_range(1, 0) == 0) return mk_part_burst(port, la, parity);
    return mk_part_word(port, la, parity);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Race 1: a dirty victim still in the write-back buffer while a new miss to it issues
  // ---------------------------------------------------------------------------------------------
  task wb_round(int unsigned bank, int unsigned set);
    axl_axi_txn  ts[$];
    axl_axi_txn  re;
    bit [33:0]   a;
    bit [33:0]   z;
    int          p;
    int          q;
    int          ways;
    int          kind;
    int unsigned n_aw0;
    int unsigned n_ar0;
    int          waited;
    bit          refill;
    longint      b_t;
    ways = int'(DV_CFG.num_ways);
    p = $urandom_range(NP - 1, 0);
    q = ($urandom_range(99, 0) < 30) ? p : other_port(p);
    a = line_at(bank, set, WB_TAG);
    z = line_at(bank, set, WB_TAG + ways - 1);
    // 1. The set is fresh: A (dirty; whole-line write without refill, or partial write with
    //    one) and W-1 clean lines take the W invalid ways.
    if ($urandom_range(1, 0) == 0) put(mk_line(1'b1, p, rand_id(), {a, 6'd0}), ts);
    else put(mk_part(p, a, $urandom_range(1, 0)), ts);
    for (int i = 1; i < ways; i++) begin
      put(mk_line(1'b0, p, rand_id(), {line_at(bank, set, WB_TAG + i), 6'd0}), ts);
    end
    wait_closed(ts);
    ts.delete();
    // 2. A, then Z: Z is the most recently used way of the set
    put(mk_line(1'b0, p, rand_id(), {a, 6'd0}), ts);
    put(mk_line(1'b0, p, rand_id(), {z, 6'd0}), ts);
    // 3. W-1 misses to new lines of the set replace every way but Z's: A is evicted dirty
    n_aw0 = n_of(wb_aw_t, a);
    n_ar0 = n_of(rf_ar_t, a);
    for (int i = 0; i < ways - 1; i++) begin
      put(mk_line(1'b0, p, rand_id(), {line_at(bank, set, WB_TAG + ways + i), 6'd0}), ts);
    end
    // 4. A again while its write-back is open: a read at once behind the misses on their port,
    //    or, once the write-back AW is out, any access from port q
    kind = $urandom_range(9, 0);
    if (kind < 3) begin
      re = mk_rand_read(p, a);
    end else begin
      waited = 0;
      while (!wb_started(
        a, n_aw0
      ) && waited < int'(EVICT_TIMEOUT)) begin
        @(posedge env.s_vif[0].clk);
        waited++;
      end
      if (kind < 6) re = mk_rand_read(q, a);
      else if (kind < 9) re = mk_part(q, a, $urandom_range(1, 0));
      else re = mk_line(1'b1, q, rand_id(), {a, 6'd0});
    end
    refill = (kind < 9);  // a whole-line write allocates without a refill
    put(re, ts);
    // a second access of A from another port, queued behind the first in the bank
    if ($urandom_range(1, 0) == 0) put(mk_rand_read(other_port(re.port), a), ts);
    wait_closed(ts);
    // 5. Did the race happen: A written back, re-access accepted before the B, refill after it
    if (n_of(wb_aw_t, a) > n_aw0) begin
      n_wb_evicted++;
      if (refill && n_of(wb_b_t, a) > n_aw0 && n_of(rf_ar_t, a) > n_ar0) begin
        b_t = wb_b_t[a][n_aw0];
        if (re.t_addr + longint'(SLACK) < b_t && rf_ar_t[a][n_ar0] > re.t_addr) n_wb_strict++;
      end
    end
  endtask

  task wb_bank(int unsigned bank, int unsigned n);
    int unsigned sets;
    sets = DV_CFG.sets_per_bank;
    for (int unsigned k = 0; k < n; k++) wb_round(bank, (2 * k + 2 * bank + 2) & (sets - 1));
  endtask

  task wb_phase();
    int          n_done;
    int unsigned per_bank;
    per_bank = (n_wb_rounds + DV_CFG.num_banks - 1) / DV_CFG.num_banks;
    n_wb_rounds = per_bank * DV_CFG.num_banks;
    set_dram(WB_LATENCY, 1'b1, 90);
    n_done = 0;
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      automatic int bb = b;
      fork
        begin
          wb_bank(bb, per_bank);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(DV_CFG.num_banks));
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Race 2: writes merging into an MSHR whose fill is arriving
  // ---------------------------------------------------------------------------------------------
  task fill_round(int unsigned bank, int unsigned set);
    axl_axi_txn  ts[$];
    axl_axi_txn  wrs[$];
    bit [33:0]   x;
    int          p;
    int          q;
    int          pp;
    int unsigned n_ar0;
    int          waited;
    int          delay;
    longint      ar_t;
    longint      end_t;
    bit          rd_after;
    int unsigned sel;
    rd_after = 1'b0;
    x = line_at(bank, set, FILL_TAG);
    p = $urandom_range(NP - 1, 0);
    q = other_port(p);
    pp = $urandom_range(1, 0);  // word parity of port p's partial writes (q: the other one)
    n_ar0 = n_of(rf_ar_t, x);
    // the read miss (primary)
    put(mk_rand_read(p, x), ts);
    waited = 0;
    while (!rf_started(
      x, n_ar0
    ) && waited < int'(REFILL_TIMEOUT)) begin
      @(posedge env.s_vif[0].clk);
      waited++;
    end
    // writes at once, somewhere into the refill latency, or close to the first fill beats
    sel = $urandom_range(9, 0);
    case (sel)
      0, 1, 2, 3: delay = 0;
      4, 5, 6: delay = $urandom_range(FILL_LATENCY - 20, 0);
      default: delay = $urandom_range(FILL_LATENCY - 4, FILL_LATENCY - 40);
    endcase
    env.wait_cycles(delay);
    sel = $urandom_range(3, 0);
    case (sel)
      0: begin  // partial writes of both ports
        wrs.push_back(mk_part(p, x, pp));
        wrs.push_back(mk_part(q, x, 1 - pp));
      end
      1: begin  // whole line and a partial write from the reading port, partial from q
        wrs.push_back(mk_line(1'b1, p, rand_id(), {x, 6'd0}));
        wrs.push_back(mk_part(p, x, pp));
        wrs.push_back(mk_part(q, x, 1 - pp));
      end
      2: begin  // whole line and a partial write from q, partial from the reading port
        wrs.push_back(mk_line(1'b1, q, rand_id(), {x, 6'd0}));
        wrs.push_back(mk_part(q, x, 1 - pp));
        wrs.push_back(mk_part(p, x, pp));
      end
      default: begin  // a partial write of each port, then a read of each port
        wrs.push_back(mk_part(p, x, pp));
        wrs.push_back(mk_part(q, x, 1 - pp));
        rd_after = 1'b1;
      end
    endcase
    foreach (wrs[i]) put(wrs[i], ts);
    if (rd_after || $urandom_range(1, 0) == 0) put(mk_rand_read(q, x), ts);
    if (rd_after) put(mk_rand_read(p, x), ts);
    wait_closed(ts);
    n_fill_writes += wrs.size();
    // Did the race happen: write accepted after the refill AR, its data complete (last W) early
    // enough to reach the bank before the last fill beat
    if (n_of(rf_ar_t, x) > n_ar0 && n_of(rf_end_t, x) > n_ar0) begin
      ar_t = rf_ar_t[x][n_ar0];
      end_t = rf_end_t[x][n_ar0];
      foreach (wrs[i]) begin
        if (wrs[i].t_addr > ar_t && wrs[i].t_first + longint'(SLACK) < end_t) n_fill_strict++;
      end
    end
  endtask

  task fill_phase();
    int          n_done;
    int unsigned sets;
    int unsigned r;
    sets = DV_CFG.sets_per_bank;
    set_dram(FILL_LATENCY, 1'b1, 90);
    n_fill_rounds = (n_fill_rounds + FILL_BATCH - 1) / FILL_BATCH * FILL_BATCH;
    r = 0;
    while (r < n_fill_rounds) begin
      n_done = 0;
      for (int j = 0; j < int'(FILL_BATCH); j++) begin
        automatic int unsigned rr = r + j;
        fork
          begin
            fill_round(rr % DV_CFG.num_banks, (2 * rr + 1) & (sets - 1));
            n_done++;
          end
        join_none
      end
      wait (n_done == int'(FILL_BATCH));
      r += FILL_BATCH;
    end
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Race 2, beat by beat: one-word writes reaching the bank while the fill beats land
  // ---------------------------------------------------------------------------------------------
  task beat_round(int unsigned bank, int unsigned set);
    axl_axi_txn  ts[$];
    bit [33:0]   x;
    int          p;
    int          q;
    int          pp;
    int unsigned n_ar0;
    int          waited;
    int          delay;
    x = line_at(bank, set, BEAT_TAG);
    p = $urandom_range(NP - 1, 0);
    q = other_port(p);
    pp = $urandom_range(1, 0);
    n_ar0 = n_of(rf_ar_t, x);
    put(mk_rand_read(p, x), ts);
    waited = 0;
    while (!rf_started(
      x, n_ar0
    ) && waited < int'(REFILL_TIMEOUT)) begin
      @(posedge env.s_vif[0].clk);
      waited++;
    end
    // once the first fill beat is on the manager port, after a random delay, one-word writes
    // one a cycle from each of two ports (the DRAM model's R gaps spread the fill beats)
    waited = 0;
    while (n_of(
      rf_first_t, x
    ) <= n_ar0 && waited < int'(FILL_LATENCY + REFILL_TIMEOUT)) begin
      @(posedge env.s_vif[0].clk);
      waited++;
    end
    delay = $urandom_range(BEAT_DELAY_MAX, 0);
    env.wait_cycles(delay);
    for (int k = 0; k < int'(BEAT_WRITES); k++) begin
      put(mk_part_word(p, x, pp), ts);
      put(mk_part_word(q, x, 1 - pp), ts);
    end
    put(mk_rand_read(q, x), ts);
    put(mk_rand_read(p, x), ts);
    n_beat_writes += 2 * BEAT_WRITES;
    wait_closed(ts);
  endtask

  task beat_phase();
    int          n_done;
    int unsigned sets;
    int unsigned r;
    sets = DV_CFG.sets_per_bank;
    set_dram(FILL_LATENCY, 1'b1, 90);
    foreach (env.dram[m]) env.dram[m].resp_gap_pct = BEAT_GAP_PCT;
    n_beat_rounds = (n_beat_rounds + FILL_BATCH - 1) / FILL_BATCH * FILL_BATCH;
    r = 0;
    while (r < n_beat_rounds) begin
      n_done = 0;
      for (int j = 0; j < int'(FILL_BATCH); j++) begin
        automatic int unsigned rr = r + j;
        fork
          begin
            beat_round(rr % DV_CFG.num_banks, (2 * rr + 1) & (sets - 1));
            n_done++;
          end
        join_none
      end
      wait (n_done == int'(FILL_BATCH));
      r += FILL_BATCH;
    end
    env.wait_idle();
    foreach (env.dram[m]) env.dram[m].resp_gap_pct = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test body
  // ---------------------------------------------------------------------------------------------
  virtual task body();
    int unsigned n;
    int          c_wb;
    int          c_fill;
    int          c_beat;
    int          c_wait;
    string       hist;
    if ($value$plusargs("RACE_ROUNDS=%d", n)) begin
      n_wb_rounds = n;
      n_fill_rounds = n;
      n_beat_rounds = n;
    end
    n_order_err = 0;
    n_wb_evicted = 0;
    n_wb_strict = 0;
    n_fill_writes = 0;
    n_fill_strict = 0;
    n_beat_writes = 0;
    foreach (cov_wr_beat[b, k]) cov_wr_beat[b][k] = 0;
    set_backpressure(90, 90, 5);
    for (int m = 0; m < int'(NM); m++) begin
      automatic int mm = m;
      fork
        watch_mport(mm);
      join_none
    end
    wb_phase();
    fill_phase();
    beat_phase();
    c_beat = 0;
    c_wait = 0;
    foreach (cov_wr_beat[b, k]) begin
      if (k == 0) c_wait += cov_wr_beat[b][k];
      else c_beat += cov_wr_beat[b][k];
    end
    hist = "";
    for (int k = 1; k < int'(FILL_BEATS); k++) begin
      n = 0;
      foreach (cov_wr_beat[b]) n += cov_wr_beat[b][k];
      hist = {hist, $sformatf(" %0d", n)};
    end
    c_wb = env.cov.race_count[axl_coverage::RACE_VICTIM_WB_THEN_MISS];
    c_fill = env.cov.race_count[axl_coverage::RACE_WRITE_INTO_FILL];
    $display("race: victim_wb: %0d rounds, %0d evicted, %0d re-accesses before the B", n_wb_rounds,
             n_wb_evicted, n_wb_strict);
    $display("race: write_fill: %0d rounds, %0d writes, %0d inside the refill", n_fill_rounds,
             n_fill_writes, n_fill_strict);
    $display("race: coverage victim_wb_then_miss %0d, write_into_fill %0d", c_wb, c_fill);
    $display("race: fill_beat: %0d rounds, %0d writes; bank cover: %0d writes between fill beats",
             n_beat_rounds, n_beat_writes, c_beat);
    $display("race: bank cover: writes by fill beats landed (1 to %0d):%s", FILL_BEATS - 1, hist);
    $display("race: bank cover: %0d writes entered a bank while their refill had no beat yet",
             c_wait);
    $display("race: ordering rule 4 violations on the manager ports: %0d", n_order_err);
    check(c_wb >= int'(MIN_RACES), $sformatf(
          "coverage saw %0d victim_wb_then_miss races, fewer than %0d", c_wb, MIN_RACES));
    check(c_fill >= int'(MIN_RACES), $sformatf(
          "coverage saw %0d write_into_fill races, fewer than %0d", c_fill, MIN_RACES));
    check(n_wb_strict >= MIN_RACES, $sformatf(
          "%0d re-accesses reached a line whose write-back had no B, fewer than %0d",
          n_wb_strict,
          MIN_RACES
          ));
    check(n_fill_strict >= MIN_RACES, $sformatf(
          "%0d writes reached a line whose refill was arriving, fewer than %0d",
          n_fill_strict,
          MIN_RACES
          ));
    check(c_beat >= int'(MIN_RACES), $sformatf(
          "bank cover saw %0d writes between the fill beats of their line, fewer than %0d",
          c_beat,
          MIN_RACES
          ));
    check(n_order_err == 0, $sformatf("%0d ordering rule 4 violations", n_order_err));
  endtask
endclass
