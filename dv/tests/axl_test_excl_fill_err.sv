// -----------------------------------------------------------------------------------------------
// axl_test_excl_fill_err -- an exclusive read whose refill fails takes no reservation.
// Function : in every bank, never-touched lines whose reads the DRAM models answer SLVERR or
//            DECERR (the reference model is told the same ranges). Case 1: an exclusive line
//            read misses and its refill fails: every beat answers the error; the exclusive write
//            of the same ID, line and size that follows must fail (OKAY, nothing written).
//            Case 2: exclusive reads of two ports to one such line, the second sent while the
//            first one's refill is outstanding (a target of the same MSHR): both answer the
//            error and both exclusive writes fail. Then the error range is removed and an
//            exclusive pair on the line succeeds (EXOKAY twice). Rule: architecture, Exclusive
//            accesses (an exclusive read answered with an error takes no reservation); bank
//            chapter, Operations (exclusives: the refill's error is known at the FILL, which
//            clears the reservations its reads recorded). The scoreboards check every response
//            and read against the reference model, which knows the rule.
// Latency  : DRAM model latency 100 cycles (the second read reaches the bank while the first
//            one's refill is outstanding).
// Handshake: add_error() on every DRAM model, add_dram_error() on the reference model.
// -----------------------------------------------------------------------------------------------
class axl_test_excl_fill_err extends axl_test_excl_poison;
  localparam bit [39:0] EFE_BASE = 40'h00_0F00_0000;

  int unsigned n_failed_pairs;

  function new(axl_env e);
    super.new(e);
    name = "excl_fill_err";
    n_failed_pairs = 0;
  endfunction

  task set_error(bit [33:0] la, bit [1:0] resp);
    foreach (env.dram[m]) env.dram[m].add_error({la, 6'd0}, {la, 6'd63}, resp, 1'b1, 1'b0);
    env.model.add_dram_error({la, 6'd0}, {la, 6'd63}, resp);
  endtask

  task clear_errors();
    foreach (env.dram[m]) env.dram[m].clear_errors();
    env.model.clear_dram_errors();
  endtask

  // One exclusive read of a failing line, then its exclusive write
  task one_read(bit [33:0] la, bit [1:0] resp, int p, string what);
    axl_axi_txn r;
    axl_axi_txn w;
    r = mk_excl_line(1'b0, p, 3, la);
    send_idle(r);
    check_read_resp(r, resp, {what, ": exclusive read of a failing refill"});
    w = mk_excl_line(1'b1, p, 3, la);
    send_idle(w);
    check_write_resp(w, AXL_DV_OKAY, {what, ": exclusive write after the failed read"});
    n_failed_pairs++;
  endtask

  // Two exclusive reads of one failing line from two ports, the second while the refill is out
  task two_reads(bit [33:0] la, bit [1:0] resp, int p, string what);
    axl_axi_txn r0;
    axl_axi_txn r1;
    axl_axi_txn w0;
    axl_axi_txn w1;
    int         q;
    q = (p + 1) % int'(NP);
    r0 = mk_excl_line(1'b0, p, 4, la);
    r1 = mk_excl_line(1'b0, q, 5, la);
    env.send(r0);
    env.wait_cycles(20);
    env.send(r1);
    env.wait_idle();
    env.wait_cycles(1);
    check_read_resp(r0, resp, {what, ": first exclusive read"});
    check_read_resp(r1, resp, {what, ": second exclusive read (a target of the refill)"});
    w0 = mk_excl_line(1'b1, p, 4, la);
    send_idle(w0);
    check_write_resp(w0, AXL_DV_OKAY, {what, ": exclusive write of the first port"});
    w1 = mk_excl_line(1'b1, q, 5, la);
    send_idle(w1);
    check_write_resp(w1, AXL_DV_OKAY, {what, ": exclusive write of the second port"});
    n_failed_pairs += 2;
  endtask

  task bank_case(int unsigned b, bit [1:0] resp);
    bit [33:0]  la1;
    bit [33:0]  la2;
    int         p;
    string      what;
    axl_axi_txn r;
    axl_axi_txn w;
    la1 = next_line(b);
    la2 = next_line(b);
    p = pick_port();
    what = $sformatf("bank %0d, refill answered %0d", b, resp);
    set_error(la1, resp);
    set_error(la2, resp);
    one_read(la1, resp, p, {what, $sformatf(", line %09h", la1)});
    two_reads(la2, resp, p, {what, $sformatf(", line %09h", la2)});
    clear_errors();
    r = mk_excl_line(1'b0, p, 3, la1);
    send_idle(r);
    check_read_resp(r, AXL_DV_EXOKAY, {what, ": exclusive read once the refill succeeds"});
    w = mk_excl_line(1'b1, p, 3, la1);
    send_idle(w);
    check_write_resp(w, AXL_DV_EXOKAY, {what, ": exclusive write once the refill succeeds"});
    line_read(la2, (p + 1) % int'(NP));
  endtask

  virtual task body();
    set_dram(100, 1'b0, 100);
    next_port = 0;
    cursor = EFE_BASE[39:6];
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      bank_case(b, (b % 2 == 0) ? AXL_DV_SLVERR : AXL_DV_DECERR);
    end
    if (DV_CFG.num_banks == 1) bank_case(0, AXL_DV_DECERR);
    check(n_failed_pairs >= 6, $sformatf("%0d failed exclusive pairs run", n_failed_pairs));
    $display("excl_fill_err: %0d exclusive writes after failed refills", n_failed_pairs);
  endtask
endclass
