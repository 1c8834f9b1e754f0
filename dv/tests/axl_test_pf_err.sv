// -----------------------------------------------------------------------------------------------
// axl_test_pf_err -- prefetch refills answered with an error (PF_ERR_COUNT).
// Function : the DRAM models answer SLVERR or DECERR for N_ERR chosen never-touched lines
//            inside one page; the reference model is told the same ranges. One port reads the
//            page's lines upward, one line every PERIOD cycles, skipping the error lines (each
//            is inside the stream's window, so the prefetcher issues it and no demand meets its
//            refill). By the Stream prefetcher chapter (Issue: a prefetch refill error that no
//            demand met is dropped silently) and the Registers chapter (PF_ERR_COUNT): after the
//            stream, PF_ERR_COUNT equals N_ERR, and the error log holds nothing (ERR_STATUS,
//            ERR_COUNT 0, IRQ_STATUS.ERR clear, irq_err_o low with the interrupt enabled). Then
//            every error line is read by demand: the read gets the error (checked by the
//            scoreboards from the model), the log counts it and the interrupt rises, and
//            PF_ERR_COUNT does not change (a demand refill error is an ordinary one). A write
//            clears PF_ERR_COUNT.
// Latency  : DRAM model latency 100 cycles; a line every 40 cycles.
// Handshake: APB reads of the counters and the log after the traffic drains.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_err extends axl_test_base;
  localparam int unsigned N_LINES = 48;
  localparam int unsigned N_ERR = 4;
  localparam int unsigned PERIOD = 40;
  localparam bit [11:0] R_ERR_STATUS = 12'h100;
  localparam bit [11:0] R_ERR_COUNT = 12'h114;
  localparam bit [11:0] R_IRQ_STATUS = 12'h120;
  localparam bit [11:0] R_IRQ_ENABLE = 12'h124;
  localparam bit [11:0] R_PF_ISSUED = 12'h14C;
  localparam bit [11:0] R_PF_ERR = 12'h160;
  bit [39:0] base = 40'h21_0000_0000;

  function new(axl_env e);
    super.new("pf_err", e);
    max_cycles = 100000;
  endfunction

  // Error lines: offsets 10, 20, 30 and 40 of the page (after the stream has started)
  function bit is_err(int k);
    return (k % 10 == 0) && (k >= 10) && (k <= 10 * int'(N_ERR));
  endfunction

  virtual task body();
    bit [31:0] d;
    bit [31:0] pf_err;
    bit [31:0] issued;
    bit [1:0]  resp;
    bit [39:0] a;
    axl_axi_txn t;
    longint t0;
    set_dram(100, 1'b0, 100);
    reg_write(R_IRQ_ENABLE, 32'h1);
    reg_write(R_PF_ERR, 32'h0);
    for (int k = 0; k < int'(N_LINES); k++) begin
      if (!is_err(k)) continue;
      a = base + 40'(k) * 64;
      resp = ((k / 10) % 2 == 0) ? 2'b10 : 2'b11;
      foreach (env.dram[m]) env.dram[m].add_error(a, a + 63, resp, 1'b1, 1'b0);
      env.model.add_dram_error(a, a + 63, resp);
    end
    // the stream, skipping the error lines
    t0 = env.cycle();
    for (int k = 0; k < int'(N_LINES); k++) begin
      while (env.cycle() < t0 + longint'(k) * longint'(PERIOD)) @(posedge env.s_vif[0].clk);
      if (is_err(k)) continue;
      t = mk_line(1'b0, 0, k % 8, base + 40'(k) * 64);
      env.send_throttled(t, 32);
    end
    env.wait_idle();
    env.wait_cycles(300);
    reg_read(R_PF_ERR, pf_err);
    reg_read(R_PF_ISSUED, issued);
    $display("pf_err: %0d prefetch refill errors counted (%0d error lines in the window), %s %0d",
             pf_err, N_ERR, "prefetches issued", issued);
    check(pf_err == N_ERR, $sformatf("PF_ERR_COUNT %0d, expected %0d", pf_err, N_ERR));
    reg_read(R_ERR_STATUS, d);
    check(d[0] == 1'b0, $sformatf("ERR_STATUS %h after prefetch refill errors only", d));
    reg_read(R_ERR_COUNT, d);
    check(d == 32'h0, $sformatf("ERR_COUNT %h after prefetch refill errors only", d));
    reg_read(R_IRQ_STATUS, d);
    check(d[0] == 1'b0, "IRQ_STATUS.ERR set by prefetch refill errors");
    check(!g_irq_err, "irq_err_o high after prefetch refill errors only");
    // demand reads of the error lines: ordinary refill errors
    for (int k = 0; k < int'(N_LINES); k++) begin
      if (!is_err(k)) continue;
      env.send_throttled(mk_line(1'b0, 1 % int'(NP), k % 8, base + 40'(k) * 64), 32);
    end
    env.wait_idle();
    env.wait_cycles(100);
    reg_read(R_ERR_COUNT, d);
    check(d[31:16] >= 1, "ERR_COUNT: the demand refill errors were not counted");
    reg_read(R_IRQ_STATUS, d);
    check(d[0] == 1'b1, "IRQ_STATUS.ERR clear after demand refill errors");
    reg_read(R_PF_ERR, d);
    check(d == pf_err, $sformatf("PF_ERR_COUNT moved from %0d to %0d on demand errors", pf_err, d));
    reg_write(R_PF_ERR, 32'h0);
    reg_read(R_PF_ERR, d);
    check(d == 32'h0, "PF_ERR_COUNT not cleared by a write");
  endtask
endclass
