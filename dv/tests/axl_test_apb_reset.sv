// -----------------------------------------------------------------------------------------------
// axl_test_apb_reset -- a reset of one domain alone during a register transfer (Integration
// chapter, Resets; Register block chapter, Resets of one domain alone; Registers chapter).
// Function : +APB_RESET_DOMAIN=core (default) or apb selects the reset. For each k of a sweep two
//            trials on AGING_LIMIT: a read of a value just written, then a write of a new value,
//            each cut k core cycles after its setup phase began by a reset of one domain alone.
//            core: rst_ni low for CORE_RST_CYCLES core cycles, presetn_i high, the requester
//            keeps its transfer. One done before the reset has its own answer; one still open
//            completes with PSLVERR and PRDATA 0 (cut), or OKAY (answered just before the reset,
//            or held through it and performed after it). AGING_LIMIT then holds its reset value,
//            or the write's value if that write was open at the reset and answered OKAY. Some
//            reads and some writes must be cut with PSLVERR.
//            apb: presetn_i low for APB_RST_CYCLES APB cycles; the requester cuts its transfer,
//            PSEL low until the second rising edge of pclk_i after the release. AGING_LIMIT keeps
//            its value: the one written before, or a cut write's value.
//            Then ID, VERSION and AGING_LIMIT are read and QOS_WEIGHT written and read back.
// Latency  : APB transfers of a few cycles of each clock; each access must see PREADY within
//            PREADY_BOUND APB cycles (a hang fails the run at once).
// Handshake: APB agent; the top drives rst_ni (g_rst_req) and presetn_i (g_preset_req).
// -----------------------------------------------------------------------------------------------
class axl_test_apb_reset extends axl_test_base;
  localparam bit [11:0] R_ID = 12'h000;
  localparam bit [11:0] R_VERSION = 12'h004;
  localparam bit [11:0] R_QOS_WEIGHT = 12'h028;
  localparam bit [11:0] R_AGING_LIMIT = 12'h02C;
  localparam bit [31:0] ID_MAGIC = 32'h4158_4C32;
  localparam bit [31:0] VERSION_1_0 = 32'h0001_0000;
  localparam bit [31:0] AGING_RESET = 32'h0000_0040;
  localparam bit [31:0] AGING_MASK = 32'h0000_00FF;  // AGING_LIMIT [7:0]; [31:8] reserved
  localparam bit [31:0] QOS_MASK = 32'h0000_FFFF;  // weights of ports 0 to 3; [31:16] reserved
  localparam int unsigned PREADY_BOUND = 64;  // APB cycles an access may take, after any reset
  localparam int unsigned APB_TO_CORE = 6;  // core cycles per APB cycle, rounded up
  localparam int unsigned CORE_RST_CYCLES = 6;
  localparam int unsigned APB_RST_CYCLES = 2;
  // core cycles from the setup phase of the cut transfer to the reset, per domain
  localparam int unsigned CORE_FIRST = 3;
  localparam int unsigned CORE_LAST = 40;
  localparam int unsigned APB_FIRST = 4;
  localparam int unsigned APB_LAST = 24;

  string       domain;
  int unsigned n_trials;
  int unsigned n_cut;  // read trials whose reset came with the read in flight
  int unsigned n_cut_wr;  // write trials whose reset came with the write in flight
  int unsigned n_err_rd;  // reads in flight at a core reset answered PSLVERR
  int unsigned n_err_wr;  // writes in flight at a core reset answered PSLVERR
  int unsigned n_wr_new;  // open writes after which AGING_LIMIT held the written value
  int unsigned n_wr_apb_cut;  // writes the APB requester cut at its reset
  bit          xfer_done;  // the trial's transfer has completed (set by its own process)

  function new(axl_env e);
    super.new("apb_reset", e);
    max_cycles = 120000;
    do_readback = 1'b0;
  endfunction

  // One access that must see PREADY within PREADY_BOUND APB cycles; a hang ends the test
  task bounded(bit wr, bit [11:0] a, bit [31:0] wd, output bit [31:0] rd, output bit err);
    bit        done;
    bit [31:0] d;
    bit        e;
    done = 1'b0;
    fork
      begin
        env.apb.xfer(wr, a, wd, 4'hF, d, e);
        done = 1'b1;
      end
    join_none
    for (int n = 0; n < int'(PREADY_BOUND * APB_TO_CORE) && !done; n++) env.wait_cycles(1);
    if (!done) begin
      fail($sformatf(
           "%s reset, trial %0d: no PREADY within %0d APB cycles at 0x%03h (hang)",
           domain,
           n_trials,
           PREADY_BOUND,
           a
           ));
      finish_test();
    end
    rd = d;
    err = e;
  endtask

  task expect_rd(bit [11:0] a, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] d;
    bit        e;
    bounded(1'b0, a, 32'd0, d, e);
    check(!e, $sformatf("%s reset, trial %0d: PSLVERR reading %s", domain, n_trials, what));
    check(
      (d & mask) == (exp & mask), $sformatf(
      "%s reset, trial %0d: %s reads 0x%08h, expected 0x%08h", domain, n_trials, what, d, exp & mask
      ));
  endtask

  task write_ok(bit [11:0] a, bit [31:0] v, string what);
    bit [31:0] d;
    bit        e;
    bounded(1'b1, a, v, d, e);
    check(!e, $sformatf("%s reset, trial %0d: PSLVERR writing %s", domain, n_trials, what));
  endtask

  // Core cycle at which the setup phase of the next transfer starts (PSEL rises)
  task wait_setup(output longint t);
    while (env.apb_vif.psel !== 1'b1) @(posedge env.s_vif[0].clk);
    t = env.cycle();
  endtask

  // presetn_i low for APB_RST_CYCLES rising edges of pclk_i, asserted and released between
  // the edges of both clocks
  task apb_reset();
    #(0.37ns);
    g_preset_req = 1'b1;
    repeat (APB_RST_CYCLES) @(posedge env.apb_vif.pclk);
    #(1.3ns);
    g_preset_req = 1'b0;
  endtask

  // Reset of the selected domain alone, k core cycles after the setup phase of the transfer
  // started at t_setup; open: the transfer had not completed when the reset was asserted
  task cut_at(longint t_setup, int unsigned k, output bit open);
    while (env.cycle() < t_setup + longint'(k)) env.wait_cycles(1);
    open = !xfer_done;
    if (domain == "core") env.reset_dut(CORE_RST_CYCLES);
    else apb_reset();
  endtask

  // Wait for the transfer started in a trial; a hang ends the test
  task wait_done(int unsigned k, string kind);
    for (int n = 0; n < int'(PREADY_BOUND * APB_TO_CORE) && !xfer_done; n++) env.wait_cycles(1);
    if (!xfer_done) begin
      fail($sformatf(
           "%s reset %0d cycles after the setup: the %s in flight never completed", domain, k, kind
           ));
      finish_test();
    end
    if (domain == "core") begin
      bit ok;
      env.wait_ready(ok);
      check(ok, "AWREADY/ARREADY never rose after the core reset");
    end
  endtask

  // The registers after the trial: AGING_LIMIT one of its legal values, the others their own
  task after_checks(bit [31:0] aging_a, bit [31:0] aging_b, int unsigned k,
                    output bit [31:0] aging);
    bit [31:0] qos;
    bit [31:0] d;
    bit        e;
    qos = (32'h2DAD ^ (32'(k) << 4) ^ (32'(n_trials) << 12)) & QOS_MASK;
    expect_rd(R_ID, ID_MAGIC, 32'hFFFF_FFFF, "ID");
    expect_rd(R_VERSION, VERSION_1_0, 32'hFFFF_FFFF, "VERSION");
    bounded(1'b0, R_AGING_LIMIT, 32'd0, d, e);
    check(!e, $sformatf("%s reset, trial %0d: PSLVERR reading AGING_LIMIT", domain, n_trials));
    check((d & AGING_MASK) == (aging_a & AGING_MASK) || (d & AGING_MASK) == (aging_b & AGING_MASK),
          $sformatf(
          "%s reset, trial %0d: AGING_LIMIT reads 0x%08h, expected 0x%08h%s",
          domain,
          n_trials,
          d,
          aging_a & AGING_MASK,
          (aging_a == aging_b) ? "" : $sformatf(
            " or 0x%08h", aging_b & AGING_MASK
          )
          ));
    aging = d & AGING_MASK;
    write_ok(R_QOS_WEIGHT, qos, "QOS_WEIGHT");
    expect_rd(R_QOS_WEIGHT, qos, QOS_MASK, "QOS_WEIGHT");
    expect_rd(R_ID, ID_MAGIC, 32'hFFFF_FFFF, "ID");
  endtask

  // A read of AGING_LIMIT (just written with v) cut by the reset k core cycles after its setup
  task read_trial(int unsigned k);
    bit [31:0] v;
    bit [31:0] d;
    bit        e;
    bit        open_at_reset;
    bit [31:0] aging;
    longint    t_setup;
    string     what;
    n_trials++;
    v = 32'h10 + 32'(k);
    write_ok(R_AGING_LIMIT, v, "AGING_LIMIT");
    env.wait_cycles(4);
    xfer_done = 1'b0;
    fork
      begin
        env.apb.read(R_AGING_LIMIT, d, e);
        xfer_done = 1'b1;
      end
    join_none
    wait_setup(t_setup);
    $display("apb_reset: trial %0d: read, %s reset %0d cycles after the setup", n_trials, domain,
             k);
    cut_at(t_setup, k, open_at_reset);
    if (open_at_reset) n_cut++;
    wait_done(k, "read");
    what = $sformatf("%s reset %0d cycles after the setup: the read in flight", domain, k);
    $display("apb_reset: trial %0d: the read in flight returned 0x%08h, PSLVERR %0d%s", n_trials,
             d, e, open_at_reset ? "" : " (done before the reset)");
    if (domain == "core") begin
      if (!open_at_reset) begin
        check(!e && d == v, $sformatf(
              "%s, done before the reset, returned 0x%08h (PSLVERR %0d)", what, d, e));
      end else if (e) begin
        // cut: PSLVERR with read data 0
        n_err_rd++;
        check(d == 32'd0, $sformatf("%s: PSLVERR with PRDATA 0x%08h, expected 0", what, d));
      end else begin
        // answered before the reset reached the requester's side, or performed after it
        check(
          d == v || d == AGING_RESET, $sformatf(
          "%s: OKAY with 0x%08h, expected 0x%08h or the reset value 0x%08h", what, d, v, AGING_RESET
          ));
      end
      after_checks(AGING_RESET, AGING_RESET, k, aging);
    end else begin
      if (!env.apb.cut_by_reset) begin
        // the read completed before the reset: its own value
        check(!e && d == v, $sformatf("%s returned 0x%08h (PSLVERR %0d)", what, d, e));
      end
      after_checks(v, v, k, aging);
    end
  endtask

  // A write of AGING_LIMIT (holding v) with w, cut by the reset k core cycles after its setup
  task write_trial(int unsigned k);
    bit [31:0] v;
    bit [31:0] w;
    bit [31:0] d;
    bit        e;
    bit        open_at_reset;
    bit [31:0] aging;
    longint    t_setup;
    string     what;
    n_trials++;
    v = 32'h10 + 32'(k);
    w = 32'h80 + 32'(k);
    write_ok(R_AGING_LIMIT, v, "AGING_LIMIT");
    env.wait_cycles(4);
    xfer_done = 1'b0;
    fork
      begin
        env.apb.xfer(1'b1, R_AGING_LIMIT, w, 4'hF, d, e);
        xfer_done = 1'b1;
      end
    join_none
    wait_setup(t_setup);
    $display("apb_reset: trial %0d: write, %s reset %0d cycles after the setup", n_trials, domain,
             k);
    cut_at(t_setup, k, open_at_reset);
    if (open_at_reset) n_cut_wr++;
    wait_done(k, "write");
    what = $sformatf("%s reset %0d cycles after the setup: the write in flight", domain, k);
    $display("apb_reset: trial %0d: the write in flight answered PSLVERR %0d, PRDATA 0x%08h%s",
             n_trials, e, d, open_at_reset ? "" : " (done before the reset)");
    if (domain == "core") begin
      if (!open_at_reset) begin
        // performed before the reset, which returned the register to its reset value
        check(!e, $sformatf("%s, done before the reset, answered PSLVERR", what));
        after_checks(AGING_RESET, AGING_RESET, k, aging);
      end else if (e) begin
        // cut: PSLVERR with read data 0, and the register at its reset value whether or not
        // the core side had performed the write
        n_err_wr++;
        check(d == 32'd0, $sformatf("%s: PSLVERR with PRDATA 0x%08h, expected 0", what, d));
        after_checks(AGING_RESET, AGING_RESET, k, aging);
      end else begin
        // answered before the reset (then undone by it), or held and performed after it
        after_checks(AGING_RESET, w, k, aging);
        if (aging == (w & AGING_MASK)) n_wr_new++;
      end
    end else begin
      if (!env.apb.cut_by_reset) begin
        check(!e, $sformatf("%s, completed before the reset, answered PSLVERR", what));
        after_checks(w, w, k, aging);
      end else begin
        // performed if the core side took its request before the reset reached it, else not
        after_checks(v, w, k, aging);
        n_wr_apb_cut++;
        if (aging == (w & AGING_MASK)) n_wr_new++;
      end
    end
  endtask

  virtual task body();
    int unsigned first;
    int unsigned last;
    domain = "core";
    void'($value$plusargs("APB_RESET_DOMAIN=%s", domain));
    if (domain != "core" && domain != "apb") begin
      fail($sformatf("+APB_RESET_DOMAIN=%s: core or apb expected", domain));
      finish_test();
    end
    first = (domain == "core") ? CORE_FIRST : APB_FIRST;
    last = (domain == "core") ? CORE_LAST : APB_LAST;
    n_trials = 0;
    n_cut = 0;
    n_cut_wr = 0;
    n_err_rd = 0;
    n_err_wr = 0;
    n_wr_new = 0;
    n_wr_apb_cut = 0;
    for (int unsigned k = first; k <= last; k++) begin
      read_trial(k);
      if (n_fails != 0) break;
      write_trial(k);
      if (n_fails != 0) break;
    end
    $display("apb_reset: %s reset alone, %0d trials (%0d to %0d core cycles after the setup), %s",
             domain, n_trials, first, last,
             $sformatf("%0d reads and %0d writes in flight at the reset, %0d failures", n_cut,
                       n_cut_wr, n_fails));
    if (domain == "core") begin
      $display("apb_reset: answered PSLVERR: %0d of those reads, %0d of those writes; %0d %s",
               n_err_rd, n_err_wr, n_wr_new, "writes answered OKAY were performed after the reset");
    end else begin
      $display("apb_reset: %0d writes cut by the requester's reset, %0d of them performed",
               n_wr_apb_cut, n_wr_new);
    end
    check(n_cut > 0, "no trial reset the domain while a read was in flight");
    check(n_cut_wr > 0, "no trial reset the domain while a write was in flight");
    if (domain == "core") begin
      check(n_err_rd > 0, "no read in flight at a core reset was answered PSLVERR");
      check(n_err_wr > 0, "no write in flight at a core reset was answered PSLVERR");
    end
    if (n_fails != 0) finish_test();
  endtask
endclass
