// -----------------------------------------------------------------------------------------------
// axl_bw_reg -- per-partition bandwidth regulation: window counter, line counts, decisions.
// Function : counts the regulation window (an up-counter compared with its length, restarted
//            by a register write), sums the banks' line charges of each cycle per partition
//            (axl_bw_sum) into a saturating count of the current window, and derives per
//            partition: hold (over its maximum, hard limit: no new MSHR), demote (over its
//            maximum, soft limit), boost (under its minimum) and the MSHR quota; win_start
//            marks the first state of each window (Bandwidth regulation chapter).
// Latency  : charges of cycle t are registered at its end, in the count (win_lines) and in
//            stat_o.charged from cycle t+2, in state_o from cycle t+3; win_start in cycle w+3
//            when w is the first cycle of a window; a configuration value first seen in cycle
//            c shows in state_o in cycle c+1.
// Handshake: none: charges are never back-pressured, every output comes from a register.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_bw_reg
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // configuration from the register block (axl_regs_bw)
  input  axl_bw_cfg_t                          cfg_i,
  // charges of the banks, every cycle
  input  axl_bw_charge_t [Cfg.num_banks-1:0]   charge_i,
  // regulation state to the banks and the memory-side managers (registered)
  output axl_bw_state_t                        state_o,
  // status and counter events to the register block (registered)
  output axl_bw_stat_t                         stat_o
);

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned NParts = Cfg.num_parts;
  localparam int unsigned WinW = AXL_BW_WIN_W;
  localparam int unsigned LinesW = AXL_BW_LINES_W;
  localparam int unsigned ChgW = AXL_BW_CHG_W;
  localparam int unsigned QuotaW = AXL_BW_QUOTA_W;
  localparam logic [QuotaW-1:0] QuotaRst = QuotaW'(Cfg.num_mshr);

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bw_reg: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_quota, Cfg.num_mshr < (1 << QuotaW), "axl_bw_reg: quota field too narrow")

  // Window counter (control)
  logic [WinW-1:0]                         win_cnt_q;
  logic [WinW-1:0]                         win_cnt_d;
  logic                                    win_first;   // this cycle is a window's first
  // Stage 1: the charges and the window mark of the previous cycle
  axl_bw_charge_t [NB-1:0]                 charge_q;
  logic                                    first1_q;
  logic [AXL_MAX_PARTS-1:0][ChgW-1:0]      sum;
  // Stage 2: the line counts
  logic [AXL_MAX_PARTS-1:0][LinesW-1:0]    lines_q;
  logic [AXL_MAX_PARTS-1:0][LinesW-1:0]    lines_d;
  logic [AXL_MAX_PARTS-1:0][ChgW-1:0]      charged_q;
  logic                                    first2_q;
  // Stage 3: the state
  axl_bw_state_t                           state_q;
  axl_bw_state_t                           state_d;

  // ---------------------------------------------------------------------------------------------
  // Regulation window: cycles 0 to win_len-1; a restart makes the next cycle a first one
  // ---------------------------------------------------------------------------------------------
  assign win_first = (win_cnt_q == '0);

  always_comb begin : window_next
    if (cfg_i.restart || (win_cnt_q >= (cfg_i.win_len - 1'b1))) begin
      win_cnt_d = '0;
    end else begin
      win_cnt_d = win_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Charge sum and line counts (the first cycle of a window starts its count)
  // ---------------------------------------------------------------------------------------------
  axl_bw_sum #(
    .NumBanks(NB)
  ) u_sum (
    .charge_i(charge_q),
    .sum_o   (sum)
  );

  always_comb begin : lines_next
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      logic [LinesW:0] acc;
      acc = first1_q ? (LinesW + 1)'(sum[p]) : ((LinesW + 1)'(lines_q[p]) + (LinesW + 1)'(sum[p]));
      lines_d[p] = acc[LinesW] ? '1 : acc[LinesW-1:0];
      if (p >= int'(NParts)) begin
        lines_d[p] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decisions from the count and the configuration
  // ---------------------------------------------------------------------------------------------
  always_comb begin : decide
    state_d = '0;
    for (int p = 0; p < AXL_MAX_PARTS; p++) begin
      logic [LinesW-1:0] lim;
      logic              over;
      // MAX 0 acts as 1; AXL_BW_UNLIMITED is no limit
      lim  = (cfg_i.max_lines[p] == '0) ? LinesW'(1) : cfg_i.max_lines[p];
      over = (cfg_i.max_lines[p] != AXL_BW_UNLIMITED) && (lines_q[p] >= lim);
      state_d.mshr_quota[p] = QuotaRst;
      if (p < int'(NParts)) begin
        state_d.hold[p]       = over && cfg_i.hard[p];
        state_d.demote[p]     = over && !cfg_i.hard[p];
        state_d.boost[p]      = !over && (lines_q[p] < cfg_i.min_lines[p]);
        // a quota of 0 acts as 1: every partition can always allocate one MSHR a bank
        state_d.mshr_quota[p] = (cfg_i.quota[p] == '0) ? QuotaW'(1) : cfg_i.quota[p];
      end
    end
    state_d.win_start = first2_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      win_cnt_q <= '0;
      charge_q  <= '0;
      first1_q  <= 1'b0;
      first2_q  <= 1'b0;
      lines_q   <= '0;
      charged_q <= '0;
      state_q   <= '0;
      for (int p = 0; p < AXL_MAX_PARTS; p++) begin
        state_q.mshr_quota[p] <= QuotaRst;
      end
    end else begin
      win_cnt_q <= win_cnt_d;
      charge_q  <= charge_i;
      first1_q  <= win_first;
      first2_q  <= first1_q;
      lines_q   <= lines_d;
      charged_q <= sum;
      state_q   <= state_d;
    end
  end

  assign state_o          = state_q;
  assign stat_o.charged   = charged_q;
  assign stat_o.win_lines = lines_q;
  assign stat_o.throttled = state_q.hold | state_q.demote;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_win_len_legal, cfg_i.win_len >= WinW'(AXL_BW_WIN_MIN), clk_i, rst_ni)
  `AXL_ASSERT(a_win_cnt_range, win_cnt_q < cfg_i.win_len || $changed(cfg_i.win_len), clk_i, rst_ni)
  // A window ends only at its length or by a restart; win_start follows its first cycle by 3
  `AXL_ASSERT(a_win_wrap,
              (win_cnt_d == '0) |-> cfg_i.restart || (win_cnt_q >= (cfg_i.win_len - 1'b1)), clk_i,
              rst_ni)
  `AXL_ASSERT(a_win_start_first, win_first && !cfg_i.restart |=> ##1 first2_q, clk_i, rst_ni)
  `AXL_ASSERT(a_hold_demote_apart, (state_q.hold & state_q.demote) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_boost_not_over, (state_q.boost & (state_q.hold | state_q.demote)) == '0, clk_i,
              rst_ni)
  for (genvar p = 0; p < AXL_MAX_PARTS; p++) begin : gen_part_chk
    // the count only grows within a window (saturating, never wrapping)
    `AXL_ASSERT(a_lines_grow, !first1_q |-> lines_d[p] >= lines_q[p], clk_i, rst_ni)
    `AXL_ASSERT(a_quota_nonzero, state_q.mshr_quota[p] != '0, clk_i, rst_ni)
    if (p >= NParts) begin : gen_unused
      `AXL_ASSERT(a_unused_quiet,
                  !state_q.hold[p] && !state_q.demote[p] && !state_q.boost[p] && (lines_q[p] == '0),
                  clk_i, rst_ni)
    end
  end
  for (genvar b = 0; b < NB; b++) begin : gen_bank_chk
    // partition IDs at or above the configured count fold to partition 0 at the ports
    `AXL_ASSERT(a_charge_part_legal,
                (!charge_i[b].rd || (int'(charge_i[b].rd_part) < int'(NParts)))
                && (!charge_i[b].wb || (int'(charge_i[b].wb_part) < int'(NParts))),
                clk_i, rst_ni)
    `AXL_ASSERT_KNOWN(a_charge_known, {charge_i[b].rd, charge_i[b].wb}, clk_i, rst_ni)
  end

endmodule
