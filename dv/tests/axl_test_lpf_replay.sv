// -----------------------------------------------------------------------------------------------
// axl_test_lpf_replay -- replay of a recorded irregular read sequence and its hit figure
// (List prefetcher chapter: Replay, Hit for the figures; Gateway target at least 80%).
// Function : CTRL.PF_ENABLE 0 (only the list prefetcher prefetches), no backpressure. Port 0
//            reads 512 distinct never-touched lines (one per 4 KiB page of a 16 MiB region) with
//            partition 1 as a dependent chain, each whole-line read 16 idle cycles after the
//            previous one's last R beat. Pass 1: context 0 records it (filter port 0, a list of
//            65 lines); REC_POS must be 512; the expected list goes into the reference model (the
//            final DRAM image checks it); then a whole-cache clean and invalidate. Pass 2: context
//            0 replays the list (DEPTH 8), the sequence is read again 400 cycles after the start
//            (lpf_perturb: 5% of the addresses removed, 5% new ones inserted). Figure:
//            PART_HIT_COUNT1 / (HIT + MISS) over pass 2, and the share of pass 2 reads at most 20
//            cycles from AR to first R; on Gateway both must reach the target. Every pass 2 event
//            counted once as matched or unmatched; the counters against the window's sequence
//            model are reported; an unperturbed replay ends (PLAY_END, LPF_DONE) at entry 512.
//            +LPF_SW_LIST=1 (a measurement, not the figure): pass 2 replays a list software wrote.
// Latency  : DRAM model latency 100 cycles.
// Handshake: serial AXI reads; APB register accesses.
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_replay extends axl_test_lpf_base;
  localparam int unsigned N_SEQ = 512;
  localparam int unsigned GAP = 16;
  localparam int unsigned LIST_LEN = 65;
  localparam int unsigned PART = 1;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned LOAD_WAIT = 400;
  int unsigned pct_del = 0;
  int unsigned pct_ins = 0;
  real         target = 0.80;
  int unsigned sw_list = 0;  // +LPF_SW_LIST=1: replay a list written by software (measurement)

  function new(axl_env e, string test_name = "lpf_replay");
    super.new(test_name, e);
    max_cycles = 1500000;
    do_readback = 1'b0;
  endfunction

  virtual task body();
    bit [33:0]   seq[$];
    bit [33:0]   seq2[$];
    bit [63:0]   words[$];
    axl_axi_txn  ts[$];
    bit [31:0]   c[5];
    bit [31:0]   d;
    bit [31:0]   hits;
    bit [31:0]   misses;
    bit [31:0]   all_hits;
    bit [31:0]   all_misses;
    int          n_del;
    int          n_ins;
    int          h;
    int          l;
    int          m;
    string       trace;
    real         fig_cnt;
    real         fig_lat;
    bit          exact;
    set_backpressure(100, 100, 0);
    set_dram(MEM_LAT, 1'b0, 100);
    reg_write(R_CTRL, 32'h0);  // CTRL.PF_ENABLE = 0
    reg_write(R_IRQ_ENABLE, IRQ_LPF_DONE);
    fresh_seq(N_SEQ, seq);
    // Pass 1: record
    lpf_set_filter(0, 4'b0001, 8'hFF);
    lpf_set_rec(0, list_base, LIST_LEN);
    lpf_write(0, O_CTRL, ctrl_val(MODE_RECORD, DEPTH, 0));
    chase(seq, 0, PART, GAP, ts);
    env.wait_cycles(20);
    lpf_stop(0, ctrl_val(MODE_OFF, DEPTH, 0));
    lpf_read(0, O_REC_POS, d);
    check(d == N_SEQ, $sformatf("pass 1: REC_POS %0d, %0d misses sent", d, N_SEQ));
    seq_words(seq, words);
    model_list(list_base, words, rec_lines(N_SEQ, LIST_LEN), env.cycle());
    classify(ts, h, l, m, trace);
    $display("PERF %s: pass 1 (record): %0d hits, %0d late, %0d misses by latency", name, h, l, m);
    void'($value$plusargs("LPF_SW_LIST=%d", sw_list));
    if (sw_list) begin
      // measurement beside the figure: the list software would have recorded, written through
      // port 0, replaces whatever the record wrote
      write_list(list_base, words, LIST_LEN, 0);
      $display("%s: +LPF_SW_LIST=1: pass 2 replays the list written by software", name);
    end
    clean_inval_all();
    reg_write(R_IRQ_CLEAR, IRQ_LPF_DONE);
    // Pass 2: replay
    perturb(seq, pct_del, pct_ins, seq2, n_del, n_ins);
    part_counters_clear(PART);
    reg_write(R_HIT, 32'h0);
    reg_write(R_MISS, 32'h0);
    lpf_clear_counters(0);
    lpf_set_play(0, list_base, LIST_LEN);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH, 0));
    // the first list lines load before the reads, as the reference's code stalls at the start
    // of the repeated segment
    env.wait_cycles(LOAD_WAIT);
    chase(seq2, 0, PART, GAP, ts);
    env.wait_cycles(40);
    part_counters(PART, hits, misses);
    reg_read(R_HIT, all_hits);
    reg_read(R_MISS, all_misses);
    lpf_counters(0, c);
    classify(ts, h, l, m, trace);
    $display("%s: pass 2: HIT_COUNT %0d, MISS_COUNT %0d (all partitions, list traffic included)",
             name, all_hits, all_misses);
    fig_cnt = (hits + misses > 0) ? real'(hits) / real'(hits + misses) : 0.0;
    fig_lat = real'(h) / real'(ts.size());
    $display("PERF %s: pass 2 trace: %s", name, trace);
    $display("PERF %s: pass 2 (replay, %0d reads, %0d removed, %0d inserted): %s %0.1f%%%s", name,
             seq2.size(), n_del, n_ins, "PART_HIT_COUNT1 / (HIT + MISS)", 100.0 * fig_cnt,
             $sformatf(" (%0d hits, %0d misses), target >= %0.0f%%", hits, misses, 100.0 * target));
    $display("PERF %s: pass 2 by latency (hit <= %0d cycles AR to first R): %0d hits %0.1f%%, %s",
             name, HIT_MAX, h, 100.0 * fig_lat, $sformatf("%0d late, %0d misses", l, m));
    model_replay(words, LIST_LEN, 0, seq2);
    lpf_read(0, O_PLAY_POS, d);
    $display("%s: window model: head %0d match %0d nomatch %0d skip %0d; design head %0d", name,
             m_head, m_match, m_nomatch, m_skip, d);
    // exact only where every list line loads before its events, which the chapter's timing
    // does not promise under this load: reported, not required
    exact = (c[0] == m_match && c[1] == m_nomatch && c[2] == m_skip && d == m_head);
    if (!exact) $display("%s: the design's counters differ from the window model", name);
    check(hits + misses == seq2.size(), $sformatf(
          "PART_HIT_COUNT1 + PART_MISS_COUNT1 = %0d for %0d reads", hits + misses, seq2.size()));
    check(c[0] + c[1] == seq2.size(), $sformatf(
          "MATCH %0d + NOMATCH %0d for %0d filtered events", c[0], c[1], seq2.size()));
    check(c[4] == 0, "DROP_COUNT moved without a record");
    if (pct_del == 0 && pct_ins == 0) begin
      check(c[0] == N_SEQ, $sformatf("exact replay: MATCH_COUNT %0d of %0d", c[0], N_SEQ));
      check(d == N_SEQ, $sformatf("exact replay: PLAY_POS %0d, expected %0d", d, N_SEQ));
      lpf_wait_status(0, ST_PLAY_BUSY, 32'h0, d);
      check((d & 32'h7F) == ST_PLAY_END, $sformatf("exact replay: LPF_STATUS 0x%02h", d));
      reg_read(R_IRQ_STATUS, d);
      check((d & IRQ_LPF_DONE) != 0, "exact replay: IRQ_STATUS.LPF_DONE not set at the list end");
    end
    if (PRESET_NAME == "gateway") begin
      check(
        fig_cnt >= target, $sformatf(
        "replay hit rate %0.1f%% (PART_HIT_COUNT1) below %0.0f%%", 100.0 * fig_cnt, 100.0 * target
        ));
      check(fig_lat >= target, $sformatf(
            "replay hit rate %0.1f%% by latency below %0.0f%%", 100.0 * fig_lat, 100.0 * target));
    end
    lpf_write(0, O_CTRL, ctrl_val(MODE_OFF, DEPTH, 0));
  endtask
endclass
