// -----------------------------------------------------------------------------------------------
// axl_test_excl_poison -- an exclusive read answered SLVERR takes no reservation.
// Function : in every bank, a dirty resident line gets two flipped bits in its word 0 through
//            ERR_INJ (as the ecc test does). An exclusive line read of it meets the
//            uncorrectable word (the line becomes poisoned) and must answer SLVERR on every
//            beat; the exclusive line write of the same ID, line and size that follows must fail
//            (OKAY, nothing written: the line still answers SLVERR, as a write of the whole line
//            would have cleared the poison). The same again from another port on the poisoned
//            line. A plain write of the whole line then makes it good again, and an exclusive
//            pair on it succeeds (EXOKAY twice). Rule: architecture, Exclusive accesses (an
//            exclusive read answered with an error takes no reservation); the scoreboards check
//            every response and read against the reference model, which knows the rule.
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: the model's error range for the line makes it expect SLVERR while poisoned.
// -----------------------------------------------------------------------------------------------
class axl_test_excl_poison extends axl_test_ecc;
  int unsigned n_pairs;

  function new(axl_env e);
    super.new(e);
    name = "excl_poison";
    n_pairs = 0;
  endfunction

  // Exclusive line access (the port width, INCR over the line: one shape for read and write)
  function axl_axi_txn mk_excl_line(bit wr, int p, int id, bit [33:0] la);
    axl_axi_txn t;
    t = mk_line(wr, p, id, {la, 6'd0});
    t.lock = 1'b1;
    return t;
  endfunction

  task send_idle(axl_axi_txn t);
    env.send(t);
    env.wait_idle();
    env.wait_cycles(1);
  endtask

  // Every beat of read t answered code
  function void check_read_resp(axl_axi_txn t, bit [1:0] code, string what);
    check(t.resp.size() == int'(t.len) + 1, $sformatf(
          "%s: %0d R beats, expected %0d", what, t.resp.size(), int'(t.len) + 1));
    foreach (t.resp[b]) begin
      check(t.resp[b] == code, $sformatf(
            "%s: RRESP %0d on beat %0d, expected %0d", what, t.resp[b], b, code));
    end
  endfunction

  function void check_write_resp(axl_axi_txn t, bit [1:0] code, string what);
    check(t.resp.size() == 1 && t.resp[0] == code, $sformatf(
          "%s: BRESP %0d, expected %0d", what, t.resp[0], code));
  endfunction

  // Exclusive read of a poisoned line (SLVERR), then the exclusive write of the same shape:
  // it fails (OKAY); the line still answers SLVERR (not written)
  task failed_pair(bit [33:0] la, int p, int id, string what);
    axl_axi_txn r;
    axl_axi_txn w;
    axl_axi_txn c;
    r = mk_excl_line(1'b0, p, id, la);
    send_idle(r);
    check_read_resp(r, SLVERR, {what, ": exclusive read"});
    w = mk_excl_line(1'b1, p, id, la);
    send_idle(w);
    check_write_resp(w, AXL_DV_OKAY, {what, ": exclusive write after the SLVERR read"});
    c = mk_line(1'b0, p, 2, {la, 6'd0});
    send_idle(c);
    check_read_resp(c, SLVERR, {what, ": read after the failed exclusive write"});
    n_pairs++;
  endtask

  task poison_case(int unsigned b);
    bit [33:0]  la;
    int         p;
    string      what;
    axl_axi_txn r;
    axl_axi_txn w;
    la = next_line(b);
    p = pick_port();
    what = $sformatf("bank %0d line %09h", b, la);
    line_write(la, p);  // resident and dirty
    env.wait_cycles(SETTLE);
    clear_log(what);
    arm(2'd0, 2'd2, b, what);
    if (!inj_ok) return;
    env.send(mk(1'b1, p, 5, {la, 6'd0}, 0, 3, AXL_BURST_INCR));  // word 0, written whole
    env.wait_idle();
    wait_injected(INJ_DATA_MASK, what);
    if (!inj_ok) return;
    env.model.add_dram_error({la, 6'd0}, {la, 6'd63}, SLVERR);
    // the first exclusive read meets the uncorrectable word: the line becomes poisoned
    failed_pair(la, p, 3, {what, ", uncorrectable word"});
    // on the poisoned line, from another port
    failed_pair(la, (p + 1) % int'(NP), 4, {what, ", poisoned line"});
    // a plain write of the whole line makes it good again; an exclusive pair then succeeds
    line_write(la, p);
    void'(env.model.rd_err.pop_back());
    r = mk_excl_line(1'b0, p, 3, la);
    send_idle(r);
    check_read_resp(r, AXL_DV_EXOKAY, {what, ": exclusive read after the rewrite"});
    w = mk_excl_line(1'b1, p, 3, la);
    send_idle(w);
    check_write_resp(w, AXL_DV_EXOKAY, {what, ": exclusive write after the rewrite"});
    line_read(la, (p + 1) % int'(NP));
    env.wait_cycles(SETTLE);
    clear_log(what);
  endtask

  virtual task body();
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    next_port = 0;
    cursor = ECC_BASE[39:6] + 34'h8000;
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int b = 0; b < int'(DV_CFG.num_banks) && inj_ok; b++) poison_case(b);
    check(inj_ok, "an injection was not applied; cases skipped");
    check(n_pairs == 2 * DV_CFG.num_banks, $sformatf(
          "%0d failed exclusive pairs run, expected %0d", n_pairs, 2 * DV_CFG.num_banks));
    $display("excl_poison: %0d exclusive pairs on poisoned lines", n_pairs);
  endtask
endclass
