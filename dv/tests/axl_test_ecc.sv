// -----------------------------------------------------------------------------------------------
// axl_test_ecc -- SECDED error injection (ERR_INJ), correction in place and the error log.
// Function : on a few lines of every configured bank, one flipped bit each: data case, ERR_INJ
//            armed for one data bit, then a full-line allocating write of a new line (its fill
//            writes the data words), after a write of another bank that must not take the
//            injection; tag case, a clean resident line, ERR_INJ armed for one tag bit, then a
//            full-line write hit (the tag write that sets dirty). The armed field must read
//            back until it returns to 0 (injected, with a time-out). The line is read through a
//            port (data and OKAY checked by the scoreboard against the reference model); the
//            log must hold one correctable error of the right kind (ERR_STATUS, ERR_LOC bank
//            and set, ERR_LA for data, nonzero syndrome, ERR_COUNT 1 and 0) and
//            IRQ_STATUS.ERR and irq_err_o stay low; a second read is still correct and counts
//            nothing (corrected in place). At the end every line is read with the log cleared:
//            nothing is logged. +ECC_UE=1 adds two data bits on a dirty line: reads answer
//            SLVERR, the log holds an uncorrectable data error and raises IRQ_STATUS.ERR, and a
//            full-line write makes the line good again.
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: APB agent write() / read(); AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_ecc extends axl_test_regs;
  localparam bit [11:0] R_ERR_INJ = 12'h080;

  // ERR_INJ fields: [1:0] TAG_BITS, [3:2] DATA_BITS, [5:4] BANK
  localparam bit [31:0] INJ_TAG_MASK = 32'h0000_0003;
  localparam bit [31:0] INJ_DATA_MASK = 32'h0000_000C;
  localparam bit [31:0] INJ_ALL_MASK = 32'h0000_003F;

  // ERR_STATUS fields
  localparam bit [31:0] ST_VALID = 32'h0000_0001;
  localparam bit [31:0] ST_OVERFLOW = 32'h0000_0002;
  localparam bit [31:0] ST_KIND_MASK = 32'h0000_0070;
  localparam int unsigned ST_KIND_LSB = 4;
  localparam bit [2:0] KIND_DATA_CE = 3'd0;
  localparam bit [2:0] KIND_DATA_UE = 3'd1;
  localparam bit [2:0] KIND_TAG_CE = 3'd2;

  // ERR_LOC fields: [2:0] physical bank, [15:8] set, [19:16] way, [26:24] word
  localparam bit [31:0] LOC_BANK_MASK = 32'h0000_0007;
  localparam bit [31:0] LOC_SET_MASK = 32'h0000_FF00;
  localparam int unsigned LOC_SET_LSB = 8;

  localparam bit [31:0] IRQ_ERR = 32'h0000_0001;
  localparam bit [31:0] COUNT_ONE_CE = 32'h0000_0001;  // ERR_COUNT: one correctable error

  localparam int unsigned LINES_PER_BANK = 2;  // lines of each case per bank
  localparam int unsigned INJ_TIMEOUT = 4000;  // cycles for an armed field to return to 0
  localparam int unsigned POLL_GAP = 10;  // cycles between two ERR_INJ reads
  localparam int unsigned SETTLE = 40;  // cycles for a fill, a log update, an in-place write
  localparam bit [39:0] ECC_BASE = 40'h00_0C00_0000;

  bit [31:0] hash_mask0;
  bit [31:0] hash_mask1;
  bit        inj_ok;  // cleared when injection failed: the remaining cases are skipped
  bit        ue_enable;  // +ECC_UE=1: uncorrectable case (later feature)
  bit [33:0] cursor;  // next candidate line address
  bit [33:0] used[$];  // every line the cases wrote
  int        next_port;
  int        n_data_cases;
  int        n_tag_cases;

  function new(axl_env e);
    super.new(e, "ecc");
    max_cycles = 200000;
    do_readback = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address decoding of the specification (Address map): bank hash and set index
  // ---------------------------------------------------------------------------------------------
  function int unsigned line_bank(bit [33:0] la);
    return axl_dv_line_bank(la, axl_bank_bits(DV_CFG), hash_mask0, hash_mask1) &
      axl_fuse_cfg::bank_mask();
  endfunction

  function int unsigned line_set(bit [33:0] la);
    return axl_dv_line_set(la, axl_bank_bits(DV_CFG), axl_set_bits(DV_CFG));
  endfunction

  // Next never-used line of bank b
  function bit [33:0] next_line(int unsigned b);
    bit [33:0] la;
    while (line_bank(cursor) != b) cursor++;
    la = cursor;
    cursor++;
    used.push_back(la);
    return la;
  endfunction

  function int pick_port();
    int p;
    p = next_port;
    next_port = (next_port + 1) % int'(NP);
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Line accesses (64-byte aligned INCR of the port width, AxCACHE 1111: allocating)
  // ---------------------------------------------------------------------------------------------
  task line_write(bit [33:0] la, int port);
    env.send(mk_line(1'b1, port, 3, {la, 6'd0}));
    env.wait_idle();
  endtask

  task line_read(bit [33:0] la, int port);
    env.send(mk_line(1'b0, port, 4, {la, 6'd0}));
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Error injection and log
  // ---------------------------------------------------------------------------------------------
  task clear_log(string what);
    wr(R_ERR_CLEAR, 32'h1, 4'hF, 1'b0, {what, ": ERR_CLEAR"});
    rd_check(R_ERR_STATUS, 32'h0, ST_VALID | ST_OVERFLOW, {what, ": ERR_STATUS after ERR_CLEAR"});
    rd_check(R_ERR_COUNT, 32'h0, '1, {what, ": ERR_COUNT after ERR_CLEAR"});
  endtask

  // Arm ERR_INJ for bank b; the value must read back while armed
  task arm(bit [1:0] tag_bits, bit [1:0] data_bits, int unsigned b, string what);
    bit [31:0] v;
    bit        err;
    v = {26'd0, 2'(b), data_bits, tag_bits};
    env.apb.write(R_ERR_INJ, v, 4'hF, err);
    check(!err, $sformatf("%s: write of 0x%08h to ERR_INJ answered PSLVERR", what, v));
    if (err) begin
      inj_ok = 1'b0;
      return;
    end
    rd_check(R_ERR_INJ, v, INJ_ALL_MASK, {what, ": ERR_INJ while armed"});
  endtask

  // Wait until the armed field (mask) reads 0: the bank applied the injection
  task wait_injected(bit [31:0] mask, string what);
    longint    t0;
    bit [31:0] d;
    bit        err;
    t0 = env.cycle();
    forever begin
      env.apb.read(R_ERR_INJ, d, err);
      check(!err, $sformatf("%s: PSLVERR on read of ERR_INJ", what));
      if (!err && (d & mask) == 0) return;
      if (env.cycle() - t0 > longint'(INJ_TIMEOUT)) begin
        fail($sformatf(
             "%s: ERR_INJ still reads 0x%08h %0d cycles after the array write", what, d, INJ_TIMEOUT
             ));
        env.apb.write(R_ERR_INJ, 32'h0, 4'hF, err);
        inj_ok = 1'b0;
        return;
      end
      env.wait_cycles(POLL_GAP);
    end
  endtask

  // One correctable error of kind k logged for line la of bank b, counters 1 and 0
  task check_ce_log(bit [2:0] k, int unsigned b, bit [33:0] la, bit with_la, string what);
    bit [31:0] d;
    rd_check(R_ERR_STATUS, ST_VALID | (32'(k) << ST_KIND_LSB),
             ST_VALID | ST_OVERFLOW | ST_KIND_MASK, {what, ": ERR_STATUS"});
    rd_check(R_ERR_LOC, 32'(axl_fuse_cfg::pbank_of(b)) | (32'(line_set(la)) << LOC_SET_LSB),
             LOC_BANK_MASK | LOC_SET_MASK, {what, ": ERR_LOC bank and set"});
    rd(R_ERR_LOC, d);
    $display("ecc: %s: ERR_LOC 0x%08h (way %0d, word %0d)", what, d, d[19:16], d[26:24]);
    if (with_la) begin
      rd_check(R_ERR_LA_LO, la[31:0], '1, {what, ": ERR_LA_LO"});
      rd_check(R_ERR_LA_HI, 32'(la[33:32]), 32'h3, {what, ": ERR_LA_HI"});
    end
    rd(R_ERR_SYNDROME, d);
    check(d[7:0] != 8'd0, {what, ": ERR_SYNDROME 0 for a correctable error"});
    rd_check(R_ERR_COUNT, COUNT_ONE_CE, '1, {what, ": ERR_COUNT (correctable 1, other 0)"});
    rd_check(R_IRQ_STATUS, 32'h0, IRQ_ERR, {what, ": IRQ_STATUS.ERR set by a correctable error"});
    check(!g_irq_err, {what, ": irq_err_o high after a correctable error"});
  endtask

  // Second read of the line: correct (scoreboard), nothing more counted
  task check_corrected(bit [2:0] k, bit [33:0] la, int port, string what);
    env.wait_cycles(SETTLE);
    line_read(la, port);
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_STATUS, ST_VALID | (32'(k) << ST_KIND_LSB),
             ST_VALID | ST_OVERFLOW | ST_KIND_MASK, {what, ": ERR_STATUS after the second read"});
    rd_check(R_ERR_COUNT, COUNT_ONE_CE, '1, {
             what, ": ERR_COUNT after the second read (not corrected in place)"});
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------------
  // One data bit: the fill of a full-line allocating write of a new line writes the words
  task data_ce_case(int unsigned b);
    bit [33:0] la;
    bit [33:0] other;
    int        p;
    string     what;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("data bank %0d line %09h", b, la);
    clear_log(what);
    arm(2'd0, 2'd1, b, what);
    if (!inj_ok) return;
    if (DV_CFG.num_banks > 1) begin
      // a write of another bank must not take the injection
      other = next_line((b + 1) % DV_CFG.num_banks);
      line_write(other, pick_port());
      env.wait_cycles(SETTLE);
      rd_check(R_ERR_INJ, {26'd0, 2'(b), 2'd1, 2'd0}, INJ_ALL_MASK, {
               what, ": ERR_INJ after a write of another bank"});
    end
    line_write(la, p);
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    rd_check(R_ERR_STATUS, 32'h0, ST_VALID, {what, ": error logged before the line was read"});
    line_read(la, p);
    env.wait_cycles(SETTLE);
    check_ce_log(KIND_DATA_CE, b, la, 1'b1, what);
    check_corrected(KIND_DATA_CE, la, (p + 1) % int'(NP), what);
    n_data_cases++;
  endtask

  // One tag bit: the tag write that sets dirty on a full-line write hit of a clean line. (The
  // first tag write of a new line is its fill-pending entry, which the fill rewrites whole:
  // whether that error is ever seen is not specified, so a resident clean line is used.)
  task tag_ce_case(int unsigned b);
    bit [33:0] la;
    int        p;
    string     what;
    bit [31:0] d;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("tag bank %0d line %09h", b, la);
    line_read(la, p);  // read miss: the fill makes the line resident and clean
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd1, 2'd0, b, what);
    if (!inj_ok) return;
    line_write(la, p);
    wait_injected(INJ_TAG_MASK, what);
    if (!inj_ok) return;
    rd_check(R_ERR_STATUS, 32'h0, ST_VALID, {what, ": error logged before the line was read"});
    line_read(la, p);
    env.wait_cycles(SETTLE);
    check_ce_log(KIND_TAG_CE, b, la, 1'b0, what);
    rd(R_ERR_LA_LO, d);
    $display("ecc: %s: ERR_LA_LO 0x%08h (not checked for a tag error)", what, d);
    check_corrected(KIND_TAG_CE, la, (p + 1) % int'(NP), what);
    n_tag_cases++;
  endtask

  // Two data bits on a dirty line: an uncorrectable word; reads answer SLVERR until the whole
  // line is written again
  task data_ue_case(int unsigned b);
    bit [33:0] la;
    int        p;
    string     what;
    bit [31:0] d;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("uncorrectable data bank %0d line %09h", b, la);
    line_write(la, p);  // resident and dirty
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    // one whole 8-byte word at word 0: the next data word the bank writes
    env.send(mk(1'b1, p, 5, {la, 6'd0}, 0, 3, AXL_BURST_INCR));
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    // The model's read-error range makes every beat of the line expect SLVERR
    env.model.add_dram_error({la, 6'd0}, {la, 6'd63}, SLVERR);
    line_read(la, p);
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_STATUS, ST_VALID | (32'(KIND_DATA_UE) << ST_KIND_LSB), ST_VALID | ST_KIND_MASK, {
             what, ": ERR_STATUS"});
    rd_check(R_ERR_LOC, 32'(axl_fuse_cfg::pbank_of(b)) | (32'(line_set(la)) << LOC_SET_LSB),
             LOC_BANK_MASK | LOC_SET_MASK, {what, ": ERR_LOC bank and set"});
    rd_check(R_ERR_LA_LO, la[31:0], '1, {what, ": ERR_LA_LO"});
    rd_check(R_ERR_LA_HI, 32'(la[33:32]), 32'h3, {what, ": ERR_LA_HI"});
    rd(R_ERR_COUNT, d);
    check(d[31:16] >= 16'd1 && d[15:0] == 16'd0, $sformatf(
          "%s: ERR_COUNT 0x%08h, expected uncorrectable >= 1 and correctable 0", what, d));
    rd_check(R_IRQ_STATUS, IRQ_ERR, IRQ_ERR, {what, ": IRQ_STATUS.ERR"});
    env.wait_cycles(4);
    check(g_irq_err, {what, ": irq_err_o low after an enabled uncorrectable error"});
    line_read(la, (p + 1) % int'(NP));  // poisoned: SLVERR again
    line_write(la, p);  // a write of the whole line clears the poison
    void'(env.model.rd_err.pop_back());
    line_read(la, p);
    wr(R_IRQ_CLEAR, IRQ_ERR, 4'hF, 1'b0, {what, ": IRQ_CLEAR"});
    clear_log(what);
    env.wait_cycles(4);
    check(!g_irq_err, {what, ": irq_err_o high after IRQ_CLEAR"});
  endtask

  // Every line once more with the log cleared: all errors were corrected in place
  task sweep();
    clear_log("sweep");
    foreach (used[i]) env.send_throttled(mk_line(1'b0, i % int'(NP), 6, {used[i], 6'd0}), 8);
    env.wait_idle();
    env.wait_cycles(SETTLE);
    rd_check(R_ERR_STATUS, 32'h0, ST_VALID, "sweep: error logged reading the corrected lines");
    rd_check(R_ERR_COUNT, 32'h0, '1, "sweep: ERR_COUNT reading the corrected lines");
  endtask

  virtual task body();
    int unsigned ue;
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    ue = 0;
    void'($value$plusargs("ECC_UE=%d", ue));
    ue_enable = (ue != 0);
    next_port = 0;
    n_data_cases = 0;
    n_tag_cases = 0;
    cursor = ECC_BASE[39:6];
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    rd_check(R_ERR_INJ, 32'h0, '1, "ERR_INJ reset value");
    wr(R_IRQ_ENABLE, IRQ_ERR, 4'hF, 1'b0, "IRQ_ENABLE");
    // prefetcher off: a prefetch fill in the armed bank would take the injection
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int k = 0; k < int'(LINES_PER_BANK) && inj_ok; k++) begin
      for (int b = 0; b < int'(DV_CFG.num_banks) && inj_ok; b++) begin
        data_ce_case(b);
        if (inj_ok) tag_ce_case(b);
      end
    end
    if (inj_ok && ue_enable) data_ue_case(DV_CFG.num_banks - 1);
    if (inj_ok) sweep();
    $display("ecc: %0d data and %0d tag correctable cases completed, uncorrectable case %s",
             n_data_cases, n_tag_cases, ue_enable ? "run" : "off (+ECC_UE=1)");
  endtask
endclass
