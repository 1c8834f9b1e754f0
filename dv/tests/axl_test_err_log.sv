// -----------------------------------------------------------------------------------------------
// axl_test_err_log -- downstream errors reach the error log and the error interrupt.
// Function : with IRQ_ENABLE set: a dirty line whose write-back the DRAM model answers SLVERR
//            is evicted by reading lines of its set; the error log must hold a write-back error
//            (ERR_STATUS VALID, KIND 4) with that line address, count it, and set IRQ_STATUS.ERR
//            and irq_err_o. Then a read whose fill meets SLVERR gets SLVERR on every beat and
//            the log counts a second downstream error with OVERFLOW set. IRQ_CLEAR and
//            ERR_CLEAR clear the status, the interrupt, the log and the counters.
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: APB agent write() / read(); AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_err_log extends axl_test_regs;
  function new(axl_env e);
    super.new(e, "err_log");
  endfunction

  // Write line wb_la dirty, then read enough lines of its set index to evict it
  task evict_dirty(bit [39:0] a);
    bit [39:0] stride;
    int        n;
    stride = 40'(DV_CFG.num_banks * DV_CFG.sets_per_bank) * 64;
    n = 4 * int'(DV_CFG.num_ways * DV_CFG.num_banks);
    env.send(mk_line(1'b1, 0, 1, a));
    env.wait_idle();
    for (int k = 1; k <= n; k++) env.send_throttled(mk_line(1'b0, k % NP, 2, a + stride * k), 16);
    env.wait_idle();
    env.wait_cycles(200);
  endtask

  virtual task body();
    bit [39:0] wb_line;
    bit [39:0] fill_line;
    bit [33:0] la;
    bit [31:0] d;
    set_dram(30, 1'b0, 100);
    wb_line = 40'h00_0900_0000;
    fill_line = 40'h00_0A00_0040;
    la = wb_line[39:6];
    wr(R_IRQ_ENABLE, 32'h3, 4'hF, 1'b0, "IRQ_ENABLE");
    check(!g_irq_err, "irq_err_o high before any error");
    // write-back error
    foreach (env.dram[m]) env.dram[m].add_error(wb_line, wb_line + 63, SLVERR, 1'b0, 1'b1);
    evict_dirty(wb_line);
    // the line's content after a failed write-back is not defined: not read back
    env.model.lines.delete(la);
    rd_check(R_ERR_STATUS, {25'd0, KIND_WB, 4'b0001}, 32'h0000_0071,
             "ERR_STATUS after a write-back error");
    rd_check(R_ERR_LA_LO, la[31:0], '1, "ERR_LA_LO of the write-back error");
    rd_check(R_ERR_LA_HI, 32'(la[33:32]), 32'h3, "ERR_LA_HI of the write-back error");
    rd(R_ERR_COUNT, d);
    check(d[31:16] >= 1, "ERR_COUNT downstream count 0 after a write-back error");
    rd_check(R_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.ERR after a write-back error");
    env.wait_cycles(4);
    check(g_irq_err, "irq_err_o low after an enabled write-back error");
    wr(R_IRQ_CLEAR, 32'h1, 4'hF, 1'b0, "IRQ_CLEAR");
    rd_check(R_IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS.ERR after IRQ_CLEAR");
    env.wait_cycles(4);
    check(!g_irq_err, "irq_err_o still high after IRQ_CLEAR");
    // fill error: answered SLVERR (scoreboard) and counted with the log already full
    foreach (env.dram[m]) env.dram[m].add_error(fill_line, fill_line + 63, SLVERR, 1'b1, 1'b0);
    env.model.add_dram_error(fill_line, fill_line + 63, SLVERR);
    env.send(mk_line(1'b0, 0, 5, fill_line));
    env.wait_idle();
    env.wait_cycles(20);
    rd_check(R_ERR_STATUS, {25'd0, KIND_WB, 4'b0011}, 32'h0000_0073,
             "ERR_STATUS (OVERFLOW) after a fill error");
    rd(R_ERR_COUNT, d);
    check(d[31:16] >= 2, "ERR_COUNT downstream count below 2 after a fill error");
    rd_check(R_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.ERR after a fill error");
    wr(R_IRQ_CLEAR, 32'h1, 4'hF, 1'b0, "IRQ_CLEAR");
    wr(R_ERR_CLEAR, 32'h1, 4'hF, 1'b0, "ERR_CLEAR");
    rd_check(R_ERR_STATUS, 32'h0, 32'h3, "ERR_STATUS after ERR_CLEAR");
    rd_check(R_ERR_COUNT, 32'h0, '1, "ERR_COUNT after ERR_CLEAR");
    env.wait_cycles(4);
    check(!g_irq_err, "irq_err_o high after clearing");
  endtask
endclass
