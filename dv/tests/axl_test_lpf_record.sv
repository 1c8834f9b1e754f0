// -----------------------------------------------------------------------------------------------
// axl_test_lpf_record -- the list a record writes equals the filtered demand-miss sequence
// (List prefetcher chapter: List format, Contexts and modes, Filter, Record).
// Function : every access goes to a line never touched since reset, one line per 4 KiB page,
//            so each is a demand miss by construction. Phase 1: context 0 records (list of 32
//            lines, filter port 0 and every partition but the last) while port 0 sends 100
//            serial accesses (whole-line and narrow reads, partial writes; a fifth of them with
//            the excluded partition) and every other port sends serial misses of its own; a
//            mode change from RECORD to REPLAY and a REC_POS write while running are refused;
//            software stops the context: REC_BUSY falls, LPF_DONE is raised (irq_maint_o with
//            only its enable set), REC_POS is the number of filtered accesses, nothing is
//            dropped or matched. The expected list (V set, zero padding, or an all-zero line at
//            a line end) is entered into the reference model and all 32 list lines are read back
//            (written lines and the untouched lines after them checked by the scoreboard).
//            Phase 2: 2 lines, 20 misses: REC_END after 16 entries, LPF_DONE without a stop, no
//            marker, nothing after the list written or dropped. Phase 3: REC_LEN 0 ends at the
//            start (REC_END, LPF_DONE), writes nothing. The final clean compares the lists' image.
// Latency  : DRAM model latency 40 cycles.
// Handshake: APB register accesses; serial AXI accesses.
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_record extends axl_test_lpf_base;
  localparam int unsigned N_ACC = 100;
  localparam int unsigned N_OTHER = 30;
  localparam int unsigned LIST_LEN = 32;

  function new(axl_env e);
    super.new("lpf_record", e);
    max_cycles = 400000;
  endfunction

  // One access of port p to line la: whole-line read, narrow read or partial write
  function axl_axi_txn mk_access(int p, bit [33:0] la, int unsigned part);
    axl_axi_txn t;
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < 70) begin
      t = mk_line(1'b0, p, rand_id(), {la, 6'd0});
    end else if (r < 85) begin
      t = mk(1'b0, p, rand_id(), {la, 6'd0} + 40'(8 * $urandom_range(7, 0)), 0, 3, AXL_BURST_INCR);
    end else begin
      t = mk(1'b1, p, rand_id(), {la, 6'd0} + 40'(8 * $urandom_range(7, 0)), 0, 3, AXL_BURST_INCR);
      fill_write(t, 1'b0);
    end
    t.user = {2'b00, 3'(part)};
    return t;
  endfunction

  // Serial accesses of port p to fresh lines; recorded lines (port 0 only, not the excluded
  // partition) are appended to rec[]
  task serial_misses(int p, int n, int unsigned excl_part, int excl_pct, ref bit [33:0] rec[$]);
    axl_axi_txn  t;
    bit [33:0]   la;
    int unsigned part;
    for (int i = 0; i < n; i++) begin
      la = fresh_line();
      if ($urandom_range(99, 0) < excl_pct) part = excl_part;
      else part = $urandom_range(int'(DV_CFG.num_parts) - 1, 0) % excl_part;
      t = mk_access(p, la, part);
      env.send(t);
      wait (t.closed);
      if (p == 0 && part != excl_part) rec.push_back(la);
      env.wait_cycles($urandom_range(12, 0));
    end
  endtask

  task check_status(bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] st;
    lpf_read(0, O_STATUS, st);
    check((st & mask) == exp, $sformatf(
          "%s: LPF_STATUS 0x%02h, expected 0x%02h under 0x%02h", what, st, exp, mask));
  endtask

  task check_reg(bit [11:0] off, bit [31:0] exp, string what);
    bit [31:0] d;
    lpf_read(0, off, d);
    check(d == exp, $sformatf("%s: 0x%0h, expected 0x%0h", what, d, exp));
  endtask

  task check_done_irq(string what);
    bit [31:0] d;
    reg_read(R_IRQ_STATUS, d);
    check((d & IRQ_LPF_DONE) != 0, $sformatf("%s: IRQ_STATUS.LPF_DONE not set (0x%0h)", what, d));
    check((d & IRQ_LPF_ERR) == 0, $sformatf("%s: IRQ_STATUS.LPF_ERR set (0x%0h)", what, d));
    env.wait_cycles(4);
    check(g_irq_maint, $sformatf("%s: irq_maint_o low with LPF_DONE enabled", what));
    reg_write(R_IRQ_CLEAR, IRQ_LPF_DONE);
    reg_read(R_IRQ_STATUS, d);
    check((d & IRQ_LPF_DONE) == 0, $sformatf("%s: LPF_DONE set after IRQ_CLEAR", what));
    env.wait_cycles(4);
    check(!g_irq_maint, $sformatf("%s: irq_maint_o high after IRQ_CLEAR", what));
  endtask

  virtual task body();
    bit [33:0]   rec[$];
    bit [33:0]   dummy[$];
    bit [63:0]   words[$];
    bit [31:0]   c[5];
    bit [31:0]   d;
    bit [39:0]   base2;
    bit [39:0]   base3;
    int unsigned excl_part;
    int unsigned n_done;
    int unsigned n_lines;
    set_dram(40, 1'b0, 100);
    excl_part = DV_CFG.num_parts - 1;
    base2 = list_base + 40'h1_0000;
    base3 = list_base + 40'h2_0000;
    reg_write(R_IRQ_ENABLE, IRQ_LPF_DONE);
    // Phase 1: filtered record, stopped by software
    lpf_set_filter(0, 4'b0001, 8'hFF & ~(8'd1 << excl_part));
    lpf_set_rec(0, list_base, LIST_LEN);
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_RECORD, DEPTH_RESET, 0));
    check_status(ST_REC_BUSY, 32'h7F, "record running");
    lpf_write_refused(0, O_CTRL, ctrl_val(MODE_REPLAY, DEPTH_RESET, 0), "MODE RECORD to REPLAY");
    lpf_write_refused(0, O_REC_POS, 32'd5, "REC_POS write while recording");
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          if (pp == 0) serial_misses(0, N_ACC, excl_part, 20, rec);
          else serial_misses(pp, N_OTHER, excl_part, 0, dummy);
          n_done++;
        end
      join_none
    end
    wait (n_done == NP);
    env.wait_idle();
    env.wait_cycles(20);
    lpf_stop(0, ctrl_val(MODE_OFF, DEPTH_RESET, 0));
    check_status(32'h0, 32'h7F, "record stopped");
    check_reg(O_REC_POS, 32'(rec.size()), "REC_POS after the record");
    check_done_irq("record stopped by software");
    lpf_counters(0, c);
    check(c[0] == 0 && c[1] == 0 && c[2] == 0, "match counters moved in RECORD mode");
    check(c[4] == 0, $sformatf("%0d entries dropped in a serial record", c[4]));
    n_lines = rec_lines(rec.size(), LIST_LEN);
    $display("%s: phase 1: %0d of %0d port 0 accesses recorded, list of %0d lines", name,
             rec.size(), N_ACC, n_lines);
    seq_words(rec, words);
    model_list(list_base, words, n_lines, env.cycle());
    read_lines(list_base, LIST_LEN, 0);
    // Phase 2: the record list fills
    lpf_set_filter(0, 4'b0001, 8'hFF);
    lpf_set_rec(0, base2, 2);
    lpf_clear_counters(0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_RECORD, DEPTH_RESET, 0));
    check_status(ST_REC_BUSY, 32'h7F, "second record running");
    rec.delete();
    serial_misses(0, 20, excl_part, 0, rec);
    env.wait_idle();
    lpf_wait_status(0, ST_REC_BUSY, 32'h0, d);
    check_status(ST_REC_END, 32'h7F, "record list full");
    check_reg(O_REC_POS, 32'd16, "REC_POS after the list filled");
    check_done_irq("record list full");
    lpf_counters(0, c);
    check(c[4] == 0, $sformatf("%0d entries counted as dropped after the list end", c[4]));
    rec = rec[0:15];
    seq_words(rec, words);
    model_list(base2, words, 2, env.cycle());
    read_lines(base2, 3, 0);
    // Phase 3: a record list of length 0
    lpf_write(0, O_CTRL, ctrl_val(MODE_OFF, DEPTH_RESET, 0));
    lpf_set_rec(0, base3, 0);
    lpf_write(0, O_CTRL, ctrl_val(MODE_RECORD, DEPTH_RESET, 0));
    env.wait_cycles(20);
    check_status(ST_REC_END, 32'h7F, "record of length 0");
    check_done_irq("record of length 0");
    serial_misses(0, 4, excl_part, 0, dummy);
    env.wait_idle();
    check_reg(O_REC_POS, 32'd0, "REC_POS after a record of length 0");
    lpf_write(0, O_CTRL, ctrl_val(MODE_OFF, DEPTH_RESET, 0));
    read_lines(base3, 1, 0);
  endtask
endclass
