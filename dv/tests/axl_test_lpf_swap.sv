// -----------------------------------------------------------------------------------------------
// axl_test_lpf_swap -- record-and-replay lets a changed sequence take over (List prefetcher
// chapter: Record, mode 3; Replay, Record-and-replay and the list swap).
// Function : CTRL.PF_ENABLE 0, DRAM model latency 100. Pass 1: context 0 records a sequence S1
//            of 96 never-touched lines (one per 4 KiB page, dependent reads of port 0, 16 idle
//            cycles apart) into list A. The cache is cleaned and invalidated. Pass 2: mode
//            RECORD_REPLAY, playing A and recording into list B, on S2 = S1 with 10% of the
//            addresses removed (never two adjacent) and 10% new lines inserted. Every event of
//            S2 is a miss (an inserted line or an entry not prefetched) or matches its entry in
//            the window (the order of S1 is kept and at most one entry is skipped at a time), so
//            mode 3 records exactly S2: REC_POS = |S2| and list B, entered into the reference
//            model, is read back and checked by the scoreboard. Software swaps the lists (play B
//            with ceil(REC_POS / 8) lines and its marker line, record into A), the cache is
//            cleaned and invalidated again, and pass 3 runs S2 in mode 3 again: A then holds S2
//            (checked the same way) and the replay of B reaches its end (PLAY_END). The hit
//            figures of passes 2 and 3 (PART_HIT_COUNT1 ratio and latency rule) and the
//            counters against the window model are reported. Data by the scoreboards.
// Latency  : DRAM model latency 100 cycles.
// Handshake: serial AXI reads; APB register accesses.
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_swap extends axl_test_lpf_base;
  localparam int unsigned N_SEQ = 96;
  localparam int unsigned GAP = 16;
  localparam int unsigned LIST_LEN = 16;
  localparam int unsigned PART = 1;
  localparam int unsigned DEPTH = 8;

  function new(axl_env e);
    super.new("lpf_swap", e);
    max_cycles = 1000000;
    do_readback = 1'b0;
  endfunction

  // One mode-3 pass of seq, playing play_base (play_len lines) and recording into rec_base;
  // the recorded list must equal seq
  task pass3(string what, bit [33:0] seq[$], bit [63:0] play_words[$], bit [39:0] play_base,
             int unsigned play_len, bit [39:0] rec_base);
    axl_axi_txn  ts[$];
    bit [63:0]   words[$];
    bit [31:0]   c[5];
    bit [31:0]   d;
    bit [31:0]   hits;
    bit [31:0]   misses;
    int          h;
    int          l;
    int          m;
    string       trace;
    part_counters_clear(PART);
    lpf_clear_counters(0);
    lpf_set_play(0, play_base, play_len);
    lpf_set_rec(0, rec_base, LIST_LEN);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REC_REPLAY, DEPTH, 0));
    env.wait_cycles(400);
    chase(seq, 0, PART, GAP, ts);
    env.wait_cycles(40);
    part_counters(PART, hits, misses);
    lpf_counters(0, c);
    lpf_wait_status(0, ST_PLAY_BUSY, 32'h0, d, 4000);
    check((d & (ST_PLAY_BUSY | ST_PLAY_END)) == ST_PLAY_END, $sformatf(
          "%s: replay has not reached its end (LPF_STATUS 0x%02h)", what, d));
    classify(ts, h, l, m, trace);
    $display("PERF %s: %s: %0d reads, PART_HIT_COUNT1 %0d of %0d (%0.1f%%), %s%0d late %0d miss",
             name, what, seq.size(), hits, hits + misses,
             (hits + misses > 0) ? 100.0 * real'(hits) / real'(hits + misses) : 0.0,
             "by latency: hit ", h, l, m);
    model_replay(play_words, play_len, 0, seq, DEPTH);
    lpf_read(0, O_PLAY_POS, d);
    $display("%s: %s: window model head %0d match %0d nomatch %0d skip %0d; design head %0d", name,
             what, m_head, m_match, m_nomatch, m_skip, d);
    check(c[0] + c[1] == seq.size(), $sformatf(
          "%s: MATCH %0d + NOMATCH %0d for %0d events", what, c[0], c[1], seq.size()));
    lpf_stop(0, ctrl_val(MODE_OFF, DEPTH, 0));
    lpf_read(0, O_REC_POS, d);
    check(d == seq.size(), $sformatf("%s: REC_POS %0d, expected %0d", what, d, seq.size()));
    lpf_counters(0, c);
    check(c[4] == 0, $sformatf("%s: %0d record entries dropped", what, c[4]));
    seq_words(seq, words);
    model_list(rec_base, words, rec_lines(seq.size(), LIST_LEN), env.cycle());
    read_lines(rec_base, LIST_LEN, 0);
  endtask

  virtual task body();
    bit [33:0]  s1[$];
    bit [33:0]  s2[$];
    bit [63:0]  w1[$];
    bit [63:0]  w2[$];
    axl_axi_txn ts[$];
    bit [31:0]  d;
    bit [39:0]  la;
    bit [39:0]  lb;
    int         n_del;
    int         n_ins;
    set_backpressure(100, 100, 0);
    set_dram(MEM_LAT, 1'b0, 100);
    reg_write(R_CTRL, 32'h0);
    la = list_base;
    lb = list_base + 40'h1_0000;
    fresh_seq(N_SEQ, s1);
    seq_words(s1, w1);
    // Pass 1: record S1 into A
    lpf_set_filter(0, 4'b0001, 8'hFF);
    lpf_set_rec(0, la, LIST_LEN);
    lpf_write(0, O_CTRL, ctrl_val(MODE_RECORD, DEPTH, 0));
    chase(s1, 0, PART, GAP, ts);
    env.wait_cycles(20);
    lpf_stop(0, ctrl_val(MODE_OFF, DEPTH, 0));
    lpf_read(0, O_REC_POS, d);
    check(d == N_SEQ, $sformatf("pass 1: REC_POS %0d, expected %0d", d, N_SEQ));
    model_list(la, w1, rec_lines(N_SEQ, LIST_LEN), env.cycle());
    clean_inval_all();
    // Pass 2: play A, record B, on the changed sequence
    perturb(s1, 10, 10, s2, n_del, n_ins);
    $display("%s: S1 %0d lines, S2 %0d lines (%0d removed, %0d inserted)", name, s1.size(),
             s2.size(), n_del, n_ins);
    pass3("pass 2 (play A, record B)", s2, w1, la, (d + 7) / 8 + ((d % 8 == 0) ? 1 : 0), lb);
    // Swap: play B, record into A
    lpf_read(0, O_REC_POS, d);
    axl_cov_points::lpf(axl_cov_points::LPF_SWAP);
    seq_words(s2, w2);
    clean_inval_all();
    pass3("pass 3 (play B, record A)", s2, w2, lb, rec_lines(d, LIST_LEN), la);
    reg_write(R_IRQ_CLEAR, IRQ_LPF_DONE | IRQ_LPF_ERR);
  endtask
endclass
