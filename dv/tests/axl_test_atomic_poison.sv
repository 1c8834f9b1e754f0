// -----------------------------------------------------------------------------------------------
// axl_test_atomic_poison -- atomics on an uncorrectable data error answer SLVERR.
// Function : in every bank, a dirty resident line gets two flipped bits in its word 0 through
//            ERR_INJ (as the ecc test does); then AtomicLoad-ADD, AtomicStore-SET, AtomicSwap
//            and AtomicCompare on that word must answer SLVERR on B and on every R beat. With
//            +POISON_LINE=1 the same atomics on another word of the line must answer SLVERR too
//            (the line is poisoned, architecture: ECC). A write of the whole line makes it good
//            again: an AtomicLoad on word 0 then returns the written value with OKAY.
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: the model's error range for the line makes it expect SLVERR while poisoned.
// -----------------------------------------------------------------------------------------------
class axl_test_atomic_poison extends axl_test_ecc;
  bit          whole_line;
  int unsigned n_err_atomics;

  function new(axl_env e);
    super.new(e);
    name = "atomic_poison";
    env.model.atomics_enabled = 1'b1;
    n_err_atomics = 0;
  endfunction

  task atomic_expect(int p, bit [39:0] a, int size, bit [5:0] atop, bit [1:0] code, string what);
    axl_axi_txn t;
    t = axl_axi_seq_lib::make_atomic(p, 6'd6, a, 3'(size), atop, 64'h5, 64'h0, PDW);
    env.send(t);
    wait (t.closed);
    env.wait_cycles(1);
    n_err_atomics++;
    check(t.resp.size() == 1 && t.resp[0] == code, $sformatf(
          "%s: atomic %06b at %010h: BRESP %0d, expected %0d", what, atop, a, t.resp[0], code));
    if (env.model.atomic_has_rdata(t)) begin
      check(t.atomic_rdata_resp == code, $sformatf(
            "%s: atomic %06b at %010h: RRESP %0d, expected %0d",
            what,
            atop,
            a,
            t.atomic_rdata_resp,
            code
            ));
    end
  endtask

  task poison_case(int unsigned b);
    bit [33:0]  la;
    bit [39:0]  a;
    int         p;
    string      what;
    axl_axi_txn t;
    bit [63:0]  v;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("bank %0d line %09h", b, la);
    line_write(la, p);
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    env.send(mk(1'b1, p, 5, {la, 6'd0}, 0, 3, AXL_BURST_INCR));
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    env.model.add_dram_error({la, 6'd0}, {la, 6'd63}, SLVERR);
    a = {la, 6'd0};
    atomic_expect(p, a, 3, 6'b100000, SLVERR, {what, ", word 0"});
    atomic_expect(p, a + 4, 2, 6'b010011, SLVERR, {what, ", word 0"});
    atomic_expect(p, a + 2, 1, 6'b110000, SLVERR, {what, ", word 0"});
    atomic_expect(p, a, 2, 6'b110001, SLVERR, {what, ", word 0"});
    if (whole_line) begin
      atomic_expect(p, a + 40, 3, 6'b100000, SLVERR, {what, ", word 5"});
      atomic_expect(p, a + 48, 3, 6'b110001, SLVERR, {what, ", word 6"});
    end
    // a write of the whole line makes it good again
    line_write(la, p);
    void'(env.model.rd_err.pop_back());
    v = '0;
    for (int i = 0; i < 8; i++) v[8*i+:8] = env.model.final_value(a + 40'(i), env.cycle());
    t = axl_axi_seq_lib::make_atomic(p, 6'd6, a, 3'd3, 6'b100000, 64'h1, 64'h0, PDW);
    env.send(t);
    wait (t.closed);
    env.wait_cycles(1);
    check(t.resp[0] == 2'b00 && env.model.atomic_rdata_value(t, PBYTES) == v, $sformatf(
          "%s: atomic after the rewrite: BRESP %0d, returned %016h, expected OKAY and %016h",
          what,
          t.resp[0],
          env.model.atomic_rdata_value(
            t, PBYTES
          ),
          v
          ));
    env.wait_cycles(SETTLE);
    clear_log(what);
  endtask

  virtual task body();
    int unsigned wl;
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    wl = 0;
    void'($value$plusargs("POISON_LINE=%d", wl));
    whole_line = (wl != 0);
    next_port = 0;
    cursor = ECC_BASE[39:6] + 34'h4000;
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int b = 0; b < int'(DV_CFG.num_banks) && inj_ok; b++) poison_case(b);
    $display("atomic_poison: %0d atomics on uncorrectable data sent (whole line %s)",
             n_err_atomics, whole_line ? "on" : "off");
  endtask
endclass
