// -----------------------------------------------------------------------------------------------
// axl_test_spare_base -- base class of the bank sparing tests (Bank sparing chapter).
// Function : the counters of the physical banks' links that the testbench top fills (demand
//            requests, write data, refill beats, prefetches, maintenance operations, scrubs,
//            write-back responses, cycles out of reset, bank clock edges), the recorded line
//            addresses of demand requests and maintenance operations per physical bank while
//            rec_on is set; the test's default fuse setting when no plus-arg gives one (made in
//            the constructor, before reset release); checks shared by the tests: a physical
//            bank that carries no logical bank saw nothing, a disabled one stayed in reset with
//            its clock stopped, each bank carrying a logical bank saw each kind of operation.
// Latency  : none.
// Handshake: a test calls clear_counts() and sets rec_on around the traffic it wants to see.
// -----------------------------------------------------------------------------------------------
class axl_test_spare_base extends axl_test_base;
  localparam int unsigned NPB = axl_pbanks(DV_CFG);

  // Filled by the testbench top, indexed by physical bank
  static int unsigned n_req[AXL_MAX_PBANKS];
  static int unsigned n_wdata[AXL_MAX_PBANKS];
  static int unsigned n_fill[AXL_MAX_PBANKS];
  static int unsigned n_pf[AXL_MAX_PBANKS];
  static int unsigned n_mnt[AXL_MAX_PBANKS];
  static int unsigned n_scrub[AXL_MAX_PBANKS];
  static int unsigned n_wbresp[AXL_MAX_PBANKS];
  static int unsigned n_out_rst[AXL_MAX_PBANKS];  // cycles with the bank's reset released
  static int unsigned n_clk[AXL_MAX_PBANKS];  // bank clock edges, from the 16th cycle on
  static bit rec_on;
  static bit [AXL_LA_W-1:0] req_la[AXL_MAX_PBANKS][$];
  static axl_mnt_op_t mnt_rec[AXL_MAX_PBANKS][$];

  function new(string test_name, axl_env e, bit valid = 1'b1,
               bit [AXL_MAX_PBANKS-1:0] dis = AXL_MAX_PBANKS'(2));
    super.new(test_name, e);
    axl_fuse_cfg::choose(valid, dis);
  endfunction

  function void clear_counts();
    foreach (n_req[p]) begin
      n_req[p] = 0;
      n_wdata[p] = 0;
      n_fill[p] = 0;
      n_pf[p] = 0;
      n_mnt[p] = 0;
      n_scrub[p] = 0;
      n_wbresp[p] = 0;
      req_la[p].delete();
      mnt_rec[p].delete();
    end
  endfunction

  function string counts_str(int p);
    return $sformatf(
      "req %0d wdata %0d fill %0d pf %0d mnt %0d scrub %0d wbresp %0d out-of-reset %0d clk %0d",
      n_req[p],
      n_wdata[p],
      n_fill[p],
      n_pf[p],
      n_mnt[p],
      n_scrub[p],
      n_wbresp[p],
      n_out_rst[p],
      n_clk[p]
    );
  endfunction

  function void print_counts(string what);
    for (int p = 0; p < int'(NPB); p++) begin
      $display("%s: %s: physical bank %0d (logical %0d%s): %s", name, what, p,
               axl_fuse_cfg::lbank_of(p), axl_fuse_cfg::disabled(p) ? ", disabled" : "",
               counts_str(p));
    end
  endfunction

  // A physical bank that carries no logical bank (idle) saw no operation of any kind, never
  // left reset and its clock stood still
  function void check_quiet_banks();
    for (int p = 0; p < int'(NPB); p++) begin
      if (axl_fuse_cfg::mapped(p)) continue;
      check(n_req[p] + n_wdata[p] + n_fill[p] + n_pf[p] + n_mnt[p] + n_scrub[p] + n_wbresp[p] == 0,
            $sformatf(
            "physical bank %0d carries no logical bank and saw operations: %s", p, counts_str(p)));
      check(n_out_rst[p] == 0, $sformatf(
            "physical bank %0d is idle and left reset for %0d cycles", p, n_out_rst[p]));
      check(n_clk[p] == 0, $sformatf(
            "physical bank %0d is idle and its clock ran %0d edges", p, n_clk[p]));
    end
  endfunction

  // Every bank carrying a logical bank saw demand requests (and what else the test asks for)
  function void check_busy_banks(bit fill, bit mnt, bit scrub, bit pf, bit wb);
    for (int p = 0; p < int'(NPB); p++) begin
      if (!axl_fuse_cfg::mapped(p)) continue;
      check(n_req[p] > 0, $sformatf(
            "physical bank %0d (logical %0d) saw no demand request", p, axl_fuse_cfg::lbank_of(p)));
      if (fill) check(n_fill[p] > 0, $sformatf("physical bank %0d saw no refill", p));
      if (mnt) check(n_mnt[p] > 0, $sformatf("physical bank %0d saw no maintenance operation", p));
      if (scrub) check(n_scrub[p] > 0, $sformatf("physical bank %0d saw no scrub", p));
      if (pf) check(n_pf[p] > 0, $sformatf("physical bank %0d saw no prefetch", p));
      if (wb) check(n_wbresp[p] > 0, $sformatf("physical bank %0d saw no write-back response", p));
    end
  endfunction
endclass
