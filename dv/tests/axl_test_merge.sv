// -----------------------------------------------------------------------------------------------
// axl_test_merge -- write merge buffer of a bank: coalescing, forwarding to reads, whole-word
//            writes over merged words.
// Function : an entry of the merge buffer drains on the first cycle S3 leaves the data array
//            idle (Bank pipeline chapter, "Write merge buffer"), so it is hit only while the bank
//            performs a data array operation every cycle. Hot and cold lines of one bank (by the
//            seed) are made resident and dirty by whole-line writes; every port then keeps that
//            bank busy, without backpressure, with read hits and whole-word writes of the cold
//            lines, its reads in flight within the bank's read data queue (Bank pipeline chapter,
//            "Response reservation"). Mixed phase: partial writes to the hot lines from every
//            port, each followed closely by reads, further partial writes and whole-word writes
//            of the line. Strict phase: rounds of partial writes to one word from two ports, a
//            whole-word write over it and a whole-line read whose every byte has one legal value.
//            Checks: data by the scoreboards and the read-back; the merge buffer events counted
//            in the chosen bank (forwarded reads, coalesced partial writes, whole-word clears):
//            at least MIN_EVENTS each in the mixed phase, in half of the strict rounds.
// Latency  : DRAM model latency 30 cycles (warm-up only).
// Handshake: transactions through the environment; the event counts are written by the cover
//            block of the testbench top (cov_* below), which only counts.
// -----------------------------------------------------------------------------------------------
class axl_test_merge extends axl_test_base;
  localparam int unsigned MIN_EVENTS = 64;  // required count of each merge buffer event (mixed)
  localparam int unsigned MAX_BANKS = 4;
  localparam int unsigned N_HOT = 3;  // lines given partial writes
  localparam int unsigned N_COLD = 24;  // lines of background reads and whole-word writes
  localparam int unsigned N_STRICT = 24;  // strict rounds
  // Operations in flight over all ports, per stream (FG: hot lines, BG: background). The reads
  // together stay within the bank's eight read data queue lines; background writes are more
  // than the ack queue holds, so that writes always wait at the bank's input.
  localparam int unsigned FG = 0;
  localparam int unsigned BG = 1;
  localparam int unsigned RD_BUDGET[2] = '{3, 5};
  localparam int unsigned WR_BUDGET[2] = '{8, 12};
  localparam int unsigned SHARED_WORDS = 4;  // words 0-3: byte lanes owned by the ports
  localparam int unsigned STRICT_PCT = 10;  // partial writes whose read waits for the B
  localparam int unsigned HOT_TAG = 32'h140;
  localparam int unsigned COLD_TAG = 32'h150;

  // Merge buffer events per bank, counted by the cover block of the testbench top
  static int unsigned cov_fwd_rd[MAX_BANKS];  // read in S4 given newer words of an entry
  static int unsigned cov_coalesce[MAX_BANKS];  // partial write merged into an existing entry
  static int unsigned cov_clear[MAX_BANKS];  // whole-word write clearing words of an entry
  static int unsigned cov_drain[MAX_BANKS];  // entries drained into the data array

  int unsigned n_ops = 500;  // foreground operations per port
  int unsigned bank;
  bit [33:0] hot[N_HOT];
  bit [33:0] cold[N_COLD];
  axl_axi_txn open_rd[2][$];  // reads in flight per stream (all ports)
  axl_axi_txn open_wr[2][$];  // writes in flight per stream (all ports)
  bit stop_bg;
  int unsigned n_strict;  // reads sent after the B of the partial write they follow
  int unsigned n_part;  // partial writes to hot lines
  int unsigned n_whole;  // whole-word writes to hot lines
  int unsigned n_strict_fwd;  // strict rounds whose read got merge buffer words
  int unsigned n_strict_coal;  // strict rounds whose second write coalesced
  int unsigned n_strict_clr;  // strict rounds whose whole-word write cleared entry words

  function new(axl_env e);
    super.new("merge", e);
    max_cycles = 100000;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Byte ownership inside a line: in words 0-3 byte j of a word belongs to port j % NP; words
  // 4-7 belong whole to port (w - 4) % NP. Only the owner writes a byte.
  // ---------------------------------------------------------------------------------------------
  function bit [7:0] shared_lanes(int p);
    bit [7:0] m;
    m = '0;
    for (int j = 0; j < 8; j++) if (j % int'(NP) == p) m[j] = 1'b1;
    return m;
  endfunction

  function int owned_word(int p);
    int ws[$];
    for (int w = int'(SHARED_WORDS); w < 8; w++) begin
      if ((w - int'(SHARED_WORDS)) % int'(NP) == p) ws.push_back(w);
    end
    return ws[$urandom_range(ws.size()-1, 0)];
  endfunction

  // Random non-empty subset of the bits of m
  function bit [7:0] subset(bit [7:0] m);
    bit [7:0] s;
    int       bits[$];
    s = m & 8'($urandom);
    if (s != '0) return s;
    for (int j = 0; j < 8; j++) if (m[j]) bits.push_back(j);
    s[bits[$urandom_range(bits.size()-1, 0)]] = 1'b1;
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transaction builders
  // ---------------------------------------------------------------------------------------------
  // A write of exactly the bytes of mask (byte i of the line), random data: one beat when they
  // lie in one beat of the port, else a whole-line burst with strobes
  function axl_axi_txn mk_bytes(int p, bit [33:0] la, bit [63:0] mask);
    axl_axi_txn t;
    int         lo;
    int         hi;
    bit [63:0]  beat_mask;
    lo = 64;
    hi = -1;
    for (int i = 0; i < 64; i++) begin
      if (mask[i]) begin
        if (i < lo) lo = i;
        hi = i;
      end
    end
    beat_mask = (64'd1 << PBYTES) - 64'd1;
    if (lo / int'(PBYTES) == hi / int'(PBYTES)) begin
      t = mk(1'b1, p, $urandom_range(7, 0), {la, 6'd0} + 40'((lo / int'(PBYTES)) * int'(PBYTES)), 0,
             max_size, AXL_BURST_INCR);
      t.strb[0] = 16'((mask >> ((lo / int'(PBYTES)) * int'(PBYTES))) & beat_mask);
    end else begin
      t = mk_line(1'b1, p, $urandom_range(7, 0), {la, 6'd0});
      foreach (t.strb[b]) t.strb[b] = 16'((mask >> (b * int'(PBYTES))) & beat_mask);
    end
    return t;
  endfunction

  // Partial write of port p to line la: own lanes of one or two shared words, part of an owned
  // word, or both spread over the line. Returns the written owned word in ow (-1: none).
  function axl_axi_txn mk_partial(int p, bit [33:0] la, output int ow);
    bit [63:0]   mask;
    int unsigned sel;
    int          w;
    bit [7:0]    m;
    mask = '0;
    ow = -1;
    sel = $urandom_range(99, 0);
    if (sel < 45) begin
      w = $urandom_range(SHARED_WORDS - 1, 0);
      mask[8*w+:8] = subset(shared_lanes(p));
      if ($urandom_range(1, 0) == 0) begin
        w = w ^ 1;  // the other word of the pair: one beat on a 128-bit port
        mask[8*w+:8] = subset(shared_lanes(p));
      end
    end else begin
      ow = owned_word(p);
      m = subset(8'hFF);
      if (m == 8'hFF) m[$urandom_range(7, 0)] = 1'b0;
      mask[8*ow+:8] = m;
      if (sel >= 85) begin
        w = $urandom_range(SHARED_WORDS - 1, 0);
        mask[8*w+:8] = subset(shared_lanes(p));
      end
    end
    return mk_bytes(p, la, mask);
  endfunction

  // Whole-word write of word w of line la
  function axl_axi_txn mk_whole_word(int p, bit [33:0] la, int w);
    bit [63:0] mask;
    mask = '0;
    mask[8*w+:8] = 8'hFF;
    return mk_bytes(p, la, mask);
  endfunction

  // Read of line la: one beat (the one of word w, or a random one when w < 0), or the whole line
  function axl_axi_txn mk_read(int p, bit [33:0] la, int w);
    int        beat;
    int        id;
    bit [39:0] a;
    id = $urandom_range(7, 0);
    if ($urandom_range(99, 0) < 25) return mk_line(1'b0, p, id, {la, 6'd0});
    beat = (w < 0) ? $urandom_range(AXL_LINE_BYTES / PBYTES - 1, 0) : (8 * w) / int'(PBYTES);
    a = {la, 6'd0} + 40'(beat * int'(PBYTES));
    return mk(1'b0, p, id, a, 0, max_size, AXL_BURST_INCR);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Budgeted sending: reads and writes in flight over all ports stay within the bank's queues
  // ---------------------------------------------------------------------------------------------
  task prune_loop();
    forever begin
      @(posedge env.s_vif[0].clk);
      for (int k = 0; k < 2; k++) begin
        for (int i = open_rd[k].size() - 1; i >= 0; i--) begin
          if (open_rd[k][i].closed) open_rd[k].delete(i);
        end
        for (int i = open_wr[k].size() - 1; i >= 0; i--) begin
          if (open_wr[k][i].closed) open_wr[k].delete(i);
        end
      end
    end
  endtask

  task put(axl_axi_txn t, int unsigned stream);
    if (t.kind == axl_axi_txn::AXL_RD) begin
      while (open_rd[stream].size() >= int'(RD_BUDGET[stream])) @(posedge env.s_vif[0].clk);
      open_rd[stream].push_back(t);
    end else begin
      while (open_wr[stream].size() >= int'(WR_BUDGET[stream])) @(posedge env.s_vif[0].clk);
      open_wr[stream].push_back(t);
    end
    env.send(t);
  endtask

  task wait_closed(axl_axi_txn t);
    while (!t.closed) @(posedge env.s_vif[0].clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------------
  // Background of port p: read hits of the cold lines, and whole-word writes of its own words
  // of them, in two streams that each fill their budget
  task background(int p, bit wr);
    bit [33:0] la;
    while (!stop_bg) begin
      la = cold[$urandom_range(N_COLD-1, 0)];
      if (!wr) put(mk_read(p, la, -1), BG);
      else put(mk_whole_word(p, la, owned_word(p)), BG);
    end
  endtask

  task start_background();
    stop_bg = 1'b0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        background(pp, 1'b0);
        background(pp, 1'b1);
      join_none
    end
  endtask

  // Foreground of port p on the hot lines
  task foreground(int p);
    axl_axi_txn  t;
    bit [33:0]   la;
    int          h;
    int          ow;
    int          last_ow[N_HOT];
    int unsigned sel;
    foreach (last_ow[i]) last_ow[i] = -1;
    for (int i = 0; i < int'(n_ops); i++) begin
      h = $urandom_range(N_HOT - 1, 0);
      la = hot[h];
      sel = $urandom_range(99, 0);
      if (sel < 45) begin
        // partial write, then at once a read of its word and/or another partial write
        t = mk_partial(p, la, ow);
        if (ow >= 0) last_ow[h] = ow;
        n_part++;
        put(t, FG);
        if ($urandom_range(99, 0) < int'(STRICT_PCT)) begin
          wait_closed(t);
          n_strict++;
          put(mk_read(p, la, ow), FG);
          continue;
        end
        if ($urandom_range(99, 0) < 60) put(mk_read(p, la, ow), FG);
        if ($urandom_range(99, 0) < 40) begin
          t = mk_partial(p, la, ow);
          if (ow >= 0) last_ow[h] = ow;
          n_part++;
          put(t, FG);
        end
      end else if (sel < 80) begin
        // whole-word write over a word this port wrote partially: at once behind the partial
        // write, or behind one or two whole-word writes of cold lines (no replay in between)
        if (sel < 70) begin
          ow = owned_word(p);
          t = mk_bytes(p, la, 64'(subset(8'h7F << $urandom_range(1, 0))) << (8 * ow));
          n_part++;
          put(t, FG);
          for (int k = $urandom_range(2, 0); k > 0; k--) begin
            put(mk_whole_word(p, cold[$urandom_range(N_COLD-1, 0)], owned_word(p)), FG);
          end
        end else begin
          ow = (last_ow[h] >= 0) ? last_ow[h] : owned_word(p);
        end
        n_whole++;
        put(mk_whole_word(p, la, ow), FG);
        if ($urandom_range(1, 0) == 0) put(mk_read(p, la, ow), FG);
      end else begin
        // read of a hot line (words another port may have merged)
        put(mk_read(p, la, -1), FG);
      end
    end
  endtask

  // A strict round on hot line la while the background keeps the bank busy: a partial write of
  // port p, after its B a partial write of port q to the same word (coalescing), after its B
  // (in odd rounds) a whole-word write of p over its partially written word, and after the
  // last B a whole-line read: every byte of it has exactly one legal value. The cover counts
  // taken around each step tell whether the entry was still there.
  task strict_round(int r, bit [33:0] la);
    axl_axi_txn  t;
    bit [63:0]   mask;
    int          p;
    int          q;
    int          a;
    int          ow;
    bit [7:0]    m;
    int unsigned c0;
    p = r % int'(NP);
    q = (p + 1) % int'(NP);
    a = $urandom_range(SHARED_WORDS - 1, 0);
    ow = owned_word(p);
    mask = '0;
    mask[8*a+:8] = subset(shared_lanes(p));
    m = subset(8'h7F << $urandom_range(1, 0));
    mask[8*ow+:8] = m;
    t = mk_bytes(p, la, mask);
    put(t, FG);
    wait_closed(t);
    mask = '0;
    mask[8*a+:8] = subset(shared_lanes(q));
    t = mk_bytes(q, la, mask);
    c0 = cov_coalesce[bank];
    put(t, FG);
    wait_closed(t);
    if (cov_coalesce[bank] != c0) n_strict_coal++;
    if (r % 2 == 1) begin
      c0 = cov_clear[bank];
      t = mk_whole_word(p, la, ow);
      put(t, FG);
      wait_closed(t);
      if (cov_clear[bank] != c0) n_strict_clr++;
    end
    c0 = cov_fwd_rd[bank];
    t = mk_line(1'b0, $urandom_range(NP - 1, 0), $urandom_range(7, 0), {la, 6'd0});
    put(t, FG);
    wait_closed(t);
    if (cov_fwd_rd[bank] != c0) n_strict_fwd++;
  endtask

  task strict_phase();
    bit [33:0] la;
    int        h;
    start_background();
    env.wait_cycles(50);
    h = 0;
    for (int r = 0; r < int'(N_STRICT); r++) begin
      la = hot[h];
      strict_round(r, la);
      h = (h + 1 == int'(N_HOT)) ? 0 : h + 1;
    end
    stop_bg = 1'b1;
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test body
  // ---------------------------------------------------------------------------------------------
  function void snapshot(output int unsigned c[4]);
    c[0] = cov_fwd_rd[bank];
    c[1] = cov_coalesce[bank];
    c[2] = cov_clear[bank];
    c[3] = cov_drain[bank];
  endfunction

  task mixed_phase();
    int n_done;
    n_strict = 0;
    n_part = 0;
    n_whole = 0;
    start_background();
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          foreground(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    stop_bg = 1'b1;
    env.wait_idle();
  endtask

  virtual task body();
    int unsigned sets;
    int unsigned c0[4];
    int unsigned c1[4];
    int unsigned d[4];
    longint      t0;
    int unsigned n;
    if ($value$plusargs("MERGE_OPS=%d", n)) n_ops = n;
    set_backpressure(100, 100, 0);
    set_dram(30, 1'b1, 100);
    bank = seed % DV_CFG.num_banks;
    sets = DV_CFG.sets_per_bank;
    check(int'(DV_CFG.num_banks) <= int'(MAX_BANKS), "more banks than the cover counters");
    // Hot and cold lines of the bank, each in a set of its own (no eviction, no set conflict)
    foreach (hot[i]) hot[i] = line_at(bank, (2 * i + 1) % sets, HOT_TAG);
    foreach (cold[i]) cold[i] = line_at(bank, (8 + i) % sets, COLD_TAG);
    $display("merge: bank %0d, %0d hot lines, %0d cold lines, %0d operations per port", bank,
             N_HOT, N_COLD, n_ops);
    // Warm-up: whole-line writes make every line resident and dirty (no tag write later)
    foreach (hot[i]) env.send_throttled(mk_line(1'b1, i % int'(NP), i, {hot[i], 6'd0}), 8);
    foreach (cold[i]) env.send_throttled(mk_line(1'b1, i % int'(NP), i % 8, {cold[i], 6'd0}), 8);
    env.wait_idle();
    foreach (cold[i]) env.send_throttled(mk_line(1'b0, i % int'(NP), i % 8, {cold[i], 6'd0}), 8);
    env.wait_idle();
    fork
      prune_loop();
    join_none
    // Mixed phase
    snapshot(c0);
    t0 = env.cycle();
    mixed_phase();
    snapshot(c1);
    foreach (d[k]) d[k] = c1[k] - c0[k];
    $display("merge: mixed: %0d cycles, %0d partial and %0d whole-word writes to hot lines, %s",
             env.cycle() - t0, n_part, n_whole, $sformatf("%0d reads after the B of their write",
                                                          n_strict));
    $display("merge: mixed: bank %0d merge buffer: %0d reads forwarded, %0d coalesced, %s", bank,
             d[0], d[1], $sformatf("%0d cleared, %0d drained", d[2], d[3]));
    check(
      d[0] >= MIN_EVENTS, $sformatf(
      "mixed: %0d reads got merge buffer words in bank %0d, fewer than %0d", d[0], bank, MIN_EVENTS
      ));
    check(d[1] >= MIN_EVENTS, $sformatf(
          "mixed: %0d partial writes coalesced into an entry in bank %0d, fewer than %0d",
          d[1],
          bank,
          MIN_EVENTS
          ));
    check(d[2] >= MIN_EVENTS, $sformatf(
          "mixed: %0d whole-word writes cleared entry words in bank %0d, fewer than %0d",
          d[2],
          bank,
          MIN_EVENTS
          ));
    // Strict phase
    n_strict_fwd = 0;
    n_strict_coal = 0;
    n_strict_clr = 0;
    snapshot(c0);
    t0 = env.cycle();
    strict_phase();
    snapshot(c1);
    $display("merge: strict: %0d rounds in %0d cycles: %0d reads forwarded, %0d coalesced, %s",
             N_STRICT, env.cycle() - t0, n_strict_fwd, n_strict_coal,
             $sformatf("%0d cleared, %0d drained", n_strict_clr, c1[3] - c0[3]));
    check(n_strict_fwd >= N_STRICT / 2, $sformatf(
          "strict: %0d of %0d reads got merge buffer words, fewer than half", n_strict_fwd, N_STRICT
          ));
    check(
      n_strict_coal >= N_STRICT / 2, $sformatf(
      "strict: %0d of %0d second partial writes coalesced, fewer than half", n_strict_coal, N_STRICT
      ));
    check(n_strict_clr >= N_STRICT / 4, $sformatf(
          "strict: %0d of %0d whole-word writes cleared entry words, fewer than half",
          n_strict_clr,
          N_STRICT / 2
          ));
  endtask
endclass
