// -----------------------------------------------------------------------------------------------
// axl_test_valid_any -- STATUS.VALID_ANY and the hash mask lock across uncorrectable tag entries.
// Function : for every configured bank, two cases, each started from an empty cache (a
//            whole-cache clean-and-invalidate, STATUS.VALID_ANY must read 0). Invalid entry read
//            back valid: lines X and Y of the bank are read (resident, clean); ERR_INJ arms two
//            tag bits and an invalidate of Y writes its entry invalid with the valid and dirty
//            bits inverted; a clean of Y's line checks the set and invalidates the
//            uncorrectable way. X is still valid, so VALID_ANY must read 1 and a HASH_MASK0 write
//            must answer PSLVERR. Valid entry read back invalid: a line Z is written (dirty)
//            and cleaned with two tag bits armed (its entry, rewritten valid and clean, is stored
//            with both bits inverted); a second clean checks the set and invalidates the way.
//            No line is valid now, so VALID_ANY must read 0 and a HASH_MASK0 write of its own
//            value must be accepted. Rule: Registers chapter, STATUS (VALID_ANY: some bank holds
//            a valid line) and HASH_MASK (writable only while VALID_ANY is 0); bank chapter,
//            Initialization (the sets holding a valid line follow the tag writes, an
//            uncorrectable entry's lost state never counts). Every access is checked by the
//            scoreboards; the data of every line is in memory before its entry is damaged.
// Latency  : APB transfers in the APB clock domain; DRAM model latency 30 cycles.
// Handshake: maintenance through the register driver; injection as the ecc test arms it.
// -----------------------------------------------------------------------------------------------
class axl_test_valid_any extends axl_test_ecc;
  localparam bit [31:0] ST_VALID_ANY = 32'h0000_0100;
  localparam longint MNT_WAIT = 200000;  // cycles for a maintenance command
  localparam bit [39:0] VA_BASE = 40'h00_0E00_0000;

  int unsigned n_cases;

  function new(axl_env e);
    super.new(e);
    name = "valid_any";
    max_cycles = 2000000;
    n_cases = 0;
  endfunction

  task run_cmd(axl_maint_ctl::cmd_t c, string what);
    bit     err;
    bit     ok;
    longint t_busy;
    mctl.push(c, err);
    check(!err, {what, ": MAINT_CMD push answered PSLVERR"});
    mctl.wait_done(MNT_WAIT, ok, t_busy);
    check(ok, {what, ": the maintenance command did not complete"});
  endtask

  task line_cmd(int kind, bit [33:0] la, string what);
    run_cmd(mctl.mk_range(kind, {la, 6'd0}, {la, 6'd63}), what);
  endtask

  // Empty cache: every line cleaned to memory and invalidated
  task empty_cache(string what);
    run_cmd(mctl.mk_all(axl_maint_ctl::K_CLEAN_INV), {what, ": clean-invalidate of the cache"});
    rd_check(R_STATUS, 32'h0, ST_VALID_ANY, {what, ": STATUS.VALID_ANY with the cache empty"});
  endtask

  // An invalid entry damaged so that its raw bits read valid and dirty
  task invalid_read_valid(int unsigned b);
    bit [33:0] x;
    bit [33:0] y;
    string     what;
    x = next_line(b);
    y = next_line(b);
    what = $sformatf("bank %0d: invalid entry read back valid (lines %09h, %09h)", b, x, y);
    empty_cache(what);
    line_read(x, pick_port());
    line_read(y, pick_port());
    rd_check(R_STATUS, ST_VALID_ANY, ST_VALID_ANY, {what, ": STATUS.VALID_ANY with two lines"});
    arm(2'd2, 2'd0, b, what);
    if (!inj_ok) return;
    line_cmd(axl_maint_ctl::K_INVAL, y, {what, ": invalidate of Y"});
    wait_injected(INJ_TAG_MASK, what);
    if (!inj_ok) return;
    line_cmd(axl_maint_ctl::K_CLEAN, y, {what, ": clean of Y (finds the entry)"});
    rd_check(R_STATUS, ST_VALID_ANY, ST_VALID_ANY, {
             what, ": STATUS.VALID_ANY with line X still valid"});
    wr(R_HASH_MASK0, hash_mask0, 4'hF, 1'b1, {what, ": HASH_MASK0 write with line X valid"});
    line_read(x, pick_port());
    n_cases++;
  endtask

  // A valid entry damaged so that its raw bits read invalid
  task valid_read_invalid(int unsigned b);
    bit [33:0] z;
    string     what;
    z = next_line(b);
    what = $sformatf("bank %0d: valid entry read back invalid (line %09h)", b, z);
    empty_cache(what);
    line_write(z, pick_port());
    rd_check(R_STATUS, ST_VALID_ANY, ST_VALID_ANY, {what, ": STATUS.VALID_ANY with one line"});
    arm(2'd2, 2'd0, b, what);
    if (!inj_ok) return;
    line_cmd(axl_maint_ctl::K_CLEAN, z, {what, ": clean of Z (its tag write damaged)"});
    wait_injected(INJ_TAG_MASK, what);
    if (!inj_ok) return;
    line_cmd(axl_maint_ctl::K_CLEAN, z, {what, ": second clean of Z (finds the entry)"});
    rd_check(R_STATUS, 32'h0, ST_VALID_ANY, {what, ": STATUS.VALID_ANY with no valid line"});
    wr(R_HASH_MASK0, hash_mask0, 4'hF, 1'b0, {what, ": HASH_MASK0 write with no valid line"});
    line_read(z, pick_port());
    n_cases++;
  endtask

  virtual task body();
    set_dram(30, 1'b0, 100);
    inj_ok = 1'b1;
    next_port = 0;
    cursor = VA_BASE[39:6];
    rd(R_HASH_MASK0, hash_mask0);
    rd(R_HASH_MASK1, hash_mask1);
    wr(R_CTRL, 32'h0, 4'hF, 1'b0, "CTRL (prefetcher off)");
    for (int b = 0; b < int'(DV_CFG.num_banks) && inj_ok; b++) begin
      invalid_read_valid(b);
      if (inj_ok) valid_read_invalid(b);
    end
    check(inj_ok, "an injection was not applied; cases skipped");
    check(n_cases == 2 * DV_CFG.num_banks, $sformatf(
          "%0d cases run, expected %0d", n_cases, 2 * DV_CFG.num_banks));
    $display("valid_any: %0d cases", n_cases);
  endtask
endclass
