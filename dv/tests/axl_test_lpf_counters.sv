// -----------------------------------------------------------------------------------------------
// axl_test_lpf_counters -- match, unmatched, skip and issue counters, the prefetch targets, the
// completion interrupt at the list end, pause and resume (List prefetcher chapter: Replay,
// Contexts and modes; Registers, LPF_* counters, IRQ_STATUS.LPF_DONE).
// Function : software writes a list of 40 never-touched lines, an end-of-list entry (V = 0 with
//            a line address) and a valid entry after it. The last port alone (filter) reads a
//            changed sequence of the entries (removals, insertions, a repeat, an entry outside
//            the window read early, one four ahead read before the three before it), each read
//            200 idle cycles after the previous one. Expected values from the sequence model of
//            the window and of the prefetch pointer (DEPTH 4, reset): MATCH, NOMATCH, SKIP,
//            PLAY_POS, ISSUE (entries issued + list-line prefetches); every entry issued or read
//            is fetched from memory once, every other entry and both entries at and after the
//            end never; the replay ends at entry 40 (PLAY_END, PLAY_BUSY 0, LPF_DONE on
//            IRQ_STATUS and irq_maint_o; IRQ_CLEAR clears it) and later events are not counted.
//            Then pause (STATUS.PAUSED) and continue, a stop, a PLAY_POS write and a start with
//            RESUME to the end, each against the model. DROP_COUNT stays 0 (no record).
// Latency  : DRAM model latency 100 cycles; 200 idle cycles between reads.
// Handshake: APB register accesses; serial AXI reads.
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_counters extends axl_test_lpf_base;
  localparam int unsigned N_LIST = 40;
  localparam int unsigned PLAY_LEN = 8;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned GAP = 200;
  localparam int unsigned LIST_LINE_PF = 6;

  function new(axl_env e);
    super.new("lpf_counters", e);
    max_cycles = 600000;
  endfunction

  task expect_counters(bit [31:0] c[5], string what);
    bit [31:0] pos;
    lpf_read(0, O_PLAY_POS, pos);
    $display("%s: %s: model head %0d match %0d nomatch %0d skip %0d issued %0d", name, what,
             m_head, m_match, m_nomatch, m_skip, m_issued.size());
    check(c[0] == m_match, $sformatf("%s: MATCH_COUNT %0d, model %0d", what, c[0], m_match));
    check(c[1] == m_nomatch, $sformatf("%s: NOMATCH_COUNT %0d, model %0d", what, c[1], m_nomatch));
    check(c[2] == m_skip, $sformatf("%s: SKIP_COUNT %0d, model %0d", what, c[2], m_skip));
    check(pos == m_head, $sformatf("%s: PLAY_POS %0d, model %0d", what, pos, m_head));
    check(c[4] == 0, $sformatf("%s: DROP_COUNT %0d without a record", what, c[4]));
  endtask

  virtual task body();
    bit [33:0]  lst[$];
    bit [33:0]  ev[$];
    bit [33:0]  ev2[$];
    bit [63:0]  words[$];
    bit [33:0]  la_x;
    bit [33:0]  la_y;
    bit [31:0]  c[5];
    bit [31:0]  st;
    bit [31:0]  d;
    axl_axi_txn ts[$];
    bit         demanded[bit [33:0]];
    int         p;
    int unsigned exp_ar;
    int unsigned n_bad;
    set_dram(MEM_LAT, 1'b0, 100);
    set_backpressure(100, 100, 0);
    reg_write(R_CTRL, 32'h0);  // CTRL.PF_ENABLE = 0: only list prefetches
    reg_write(R_IRQ_ENABLE, IRQ_LPF_DONE);
    p = NP - 1;
    fresh_seq(N_LIST, lst);
    la_x = fresh_line();
    la_y = fresh_line();
    seq_words(lst, words);
    words.push_back({1'b0, 29'd0, la_x});  // end of list, with an address
    words.push_back(entry(la_y));  // after the end: not part of the list
    write_list(list_base, words, PLAY_LEN, 0);
    // the changed sequence: two adjacent and one single removal, two inserted new lines, a
    // repeat of a matched entry, an entry twelve ahead of the head (outside the window) read
    // early, an entry four ahead read before the three before it. ISSUE counts the entries
    // issued and the list-line prefetches (a read of list line n prefetches line n + 1 below
    // PLAY_LEN: lines 1 to 6 here).
    foreach (lst[i]) begin
      if (i == 5 || i == 6 || i == 20 || i == 29 || i == 30) continue;
      if (i == 26) ev.push_back(lst[29]);  // four ahead, before 26 to 28
      ev.push_back(lst[i]);
      if (i == 10) begin
        ev.push_back(fresh_line());
        ev.push_back(fresh_line());
      end
      if (i == 13) ev.push_back(lst[12]);  // a matched entry again
      if (i == 17) ev.push_back(lst[30]);  // twelve ahead of the head
    end
    model_replay(words, PLAY_LEN, 0, ev, DEPTH);
    foreach (env.dram[m]) env.dram[m].clear_counters();
    lpf_set_filter(0, 4'(1 << p), 8'hFF);
    lpf_set_play(0, list_base, PLAY_LEN);
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH, 0));
    env.wait_cycles(600);
    chase(ev, p, 0, GAP, ts);
    lpf_wait_status(0, ST_PLAY_BUSY, 32'h0, st);
    check((st & 32'h7F) == ST_PLAY_END, $sformatf("at the list end: LPF_STATUS 0x%02h", st));
    lpf_counters(0, c);
    expect_counters(c, "changed sequence");
    check(c[3] == m_issued.size() + LIST_LINE_PF, $sformatf(
          "ISSUE_COUNT %0d, model %0d entries + %0d list lines", c[3], m_issued.size(), LIST_LINE_PF
          ));
    foreach (ev[k]) demanded[ev[k]] = 1'b1;
    n_bad = 0;
    foreach (lst[i]) begin
      exp_ar = (m_issued.exists(i) || demanded.exists(lst[i])) ? 1 : 0;
      if (ars_of(lst[i]) != exp_ar) begin
        n_bad++;
        $display("ERROR: %s: entry %0d line 0x%09h fetched %0d times, expected %0d", name, i,
                 lst[i], ars_of(lst[i]), exp_ar);
      end
    end
    check(n_bad == 0, $sformatf("%0d entries fetched from memory other than the model says", n_bad
          ));
    check(ars_of(la_x) == 0 && ars_of(la_y) == 0, "an entry at or after the list end was fetched");
    reg_read(R_IRQ_STATUS, d);
    check((d & IRQ_LPF_DONE) != 0, $sformatf("IRQ_STATUS.LPF_DONE not set at the end (0x%0h)", d));
    check(g_irq_maint, "irq_maint_o low at the list end with LPF_DONE enabled");
    // events after the end are not counted
    chase('{la_y, lst[0]}, p, 0, 20, ts);
    lpf_counters(0, c);
    check(c[0] == m_match && c[1] == m_nomatch, "events after the replay end were counted");
    reg_write(R_IRQ_CLEAR, IRQ_LPF_DONE);
    env.wait_cycles(4);
    check(!g_irq_maint, "irq_maint_o high after IRQ_CLEAR");
    lpf_write(0, O_CTRL, ctrl_val(MODE_OFF, DEPTH, 0));
    // Pause and continue, on the resident lines
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH, 0));
    env.wait_cycles(300);
    chase(lst[0:9], p, 0, 20, ts);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH, 0) | CTRL_PAUSE);
    lpf_read(0, O_STATUS, st);
    check((st & 32'h7F) == (ST_PLAY_BUSY | ST_PAUSED), $sformatf("paused: LPF_STATUS 0x%02h", st));
    chase(lst[10:14], p, 0, 20, ts);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH, 0));
    chase(lst[15:17], p, 0, 20, ts);
    env.wait_cycles(10);
    ev2 = {lst[0:9], lst[15:17]};
    model_replay(words, PLAY_LEN, 0, ev2, DEPTH);
    lpf_counters(0, c);
    expect_counters(c, "pause and continue");
    // stop, move the head, resume from there
    lpf_stop(0, ctrl_val(MODE_OFF, DEPTH, 0));
    lpf_read(0, O_PLAY_POS, d);
    check(d == m_head, $sformatf("PLAY_POS %0d after the stop, model %0d", d, m_head));
    lpf_write(0, O_PLAY_POS, 32'd20);
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH, 0) | CTRL_RESUME);
    lpf_read(0, O_PLAY_POS, d);
    check(d == 20, $sformatf("PLAY_POS %0d after a start with RESUME, written 20", d));
    env.wait_cycles(300);
    chase(lst[20:39], p, 0, 20, ts);
    lpf_wait_status(0, ST_PLAY_BUSY, 32'h0, st);
    model_replay(words, PLAY_LEN, 20, lst[20:39], DEPTH);
    lpf_counters(0, c);
    expect_counters(c, "resume at 20");
    check((st & 32'h7F) == ST_PLAY_END, $sformatf("resumed replay end: LPF_STATUS 0x%02h", st));
    lpf_write(0, O_CTRL, ctrl_val(MODE_OFF, DEPTH, 0));
    reg_write(R_IRQ_CLEAR, IRQ_LPF_DONE);
  endtask
endclass
