// -----------------------------------------------------------------------------------------------
// axl_test_apb_reset -- a reset of one domain alone during a register transfer (Integration
// chapter, Resets: rst_ni and presetn_i may be asserted asynchronously, each with its own
// synchronizer; Registers chapter: a read returns the register's value).
// Function : +APB_RESET_DOMAIN=core (default) or apb selects the reset. Each trial writes
//            AGING_LIMIT with a value of its own, starts a read of it and, a swept number of
//            core cycles after the setup phase began, resets one domain alone:
//            core: rst_ni low for CORE_RST_CYCLES core cycles, presetn_i high, the requester
//            keeps its transfer, which must complete with the old value, the reset value or
//            PSLVERR; after the reset AGING_LIMIT holds its reset value.
//            apb: presetn_i low for APB_RST_CYCLES APB cycles (the requester cuts its transfer
//            and restarts with the reset, leaving PSEL low until the second rising edge of
//            pclk_i after the release); AGING_LIMIT keeps the written value (the storage is in
//            the core domain).
//            Then ID, VERSION and AGING_LIMIT are read and QOS_WEIGHT written and read back:
//            each answer must be its own register's value, and each access must see PREADY
//            within PREADY_BOUND APB cycles (a hang fails the run at once).
// Latency  : APB transfers of a few cycles of each clock.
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
  localparam bit [31:0] QOS_MASK = 32'h0000_FFFF;  // weights of ports 0 to 3; [31:16] reserved
  localparam int unsigned PREADY_BOUND = 64;  // APB cycles an access may take, after any reset
  localparam int unsigned APB_TO_CORE = 6;  // core cycles per APB cycle, rounded up
  localparam int unsigned CORE_RST_CYCLES = 6;
  localparam int unsigned APB_RST_CYCLES = 2;
  // core cycles from the setup phase of the cut read to the reset, per domain
  localparam int unsigned CORE_FIRST = 3;
  localparam int unsigned CORE_LAST = 40;
  localparam int unsigned APB_FIRST = 4;
  localparam int unsigned APB_LAST = 24;

  string       domain;
  int unsigned n_trials;
  int unsigned n_cut;  // trials whose reset came with the read in flight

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

  task trial(int unsigned k);
    bit [31:0] v;
    bit [31:0] qos;
    bit [31:0] d;
    bit [31:0] aging_after;
    bit        e;
    bit        done;
    longint    t_setup;
    bit        ok;
    string     what;
    n_trials++;
    v = 32'h10 + 32'(k);
    qos = (32'h2DAD ^ (32'(k) << 4)) & QOS_MASK;
    write_ok(R_AGING_LIMIT, v, "AGING_LIMIT");
    env.wait_cycles(4);
    done = 1'b0;
    fork
      begin
        env.apb.read(R_AGING_LIMIT, d, e);
        done = 1'b1;
      end
    join_none
    wait_setup(t_setup);
    while (env.cycle() < t_setup + longint'(k)) env.wait_cycles(1);
    if (!done) n_cut++;
    $display("apb_reset: trial %0d: %s reset %0d cycles after the setup, at cycle %0d", n_trials,
             domain, k, env.cycle());
    if (domain == "core") begin
      env.reset_dut(CORE_RST_CYCLES);
      aging_after = AGING_RESET;
    end else begin
      apb_reset();
      aging_after = v;
    end
    for (int n = 0; n < int'(PREADY_BOUND * APB_TO_CORE) && !done; n++) env.wait_cycles(1);
    if (!done) begin
      fail($sformatf(
           "%s reset %0d cycles after the setup: the read in flight never completed", domain, k));
      finish_test();
    end
    what = $sformatf("%s reset %0d cycles after the setup: the read in flight", domain, k);
    if (domain == "core") begin
      // the requester kept its transfer: the old value, the reset value or an error
      check(e || d == v || d == AGING_RESET, $sformatf("%s returned 0x%08h", what, d));
      env.wait_ready(ok);
      check(ok, "AWREADY/ARREADY never rose after the core reset");
    end else if (!env.apb.cut_by_reset) begin
      // the read completed before the reset: its own value
      check(!e && d == v, $sformatf("%s returned 0x%08h (PSLVERR %0d)", what, d, e));
    end
    $display("apb_reset: trial %0d: the read in flight returned 0x%08h, PSLVERR %0d", n_trials, d,
             e);
    expect_rd(R_ID, ID_MAGIC, 32'hFFFF_FFFF, "ID");
    expect_rd(R_VERSION, VERSION_1_0, 32'hFFFF_FFFF, "VERSION");
    expect_rd(R_AGING_LIMIT, aging_after, 32'h0000_00FF, "AGING_LIMIT");
    write_ok(R_QOS_WEIGHT, qos, "QOS_WEIGHT");
    expect_rd(R_QOS_WEIGHT, qos, QOS_MASK, "QOS_WEIGHT");
    expect_rd(R_ID, ID_MAGIC, 32'hFFFF_FFFF, "ID");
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
    for (int unsigned k = first; k <= last; k++) begin
      trial(k);
      if (n_fails != 0) break;
    end
    $display("apb_reset: %s reset alone, %0d trials (%0d to %0d core cycles after the setup), %s",
             domain, n_trials, first, last,
             $sformatf("%0d with the read in flight at the reset, %0d failures", n_cut, n_fails));
    check(n_cut > 0, "no trial reset the domain while the read was in flight");
    if (n_fails != 0) finish_test();
  endtask
endclass
