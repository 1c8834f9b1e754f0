// -----------------------------------------------------------------------------------------------
// axl_test_lpf_rd_err -- a list read answered with an error ends the context (List prefetcher
// chapter: Replay, list reader errors; Registers, LPF_STATUS.RD_ERR, IRQ_STATUS.LPF_ERR).
// Function : lists are placed in the DRAM models directly (software wrote them before), in
//            never-touched lines, so their reads go to memory; the DRAM model answers SLVERR on
//            one list line. IRQ_ENABLE has only LPF_ERR set, so irq_err_o shows LPF_ERR alone.
//            Phase 1, REPLAY (DEPTH 8) of a 4-line list with an error on line 1 (read at the
//            start, two lines ahead): the context ends (PLAY_BUSY 0, RD_ERR), IRQ_STATUS.LPF_ERR
//            and irq_err_o are set; no entry of lines 1 to 3 is ever fetched from memory; demand
//            reads of line 0's entries afterwards are neither matched nor counted; IRQ_CLEAR
//            clears the interrupt. Phase 2, RECORD_REPLAY with the error on play line 3 (read
//            only when the head leaves line 1): the demand reads entries 0 to 15, all matched
//            and so recorded; the read of line 3 fails, replay and record end, the record
//            flushes (REC_BUSY falls): REC_POS 16, the record list is the 16 entries and an
//            all-zero line (checked through the reference model by reading the list back),
//            RD_ERR and LPF_ERR set. Data by the scoreboards.
// Latency  : DRAM model latency 60 cycles.
// Handshake: APB register accesses; serial AXI reads.
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_rd_err extends axl_test_lpf_base;
  localparam int unsigned N_LIST = 32;  // four list lines
  localparam int unsigned DEPTH = 8;

  function new(axl_env e);
    super.new("lpf_rd_err", e);
    max_cycles = 400000;
  endfunction

  task check_err_irq(string what);
    bit [31:0] d;
    reg_read(R_IRQ_STATUS, d);
    check((d & IRQ_LPF_ERR) != 0, $sformatf("%s: IRQ_STATUS.LPF_ERR not set (0x%0h)", what, d));
    env.wait_cycles(4);
    check(g_irq_err, $sformatf("%s: irq_err_o low with LPF_ERR enabled", what));
    reg_write(R_IRQ_CLEAR, IRQ_LPF_ERR | 32'h1);
    reg_read(R_IRQ_STATUS, d);
    check((d & IRQ_LPF_ERR) == 0, $sformatf("%s: LPF_ERR set after IRQ_CLEAR", what));
    env.wait_cycles(4);
    check(!g_irq_err, $sformatf("%s: irq_err_o high after IRQ_CLEAR", what));
  endtask

  virtual task body();
    bit [33:0]  seq[$];
    bit [63:0]  words[$];
    bit [39:0]  p1;
    bit [39:0]  p2;
    bit [39:0]  r2;
    bit [39:0]  el;
    bit [31:0]  st;
    bit [31:0]  c[5];
    bit [31:0]  d;
    axl_axi_txn ts[$];
    int unsigned n_fetched;
    set_dram(60, 1'b0, 100);
    set_backpressure(100, 100, 0);
    reg_write(R_CTRL, 32'h0);  // CTRL.PF_ENABLE = 0: only list prefetches
    reg_write(R_IRQ_ENABLE, IRQ_LPF_ERR);
    p1 = list_base;
    p2 = list_base + 40'h1_0000;
    r2 = list_base + 40'h2_0000;
    // Phase 1: replay, error on list line 1
    fresh_seq(N_LIST, seq);
    seq_words(seq, words);
    dram_list(p1, words, 4);
    el = p1 + 40'd64;
    foreach (env.dram[m]) begin
      env.dram[m].add_error(el, el + 63, AXL_DV_SLVERR, 1'b1, 1'b0);
      env.dram[m].clear_counters();
    end
    lpf_set_filter(0, 4'b0001, 8'hFF);
    lpf_set_play(0, p1, 4);
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH, 0));
    env.wait_cycles(1000);
    lpf_read(0, O_STATUS, st);
    check((st & 32'h7F) == ST_RD_ERR, $sformatf("after the list read error: LPF_STATUS 0x%02h", st
          ));
    check_err_irq("replay list read error");
    n_fetched = 0;
    for (int i = 8; i < int'(N_LIST); i++) n_fetched += ars_of(seq[i]);
    check(n_fetched == 0, $sformatf(
          "%0d entries of list lines 1 to 3 fetched from memory", n_fetched));
    chase(seq[0:3], 0, 0, 8, ts);
    env.wait_cycles(20);
    lpf_counters(0, c);
    check(c[0] == 0 && c[1] == 0 && c[2] == 0, "events matched or counted after the context ended");
    lpf_read(0, O_STATUS, st);
    check((st & 32'h7F) == ST_RD_ERR, $sformatf("RD_ERR not held: LPF_STATUS 0x%02h", st));
    lpf_write(0, O_CTRL, ctrl_val(MODE_OFF, DEPTH, 0));
    foreach (env.dram[m]) env.dram[m].clear_errors();
    // Phase 2: record and replay, error on play line 3
    fresh_seq(N_LIST, seq);
    seq_words(seq, words);
    dram_list(p2, words, 4);
    el = p2 + 40'd192;
    foreach (env.dram[m]) env.dram[m].add_error(el, el + 63, AXL_DV_SLVERR, 1'b1, 1'b0);
    lpf_set_play(0, p2, 4);
    lpf_set_rec(0, r2, 8);
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_REC_REPLAY, DEPTH, 0));
    lpf_read(0, O_STATUS, st);
    check((st & 32'h7F) == (ST_REC_BUSY | ST_PLAY_BUSY), $sformatf(
          "record and replay started: LPF_STATUS 0x%02h (RD_ERR must be cleared by the start)", st
          ));
    env.wait_cycles(600);
    chase(seq[0:15], 0, 0, 100, ts);
    env.wait_cycles(2000);
    lpf_wait_status(0, ST_REC_BUSY, 32'h0, st);
    check((st & 32'h7F) == ST_RD_ERR, $sformatf("after the play line error: LPF_STATUS 0x%02h", st
          ));
    check_err_irq("record and replay list read error");
    lpf_read(0, O_REC_POS, d);
    check(d == 16, $sformatf("REC_POS %0d after 16 matched events, expected 16", d));
    lpf_counters(0, c);
    check(c[0] == 16 && c[1] == 0 && c[2] == 0, "phase 2 counters: expected 16 matched, 0, 0");
    lpf_write(0, O_CTRL, ctrl_val(MODE_OFF, DEPTH, 0));
    foreach (env.dram[m]) env.dram[m].clear_errors();
    seq_words(seq[0:15], words);
    model_list(r2, words, rec_lines(16, 8), env.cycle());
    read_lines(r2, 8, 0);
  endtask
endclass
