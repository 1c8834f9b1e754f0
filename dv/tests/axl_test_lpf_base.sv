// -----------------------------------------------------------------------------------------------
// axl_test_lpf_base -- shared part of the list prefetcher tests (List prefetcher chapter).
// Function : register access of a list context (LPF_* group, IRQ bits LPF_DONE and LPF_ERR);
//            sequences of never-touched lines, one per 4 KiB page of a test region, so that
//            every first access is a miss by construction and no stream prefetch reaches
//            another line of the sequence; a dependent (pointer-chasing) read loop that sends
//            one read after the previous one's last R beat plus a gap; the list image of a
//            sequence in the chapter's format (64-bit entries, V bit 63, line address [33:0],
//            zero padding, all-zero marker line) entered into the reference model as one
//            full-line write per list line, so that reads of the list and the final DRAM image
//            are checked against it; a sequence model of the match window (head, matches,
//            skips, unmatched events) for serial events; the hit figure of a pass, as
//            perf_prefetch classifies a read by its latency and as the chapter counts it
//            (PART_HIT_COUNT / PART_MISS_COUNT of the pass's partition).
// Latency  : APB transfers; serial reads.
// Handshake: tests extend body().
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_base extends axl_test_base;
  // Registers of the top (Registers chapter)
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam bit [11:0] R_IRQ_STATUS = 12'h120;
  localparam bit [11:0] R_IRQ_ENABLE = 12'h124;
  localparam bit [11:0] R_IRQ_CLEAR = 12'h128;
  localparam bit [11:0] R_HIT = 12'h140;
  localparam bit [11:0] R_MISS = 12'h144;
  localparam bit [11:0] R_PART_HIT0 = 12'h180;
  localparam bit [11:0] R_PART_MISS0 = 12'h1A0;
  localparam bit [31:0] IRQ_LPF_DONE = 32'h4;
  localparam bit [31:0] IRQ_LPF_ERR = 32'h8;
  // List prefetcher group: context c at 0x200 + 0x40 * c
  localparam bit [11:0] LPF_GROUP = 12'h200;
  localparam bit [11:0] LPF_STRIDE = 12'h040;
  localparam bit [11:0] O_CTRL = 12'h00;
  localparam bit [11:0] O_FILTER = 12'h04;
  localparam bit [11:0] O_REC_BASE_LO = 12'h08;
  localparam bit [11:0] O_REC_BASE_HI = 12'h0C;
  localparam bit [11:0] O_REC_LEN = 12'h10;
  localparam bit [11:0] O_PLAY_BASE_LO = 12'h14;
  localparam bit [11:0] O_PLAY_BASE_HI = 12'h18;
  localparam bit [11:0] O_PLAY_LEN = 12'h1C;
  localparam bit [11:0] O_STATUS = 12'h20;
  localparam bit [11:0] O_REC_POS = 12'h24;
  localparam bit [11:0] O_PLAY_POS = 12'h28;
  localparam bit [11:0] O_MATCH = 12'h2C;
  localparam bit [11:0] O_NOMATCH = 12'h30;
  localparam bit [11:0] O_SKIP = 12'h34;
  localparam bit [11:0] O_ISSUE = 12'h38;
  localparam bit [11:0] O_DROP = 12'h3C;
  // LPF_CTRL fields
  localparam int unsigned MODE_OFF = 0;
  localparam int unsigned MODE_RECORD = 1;
  localparam int unsigned MODE_REPLAY = 2;
  localparam int unsigned MODE_REC_REPLAY = 3;
  localparam bit [31:0] CTRL_PAUSE = 32'h4;
  localparam bit [31:0] CTRL_RESUME = 32'h8;
  localparam int unsigned CTRL_DEPTH_LSB = 8;
  localparam int unsigned CTRL_PART_LSB = 12;
  localparam int unsigned DEPTH_RESET = 4;
  // LPF_STATUS bits
  localparam bit [31:0] ST_REC_BUSY = 32'h01;
  localparam bit [31:0] ST_PLAY_BUSY = 32'h02;
  localparam bit [31:0] ST_REC_END = 32'h04;
  localparam bit [31:0] ST_PLAY_END = 32'h08;
  localparam bit [31:0] ST_RD_ERR = 32'h10;
  localparam bit [31:0] ST_WR_ERR = 32'h20;
  localparam bit [31:0] ST_PAUSED = 32'h40;
  // List format
  localparam int unsigned ENTRIES_PER_LINE = 8;
  localparam int unsigned WIN = 8;  // window entries
  // Hit classification of perf_prefetch (100-cycle memory)
  localparam int unsigned HIT_MAX = 20;
  localparam int unsigned MISS_MIN = 100;
  localparam int unsigned MEM_LAT = 100;
  localparam longint POLL_MAX = 200000;  // cycles a status poll waits at most

  // Test regions (4 KiB pages handed out once each); the list regions are apart from them
  bit [39:0] data_base = 40'h05_0000_0000;
  int unsigned data_pages = 4096;  // 16 MiB of pages
  bit [39:0] list_base = 40'h06_0000_0000;
  bit        page_used[int unsigned];
  bit [33:0] touched[bit [33:0]];  // every data line the test has handed out

  function new(string test_name, axl_env e);
    super.new(test_name, e);
  endfunction

  function bit [11:0] lpf_reg(int ctx, bit [11:0] off);
    return LPF_GROUP + LPF_STRIDE * 12'(ctx) + off;
  endfunction

  bit [1:0] mode_of[2];  // MODE last written per context (for the cover points)

  task lpf_write(int ctx, bit [11:0] off, bit [31:0] d);
    reg_write(lpf_reg(ctx, off), d);
    if (off == O_CTRL) begin
      if (mode_of[ctx] == 2'd0 && d[1:0] == 2'd1)
        axl_cov_points::lpf(axl_cov_points::LPF_START_RECORD);
      if (mode_of[ctx] == 2'd0 && d[1:0] == 2'd2)
        axl_cov_points::lpf(axl_cov_points::LPF_START_REPLAY);
      if (mode_of[ctx] == 2'd0 && d[1:0] == 2'd3) begin
        axl_cov_points::lpf(axl_cov_points::LPF_START_REC_REPLAY);
      end
      if (mode_of[ctx] == 2'd0 && d[1] && d[3]) axl_cov_points::lpf(axl_cov_points::LPF_RESUME);
      if (mode_of[ctx] != 2'd0 && d[1:0] == mode_of[ctx] && d[2]) begin
        axl_cov_points::lpf(axl_cov_points::LPF_PAUSE);
      end
      mode_of[ctx] = d[1:0];
    end
  endtask

  task lpf_read(int ctx, bit [11:0] off, output bit [31:0] d);
    reg_read(lpf_reg(ctx, off), d);
    if (off == O_STATUS) begin
      if (d[2]) axl_cov_points::lpf(axl_cov_points::LPF_REC_END);
      if (d[3]) axl_cov_points::lpf(axl_cov_points::LPF_PLAY_END);
      if (d[4]) axl_cov_points::lpf(axl_cov_points::LPF_RD_ERR);
    end
  endtask

  // A write that the chapter refuses: PSLVERR expected
  task lpf_write_refused(int ctx, bit [11:0] off, bit [31:0] d, string what);
    bit err;
    env.apb.write(lpf_reg(ctx, off), d, 4'hF, err);
    check(err, $sformatf("%s: not refused (no PSLVERR)", what));
  endtask

  function bit [31:0] ctrl_val(int unsigned mode, int unsigned depth, int unsigned part);
    return 32'(mode) | (32'(depth) << CTRL_DEPTH_LSB) | (32'(part) << CTRL_PART_LSB);
  endfunction

  // List bases and lengths of a context
  task lpf_set_rec(int ctx, bit [39:0] base, int unsigned len);
    lpf_write(ctx, O_REC_BASE_LO, {base[31:6], 6'd0});
    lpf_write(ctx, O_REC_BASE_HI, 32'(base[39:32]));
    lpf_write(ctx, O_REC_LEN, 32'(len));
  endtask

  task lpf_set_play(int ctx, bit [39:0] base, int unsigned len);
    lpf_write(ctx, O_PLAY_BASE_LO, {base[31:6], 6'd0});
    lpf_write(ctx, O_PLAY_BASE_HI, 32'(base[39:32]));
    lpf_write(ctx, O_PLAY_LEN, 32'(len));
  endtask

  task lpf_set_filter(int ctx, bit [3:0] port_mask, bit [7:0] part_mask);
    lpf_write(ctx, O_FILTER, {16'd0, part_mask, 4'd0, port_mask});
  endtask

  // Clear the five counters of a context
  task lpf_clear_counters(int ctx);
    lpf_write(ctx, O_MATCH, 32'h0);
    lpf_write(ctx, O_NOMATCH, 32'h0);
    lpf_write(ctx, O_SKIP, 32'h0);
    lpf_write(ctx, O_ISSUE, 32'h0);
    lpf_write(ctx, O_DROP, 32'h0);
  endtask

  task lpf_counters(int ctx, output bit [31:0] c[5]);
    lpf_read(ctx, O_MATCH, c[0]);
    lpf_read(ctx, O_NOMATCH, c[1]);
    lpf_read(ctx, O_SKIP, c[2]);
    lpf_read(ctx, O_ISSUE, c[3]);
    lpf_read(ctx, O_DROP, c[4]);
    axl_cov_points::lpf(axl_cov_points::LPF_MATCH, c[0]);
    axl_cov_points::lpf(axl_cov_points::LPF_NOMATCH, c[1]);
    axl_cov_points::lpf(axl_cov_points::LPF_SKIP, c[2]);
    axl_cov_points::lpf(axl_cov_points::LPF_ISSUE, c[3]);
    axl_cov_points::lpf(axl_cov_points::LPF_DROP, c[4]);
    $display("%s: context %0d counters: match %0d nomatch %0d skip %0d issue %0d drop %0d", name,
             ctx, c[0], c[1], c[2], c[3], c[4]);
  endtask

  // Stop a context and wait until its record flush is complete (REC_BUSY 0)
  task lpf_stop(int ctx, bit [31:0] ctrl_rest);
    bit [31:0] st;
    lpf_write(ctx, O_CTRL, ctrl_rest & ~32'h3);
    lpf_wait_status(ctx, ST_REC_BUSY | ST_PLAY_BUSY, 32'h0, st);
  endtask

  // Poll LPF_STATUS until (status & mask) == val; a time-out fails the test
  task lpf_wait_status(int ctx, bit [31:0] mask, bit [31:0] val, output bit [31:0] st,
                       input longint max_wait = POLL_MAX);
    longint t0;
    t0 = env.cycle();
    forever begin
      lpf_read(ctx, O_STATUS, st);
      if ((st & mask) == val) break;
      if (env.cycle() - t0 > max_wait) begin
        fail($sformatf(
             "context %0d: LPF_STATUS 0x%02h, waited %0d cycles for 0x%02h under 0x%02h",
             ctx,
             st,
             max_wait,
             val,
             mask
             ));
        break;
      end
      env.wait_cycles(16);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequences of never-touched lines
  // ---------------------------------------------------------------------------------------------
  // A line in a 4 KiB page of the data region that no earlier call has used; the line within
  // the page is random. Lines of distinct pages are never within one stream's page, so the
  // stream prefetcher (which stops at the 4 KiB boundary at reset) cannot reach another line
  // of the sequence.
  function bit [33:0] fresh_line();
    int unsigned pg;
    bit [33:0]   la;
    do pg = $urandom_range(data_pages - 1, 0); while (page_used.exists(pg));
    page_used[pg] = 1'b1;
    la = data_base[39:6] + 34'(pg) * 34'd64 + 34'($urandom_range(63, 0));
    touched[la] = la;
    return la;
  endfunction

  function void fresh_seq(int n, ref bit [33:0] seq[$]);
    seq.delete();
    for (int i = 0; i < n; i++) seq.push_back(fresh_line());
  endfunction

  // The sequence with about pct_del % of its addresses removed and pct_ins % new ones inserted
  // at random places; no two removals are adjacent (so that a window of eight entries always
  // reaches the next address that occurs again) and an insertion never replaces a removal.
  function void perturb(bit [33:0] seq[$], int unsigned pct_del, int unsigned pct_ins,
                        ref bit [33:0] out[$], output int n_del, output int n_ins);
    bit del_prev;
    out.delete();
    n_del = 0;
    n_ins = 0;
    del_prev = 1'b0;
    foreach (seq[i]) begin
      if ($urandom_range(99, 0) < pct_ins) begin
        out.push_back(fresh_line());
        n_ins++;
      end
      if (!del_prev && i > 0 && i < seq.size() - 1 && $urandom_range(99, 0) < pct_del) begin
        n_del++;
        del_prev = 1'b1;
        continue;
      end
      del_prev = 1'b0;
      out.push_back(seq[i]);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Dependent read loop: one whole-line read at a time on port p with AxUSER {hint 0, part};
  // the next is sent when the previous one's last R beat has arrived plus gap cycles.
  // ---------------------------------------------------------------------------------------------
  task chase(bit [33:0] seq[$], int p, int unsigned part, int gap, ref axl_axi_txn out[$]);
    axl_axi_txn t;
    out.delete();
    foreach (seq[i]) begin
      t = mk_line(1'b0, p, i % 8, {seq[i], 6'd0});
      t.user = {2'b00, 3'(part)};
      env.send(t);
      wait (t.closed);
      out.push_back(t);
      env.wait_cycles(gap);
    end
  endtask

  // Hits of a pass by latency (perf_prefetch's rule: a hit is at most HIT_MAX cycles from AR
  // handshake to first R; at least MISS_MIN waited for memory; between is late)
  function void classify(axl_axi_txn ts[$], output int hit, output int late, output int miss,
                         output string trace);
    longint lat;
    hit = 0;
    late = 0;
    miss = 0;
    trace = "";
    foreach (ts[i]) begin
      lat = read_latency(ts[i]);
      if (lat <= longint'(HIT_MAX)) begin
        hit++;
        trace = {trace, "h"};
      end else if (lat < longint'(MISS_MIN)) begin
        late++;
        trace = {trace, "l"};
      end else begin
        miss++;
        trace = {trace, "m"};
      end
    end
  endfunction

  // Partition counters (cleared before a pass, read after it)
  task part_counters_clear(int unsigned part);
    reg_write(R_PART_HIT0 + 12'(4 * part), 32'h0);
    reg_write(R_PART_MISS0 + 12'(4 * part), 32'h0);
  endtask

  task part_counters(int unsigned part, output bit [31:0] hits, output bit [31:0] misses);
    reg_read(R_PART_HIT0 + 12'(4 * part), hits);
    reg_read(R_PART_MISS0 + 12'(4 * part), misses);
  endtask

  // ---------------------------------------------------------------------------------------------
  // List images
  // ---------------------------------------------------------------------------------------------
  static function bit [63:0] entry(bit [33:0] la);
    return {1'b1, 29'd0, la};
  endfunction

  // The lines a record of n entries writes into a list of len lines (List prefetcher chapter,
  // List format): the entries, zero padding to the line end, and an all-zero line when the list
  // ends at a line end before the list length
  static function int unsigned rec_lines(int unsigned n, int unsigned len);
    int unsigned l;
    l = (n + ENTRIES_PER_LINE - 1) / ENTRIES_PER_LINE;
    if (n % ENTRIES_PER_LINE == 0 && l < len) l++;
    if (l > len) l = len;
    return l;
  endfunction

  // Enter lines [0, n_lines) of the list image words[] (zero beyond its end) at base into the
  // reference model as full-line writes completed at cycle t (the list writes of the design
  // are all complete before it; nothing reads the list lines before it)
  function void model_list(bit [39:0] base, bit [63:0] words[$], int unsigned n_lines, longint t);
    axl_axi_txn w;
    int unsigned beats;
    int unsigned wpb;
    bit [63:0]   v;
    beats = AXL_LINE_BYTES / PBYTES;
    wpb = (PBYTES >= 8) ? PBYTES / 8 : 1;
    for (int unsigned l = 0; l < n_lines; l++) begin
      w = mk_line(1'b1, 0, 0, base + 40'(64 * l));
      for (int unsigned b = 0; b < beats; b++) begin
        w.data[b] = '0;
        for (int unsigned k = 0; k < wpb; k++) begin
          v = (l * 8 + b * wpb + k < words.size()) ? words[l*8+b*wpb+k] : 64'd0;
          w.data[b][64*k+:64] = v;
        end
        w.strb[b] = 16'((1 << PBYTES) - 1);
      end
      w.t_addr = t;
      w.t_first = t;
      w.t_done = t;
      w.resp.delete();
      w.resp.push_back(2'b00);
      env.model.apply_write(w, PBYTES);
    end
  endfunction

  function void seq_words(bit [33:0] seq[$], ref bit [63:0] words[$]);
    words.delete();
    foreach (seq[i]) words.push_back(entry(seq[i]));
  endfunction

  // Read n_lines lines from base on port p, one at a time; the scoreboard checks them
  task read_lines(bit [39:0] base, int unsigned n_lines, int p);
    axl_axi_txn t;
    for (int unsigned l = 0; l < n_lines; l++) begin
      t = mk_line(1'b0, p, 9, base + 40'(64 * l));
      env.send_throttled(t, 8);
    end
    env.wait_idle();
  endtask

  // Write a list (words, zero after them) into the DRAM models directly, as software would
  // have placed it in memory before the test: no port reads these lines, so the reference
  // model is not told
  function void dram_list(bit [39:0] base, bit [63:0] words[$], int unsigned n_lines);
    int unsigned m;
    bit [63:0]   v;
    for (int unsigned i = 0; i < n_lines * 8; i++) begin
      v = (i < words.size()) ? words[i] : 64'd0;
      m = mctl.mport_of(base[39:6] + 34'(i / 8));
      for (int k = 0; k < 8; k++) env.dram[m].poke(base + 40'(8 * i + k), v[8*k+:8]);
    end
  endfunction

  // Write a list (words, zero after them) through port p as full-line writes (checked and
  // recorded by the scoreboard like any write)
  task write_list(bit [39:0] base, bit [63:0] words[$], int unsigned n_lines, int p);
    axl_axi_txn w;
    int unsigned beats;
    int unsigned wpb;
    beats = AXL_LINE_BYTES / PBYTES;
    wpb = PBYTES / 8;
    for (int unsigned l = 0; l < n_lines; l++) begin
      w = mk_line(1'b1, p, 10, base + 40'(64 * l));
      for (int unsigned b = 0; b < beats; b++) begin
        w.data[b] = '0;
        for (int unsigned k = 0; k < wpb; k++) begin
          w.data[b][64*k+:64] = (l * 8 + b * wpb + k < words.size()) ? words[l*8+b*wpb+k] : 64'd0;
        end
        w.strb[b] = 16'((1 << PBYTES) - 1);
      end
      env.send_throttled(w, 8);
    end
    env.wait_idle();
  endtask

  // Whole-cache clean and invalidate through the maintenance registers, then wait for it
  task clean_inval_all();
    axl_maint_ctl::cmd_t c;
    bit     err;
    bit     ok;
    longint t_busy;
    c = mctl.mk_all(axl_maint_ctl::K_CLEAN_INV);
    mctl.push(c, err);
    check(!err, "whole-cache clean-invalidate refused");
    mctl.wait_done(400000, ok, t_busy);
    check(ok, "whole-cache clean-invalidate did not complete");
    // the IRQ_STATUS.MAINT it raised is not a list prefetcher event
    reg_write(R_IRQ_CLEAR, 32'h2);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence model of the match window for serial events (one event per cycle, every entry of
  // the window loaded when its event arrives): the chapter's rules of Replay. Entries of list
  // index at or after E (first V = 0, or 8 * len) are not part of the list.
  // ---------------------------------------------------------------------------------------------
  int unsigned m_head;
  int unsigned m_match;
  int unsigned m_nomatch;
  int unsigned m_skip;

  static function int unsigned list_end(bit [63:0] words[$], int unsigned len);
    foreach (words[i]) if (i < int'(8 * len) && !words[i][63]) return i;
    return (words.size() < 8 * len) ? words.size() : 8 * len;
  endfunction

  // Prefetch issue with every prefetch taken before the next event: the pointer q follows the
  // head when the head moves past it and issues every entry of [q, min(h + depth, E))
  int unsigned m_q;
  bit          m_issued[int unsigned];

  function void model_issue(int unsigned e, int unsigned depth);
    if (m_q < m_head) m_q = m_head;
    while (m_q < m_head + depth && m_q < e) begin
      m_issued[m_q] = 1'b1;
      m_q++;
    end
  endfunction

  function void model_replay(bit [63:0] words[$], int unsigned len, int unsigned start,
                             bit [33:0] evts[$], input int unsigned depth = 8);
    int unsigned e;
    int          m;
    e = list_end(words, len);
    m_head = start;
    m_match = 0;
    m_nomatch = 0;
    m_skip = 0;
    m_q = start;
    m_issued.delete();
    model_issue(e, depth);
    foreach (evts[k]) begin
      if (m_head >= e) break;  // the replay ended: later events are not matched or counted
      m = -1;
      for (int unsigned i = m_head; i < m_head + WIN && i < e; i++) begin
        if (words[i][33:0] == evts[k]) begin
          m = int'(i);
          break;
        end
      end
      if (m < 0) begin
        m_nomatch++;
      end else begin
        m_match++;
        m_skip += (int'(m) - int'(m_head));
        m_head = m + 1;
        model_issue(e, depth);
      end
    end
  endfunction
endclass
