// -----------------------------------------------------------------------------------------------
// tb_axl_bw_reg -- unit test of the bandwidth regulation unit axl_bw_reg against an independent
// cycle model (axl_bw_model, written from the Bandwidth regulation chapter).
// Every cycle the testbench drives the configuration and each bank's charges and compares all
// outputs (state_o: hold, demote, boost, quota, win_start; stat_o: charged, win_lines,
// throttled) with the model, for every partition. Phases: the reset state (regulation off, two
// windows of the reset length); random charges and configuration changes with short windows
// (window roll-over, restarts at random points and in the first and last cycle of a window);
// every bank charging one partition in the same cycle (refill and write-back); hard and soft
// limits switched within a window; MAX and MIN edges (count equal to MAX and MIN, MAX 0 acting
// as 1, MAX 0xFFFF, MIN above MAX); QUOTA 0, 1, the MSHR count and above; saturation of the
// count at 0xFFFF in the longest window. The test fails if a rule of the model was not
// exercised.
// Inputs are driven at the falling edge; outputs compared at the falling edge, before the next
// inputs. Gateway, Controller (+define+AXL_CONTROLLER) or Midpoint (+define+AXL_MIDPOINT).
// -----------------------------------------------------------------------------------------------
`include "axl_bw_model.sv"

module tb_axl_bw_reg;
  import axl_pkg::*;
  import axl_bw_pkg::*;

`ifdef AXL_CONTROLLER
  parameter string Preset = "controller";
`elsif AXL_MIDPOINT
  parameter string Preset = "midpoint";
`else
  parameter string Preset = "gateway";
`endif

  localparam axl_cfg_t Cfg = axl_preset(Preset);
  localparam int NB = int'(Cfg.num_banks);
  localparam int NPART = int'(Cfg.num_parts);
  localparam int NMSHR = int'(Cfg.num_mshr);
  localparam int MaxParts = int'(AXL_MAX_PARTS);
  localparam int Unlimited = 65535;
  localparam int Watchdog = 2000000;  // cycles for the whole test

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  axl_bw_cfg_t                cfg;
  axl_bw_charge_t [NB-1:0]    charge;
  axl_bw_state_t              state;
  axl_bw_stat_t               stat;

  axl_bw_reg #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .cfg_i   (cfg),
    .charge_i(charge),
    .state_o (state),
    .stat_o  (stat)
  );

  axl_bw_model model;
  int unsigned errors;
  int unsigned n_cmp;
  longint      cyc;
  string       section;

  // Charge densities of the random phases (percent per bank and kind)
  int          rd_pct;
  int          wb_pct;
  int          part_hot;  // a partition that takes most charges (-1: uniform)

  // ---------------------------------------------------------------------------------------------
  // Configuration: testbench copy in the model, driven onto cfg
  // ---------------------------------------------------------------------------------------------
  function void drive_cfg();
    cfg.win_len = 16'(model.win_len);
    cfg.restart = model.restart;
    for (int p = 0; p < MaxParts; p++) begin
      cfg.max_lines[p] = 16'(model.max_lines[p]);
      cfg.min_lines[p] = 16'(model.min_lines[p]);
      cfg.hard[p] = model.hard[p];
      cfg.quota[p] = (AXL_MSHR_IDX_W + 1)'(model.quota[p]);
    end
  endfunction

  function void drive_charges();
    for (int b = 0; b < NB; b++) begin
      charge[b].rd = model.chg_rd[b];
      charge[b].rd_part = AXL_PART_W'(model.chg_rd_part[b]);
      charge[b].wb = model.chg_wb[b];
      charge[b].wb_part = AXL_PART_W'(model.chg_wb_part[b]);
    end
  endfunction

  function int rand_part();
    if (part_hot >= 0 && $urandom_range(99, 0) < 70) return part_hot;
    return $urandom_range(NPART - 1, 0);
  endfunction

  function void rand_charges();
    for (int b = 0; b < NB; b++) begin
      model.chg_rd[b] = ($urandom_range(99, 0) < rd_pct);
      model.chg_rd_part[b] = rand_part();
      model.chg_wb[b] = ($urandom_range(99, 0) < wb_pct);
      model.chg_wb_part[b] = rand_part();
    end
  endfunction

  function void no_charges();
    for (int b = 0; b < NB; b++) begin
      model.chg_rd[b] = 1'b0;
      model.chg_wb[b] = 1'b0;
    end
  endfunction

  // A random value of MAX: unlimited, 0, small, or near the current count (edges)
  function int rand_max(int p);
    int r;
    r = $urandom_range(99, 0);
    if (r < 15) return Unlimited;
    if (r < 22) return 0;
    if (r < 30) return Unlimited - 1;
    if (r < 60) return model.lines[p] + $urandom_range(3, 0);
    return $urandom_range(200, 1);
  endfunction

  function int rand_min(int p);
    int r;
    r = $urandom_range(99, 0);
    if (r < 25) return 0;
    if (r < 55) return model.lines[p] + $urandom_range(3, 0);
    if (r < 65) return Unlimited;
    return $urandom_range(300, 1);
  endfunction

  function int rand_quota();
    int r;
    r = $urandom_range(99, 0);
    if (r < 20) return 0;
    if (r < 40) return 1;
    if (r < 55) return NMSHR;
    if (r < 65) return (1 << (AXL_MSHR_IDX_W + 1)) - 1;
    return $urandom_range(NMSHR, 1);
  endfunction

  // Change the configuration of one random partition (any of the eight)
  function void rand_cfg_change();
    int p;
    p = $urandom_range(MaxParts - 1, 0);
    case ($urandom_range(
      3, 0
    ))
      0: model.max_lines[p] = rand_max(p);
      1: model.min_lines[p] = rand_min(p);
      2: model.hard[p] = 1'($urandom_range(1, 0));
      default: model.quota[p] = rand_quota();
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Compare every output with the model
  // ---------------------------------------------------------------------------------------------
  function void err(string what);
    errors++;
    if (errors <= 30) $display("ERROR: cycle %0d (%s): %s", cyc, section, what);
  endfunction

  function void compare();
    n_cmp++;
    if (state.win_start !== model.win_start) begin
      err($sformatf("win_start %0b, model %0b", state.win_start, model.win_start));
    end
    for (int p = 0; p < MaxParts; p++) begin
      if (state.hold[p] !== model.hold[p]) begin
        err($sformatf(
            "hold[%0d] %0b, model %0b (LINES %0d, MAX %0d, HARD %0b)",
            p,
            state.hold[p],
            model.hold[p],
            model.lines[p],
            model.max_lines[p],
            model.hard[p]
            ));
      end
      if (state.demote[p] !== model.demote[p]) begin
        err($sformatf(
            "demote[%0d] %0b, model %0b (LINES %0d, MAX %0d, HARD %0b)",
            p,
            state.demote[p],
            model.demote[p],
            model.lines[p],
            model.max_lines[p],
            model.hard[p]
            ));
      end
      if (state.boost[p] !== model.boost[p]) begin
        err($sformatf(
            "boost[%0d] %0b, model %0b (LINES %0d, MIN %0d, MAX %0d)",
            p,
            state.boost[p],
            model.boost[p],
            model.lines[p],
            model.min_lines[p],
            model.max_lines[p]
            ));
      end
      if (int'(state.mshr_quota[p]) != model.quota_o[p] || $isunknown(state.mshr_quota[p])) begin
        err($sformatf("mshr_quota[%0d] %0d, model %0d", p, state.mshr_quota[p], model.quota_o[p]));
      end
      if (int'(stat.charged[p]) != model.charged[p] || $isunknown(stat.charged[p])) begin
        err($sformatf("charged[%0d] %0d, model %0d", p, stat.charged[p], model.charged[p]));
      end
      if (int'(stat.win_lines[p]) != model.lines[p] || $isunknown(stat.win_lines[p])) begin
        err($sformatf("win_lines[%0d] %0d, model %0d", p, stat.win_lines[p], model.lines[p]));
      end
      if (stat.throttled[p] !== (model.hold[p] | model.demote[p])) begin
        err($sformatf(
            "throttled[%0d] %0b, model hold %0b demote %0b",
            p,
            stat.throttled[p],
            model.hold[p],
            model.demote[p]
            ));
      end
    end
  endfunction

  // One cycle: compare the outputs of this cycle, drive its inputs, take the clock edge
  task cycle();
    compare();
    drive_cfg();
    drive_charges();
    @(posedge clk);
    model.step();
    cyc++;
    @(negedge clk);
    model.restart = 1'b0;
  endtask

  // Restart the window with length len (the pulse of an accepted BW_WINDOW write)
  task restart_window(int len);
    model.win_len = len;
    model.restart = 1'b1;
    cycle();
  endtask

  task random_cycles(int n, int cfg_pct, int restart_pct);
    for (int i = 0; i < n; i++) begin
      rand_charges();
      if ($urandom_range(99, 0) < cfg_pct) rand_cfg_change();
      if ($urandom_range(999, 0) < restart_pct) begin
        model.win_len = $urandom_range(200, 64);
        model.restart = 1'b1;
      end
      cycle();
    end
  endtask

  // Run until the model's window counter is at value c (restart pulse aimed at it)
  task run_to_cnt(int c);
    int guard;
    guard = 0;
    while (model.cnt != c && guard < 70000) begin
      rand_charges();
      cycle();
      guard++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task phase_reset_state();
    section = "reset state";
    rd_pct = 30;
    wb_pct = 10;
    part_hot = -1;
    // two windows of the reset length, nothing configured: nothing held, demoted or boosted
    for (int i = 0; i < 2 * 4096 + 8; i++) begin
      rand_charges();
      cycle();
    end
    if (model.n_win_start < 2) err("fewer than two windows at the reset length");
  endtask

  task phase_rollover();
    section = "roll-over";
    restart_window(64);
    for (int k = 0; k < 40; k++) begin
      rd_pct = $urandom_range(60, 0);
      wb_pct = $urandom_range(30, 0);
      part_hot = ($urandom_range(1, 0) != 0) ? $urandom_range(NPART - 1, 0) : -1;
      random_cycles($urandom_range(400, 50), 8, 4);
    end
    // restarts aimed at the first and the last cycle of a window
    for (int k = 0; k < 6; k++) begin
      run_to_cnt(0);
      model.win_len = $urandom_range(100, 64);
      model.restart = 1'b1;
      cycle();
      run_to_cnt(model.win_len - 1);
      model.win_len = $urandom_range(100, 64);
      model.restart = 1'b1;
      cycle();
      random_cycles(150, 5, 0);
    end
  endtask

  // Every bank charges one partition with both kinds in the same cycle
  task phase_multi();
    int p;
    section = "multi-bank charges";
    restart_window(128);
    for (int k = 0; k < 200; k++) begin
      p = $urandom_range(NPART - 1, 0);
      for (int b = 0; b < NB; b++) begin
        model.chg_rd[b] = 1'b1;
        model.chg_rd_part[b] = p;
        model.chg_wb[b] = 1'b1;
        model.chg_wb_part[b] = ($urandom_range(3, 0) == 0) ? $urandom_range(NPART - 1, 0) : p;
      end
      if ($urandom_range(9, 0) == 0) rand_cfg_change();
      cycle();
      if ($urandom_range(3, 0) == 0) begin
        no_charges();
        cycle();
      end
    end
  endtask

  // MAX and MIN edges on one partition with exactly counted charges; hard and soft switched
  task phase_edges();
    int p;
    int m;
    section = "limit edges";
    for (int k = 0; k < 24; k++) begin
      p = $urandom_range(NPART - 1, 0);
      m = $urandom_range(20, 1);
      restart_window(1000);
      model.max_lines[p] = m;
      model.min_lines[p] = (k % 3 == 0) ? m + 5 : $urandom_range(m, 0);
      model.hard[p] = k[0];
      model.quota[p] = rand_quota();
      // one charge at a time up to and beyond MAX, with idle cycles between
      for (int i = 0; i < m + 4; i++) begin
        no_charges();
        model.chg_rd[$urandom_range(NB-1, 0)] = 1'b1;
        for (int b = 0; b < NB; b++) model.chg_rd_part[b] = p;
        cycle();
        no_charges();
        repeat ($urandom_range(4, 0)) cycle();
        if (i == m / 2 && k[1]) model.hard[p] = !model.hard[p];
      end
      // MAX 0 (acts as 1: over once a line is charged), then unlimited
      model.max_lines[p] = 0;
      repeat (6) cycle();
      model.max_lines[p] = Unlimited;
      repeat (6) cycle();
      // MAX lowered below the count and raised above it within the window
      model.max_lines[p] = model.lines[p] > 0 ? model.lines[p] - 1 : 0;
      repeat (5) cycle();
      model.max_lines[p] = model.lines[p] + 1;
      repeat (5) cycle();
    end
    // quota values of every kind on every partition
    for (int q = 0; q < (1 << (AXL_MSHR_IDX_W + 1)); q++) begin
      for (int p2 = 0; p2 < MaxParts; p2++) begin
        model.quota[p2] = (q + p2) % (1 << (AXL_MSHR_IDX_W + 1));
      end
      rand_charges();
      repeat (3) cycle();
    end
  endtask

  // The count saturates at 0xFFFF in the longest window: MAX 0xFFFF stays unlimited, 0xFFFE
  // is reached
  task phase_saturate();
    section = "saturation";
    restart_window(65535);
    for (int p = 0; p < MaxParts; p++) begin
      model.max_lines[p] = Unlimited;
      model.min_lines[p] = Unlimited;
      model.hard[p] = 1'b1;
    end
    while (model.lines[0] < 65535 && model.cnt < 65000) begin
      for (int b = 0; b < NB; b++) begin
        model.chg_rd[b] = 1'b1;
        model.chg_rd_part[b] = 0;
        model.chg_wb[b] = 1'b1;
        model.chg_wb_part[b] = 0;
      end
      cycle();
    end
    // saturated and unlimited; then MAX one below the saturated count: over
    rd_pct = 50;
    wb_pct = 50;
    part_hot = 0;
    random_cycles(100, 0, 0);
    model.max_lines[0] = Unlimited - 1;
    random_cycles(100, 0, 0);
    if (model.n_sat == 0) err("the line count never saturated");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    n_cmp = 0;
    cyc = 0;
    section = "reset";
    model = new(NPART, NB, NMSHR);
    drive_cfg();
    no_charges();
    drive_charges();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    phase_reset_state();
    phase_rollover();
    phase_multi();
    phase_edges();
    phase_saturate();
    // random limits, charges and restarts to close
    section = "random";
    rd_pct = 40;
    wb_pct = 20;
    part_hot = -1;
    restart_window(256);
    random_cycles(20000, 10, 2);
    if (model.n_hold == 0) err("no hold decision exercised");
    if (model.n_demote == 0) err("no demote decision exercised");
    if (model.n_boost == 0) err("no boost decision exercised");
    if (model.n_multi == 0) err("no cycle with several charges of one partition");
    if (model.n_restart == 0) err("no restart exercised");
    if (model.n_edge == 0) err("count equal to MAX never met");
    if (model.n_min_edge == 0) err("count equal to MIN never met");
    if (model.n_max0 == 0) err("MAX 0 never set");
    if (model.n_quota0 == 0) err("QUOTA 0 never set");
    $display("tb_axl_bw_reg (%s): %0d cycles compared, %0d windows, %0d restarts, %0d hold, %0d %s",
             Preset, n_cmp, model.n_win_start, model.n_restart, model.n_hold, model.n_demote,
             "demote decisions");
    if (errors == 0) $display("TEST PASSED tb_axl_bw_reg (%s)", Preset);
    else $display("TEST FAILED tb_axl_bw_reg (%s): %0d errors", Preset, errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED tb_axl_bw_reg (%s): watchdog in %s", Preset, section);
    $finish;
  end
endmodule
