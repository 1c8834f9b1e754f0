// -----------------------------------------------------------------------------------------------
// axl_regs_bw -- bandwidth regulation registers of the register block (core clock domain).
// Function : the group 0x300 to 0x3FF (Registers chapter): BW_WINDOW (window length, a write
//            restarts the window; below 64 refused), BW_STATUS and BW_WIN_COUNT (read only),
//            BW_LIMITi (maximum and minimum lines per window), BW_PART_CFGi (hard limit, MSHR
//            quota), BW_THROTTLEDi and BW_CHARGEDi (per-partition counters, any write clears,
//            events of that cycle still count), BW_WIN_LINESi (read only). Drives the
//            configuration of the regulation unit (axl_bw_cfg_t) from these registers.
// Latency  : a write takes effect at the next edge (the restart pulse is the cycle after the
//            write); rdata_o and refuse_o are combinational from the word, the write data and
//            the registers.
// Handshake: none; wr_en_i is a one-cycle strobe of an accepted write to the group.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_bw
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned GrpWordW = 6  // words within the group (0x300 to 0x3FC)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // access: word within the group, write data and strobes, write strobe, refusal, read data
  input  logic [GrpWordW-1:0]       word_i,
  input  logic [AXL_APB_DATA_W-1:0] wdata_i,
  input  logic [AXL_APB_STRB_W-1:0] strb_i,
  input  logic                      wr_en_i,
  output logic                      refuse_o,
  output logic [AXL_APB_DATA_W-1:0] rdata_o,
  // regulation unit: configuration out, state and status in
  output axl_bw_cfg_t               bw_cfg_o,
  input  axl_bw_state_t             bw_state_i,
  input  axl_bw_stat_t              bw_stat_i
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned StrbW = AXL_APB_STRB_W;
  localparam int unsigned NParts = AXL_MAX_PARTS;
  localparam int unsigned PartW = $clog2(AXL_MAX_PARTS);
  localparam int unsigned LinesW = AXL_BW_LINES_W;
  localparam int unsigned QuotaW = AXL_BW_QUOTA_W;
  localparam int unsigned CntW = 32;  // counters
  // Words of the group (offset - 0x300) / 4, and the fields
  localparam logic [GrpWordW-1:0] WWindow = GrpWordW'(6'h00);  // 0x300
  localparam logic [GrpWordW-1:0] WStatus = GrpWordW'(6'h01);  // 0x304
  localparam logic [GrpWordW-1:0] WWinCount = GrpWordW'(6'h02);  // 0x308
  localparam logic [GrpWordW-3-1:0] WLimit = 3'd2;  // 0x340 + 4i: word {2, i}
  localparam logic [GrpWordW-3-1:0] WPartCfg = 3'd3;  // 0x360 + 4i
  localparam logic [GrpWordW-3-1:0] WThrottled = 3'd4;  // 0x380 + 4i
  localparam logic [GrpWordW-3-1:0] WCharged = 3'd5;  // 0x3A0 + 4i
  localparam logic [GrpWordW-3-1:0] WWinLines = 3'd6;  // 0x3C0 + 4i
  localparam int unsigned MinLsb = 16;  // BW_LIMIT MIN [31:16]
  localparam int unsigned QuotaLsb = 8;  // BW_PART_CFG QUOTA [12:8]
  localparam int unsigned HoldLsb = 0;  // BW_STATUS HOLD [7:0]
  localparam int unsigned DemoteLsb = 8;  // DEMOTE [15:8]
  localparam int unsigned BoostLsb = 16;  // BOOST [23:16]
  // Reset values: regulation off, every limit unlimited
  localparam logic [AXL_BW_WIN_W-1:0] WinRst = AXL_BW_WIN_W'(AXL_BW_WIN_RST);
  localparam logic [QuotaW-1:0] QuotaRst = QuotaW'(Cfg.num_mshr);

  `AXL_ELAB_CHECK(g_chk_mshr, Cfg.num_mshr < (1 << QuotaW), "axl_regs_bw: quota field too narrow")
  `AXL_ELAB_CHECK(g_chk_parts, PartW == 3, "axl_regs_bw: the map has eight registers a kind")

  logic [AXL_BW_WIN_W-1:0]         win_len_q;
  logic                            restart_q;
  logic [NParts-1:0][LinesW-1:0]   max_q;
  logic [NParts-1:0][LinesW-1:0]   min_q;
  logic [NParts-1:0]               hard_q;
  logic [NParts-1:0][QuotaW-1:0]   quota_q;
  logic [NParts-1:0][CntW-1:0]     throttled_q;
  logic [NParts-1:0][CntW-1:0]     charged_q;
  logic [CntW-1:0]                 win_count_q;
  logic [DataW-1:0]                wmask;   // byte strobes as a bit mask
  logic [DataW-1:0]                old;     // the selected register's read value
  logic [DataW-1:0]                merged;  // that value with the write applied
  logic [2:0]                      kind;    // upper word bits: the register kind
  logic [PartW-1:0]                part;    // lower word bits: the partition
  logic                            wr_window;
  logic [NParts-1:0]               wr_limit;
  logic [NParts-1:0]               wr_cfg;
  logic [NParts-1:0]               wr_throttled;
  logic [NParts-1:0]               wr_charged;

  assign kind = word_i[GrpWordW-1:PartW];
  assign part = word_i[PartW-1:0];

  always_comb begin : strobe_mask
    for (int i = 0; i < StrbW; i++) begin
      wmask[8*i+:8] = {8{strb_i[i]}};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data (unmapped words of the group are refused by the decode, they read 0 here)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_data
    old = '0;
    if (word_i == WWindow) begin
      old = DataW'(win_len_q);
    end else if (word_i == WStatus) begin
      old[HoldLsb+:NParts]   = bw_state_i.hold;
      old[DemoteLsb+:NParts] = bw_state_i.demote;
      old[BoostLsb+:NParts]  = bw_state_i.boost;
    end else if (word_i == WWinCount) begin
      old = win_count_q;
    end else begin
      unique case (kind)
        WLimit:     old = {min_q[part], max_q[part]};
        WPartCfg:   old = DataW'({quota_q[part], 7'b0, hard_q[part]});
        WThrottled: old = throttled_q[part];
        WCharged:   old = charged_q[part];
        WWinLines:  old = DataW'(bw_stat_i.win_lines[part]);
        default:    old = '0;
      endcase
    end
  end

  assign merged   = (old & ~wmask) | (wdata_i & wmask);
  assign rdata_o  = old;
  assign refuse_o = (word_i == WWindow)
                 && (merged[AXL_BW_WIN_W-1:0] < AXL_BW_WIN_W'(AXL_BW_WIN_MIN));

  // ---------------------------------------------------------------------------------------------
  // Write selects
  // ---------------------------------------------------------------------------------------------
  assign wr_window = wr_en_i && (word_i == WWindow) && !refuse_o;

  always_comb begin : write_selects
    for (int p = 0; p < int'(NParts); p++) begin
      wr_limit[p]     = wr_en_i && (kind == WLimit) && (part == PartW'(p));
      wr_cfg[p]       = wr_en_i && (kind == WPartCfg) && (part == PartW'(p));
      wr_throttled[p] = wr_en_i && (kind == WThrottled) && (part == PartW'(p));
      wr_charged[p]   = wr_en_i && (kind == WCharged) && (part == PartW'(p));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : cfg_regs
    if (!rst_ni) begin
      win_len_q <= WinRst;
      restart_q <= 1'b0;
      max_q     <= {NParts{AXL_BW_UNLIMITED}};
      min_q     <= '0;
      hard_q    <= '0;
      quota_q   <= {NParts{QuotaRst}};
    end else begin
      restart_q <= wr_window;
      if (wr_window) begin
        win_len_q <= merged[AXL_BW_WIN_W-1:0];
      end
      for (int p = 0; p < int'(NParts); p++) begin
        if (wr_limit[p]) begin
          max_q[p] <= merged[LinesW-1:0];
          min_q[p] <= merged[MinLsb+:LinesW];
        end
        if (wr_cfg[p]) begin
          hard_q[p]  <= merged[0];
          quota_q[p] <= merged[QuotaLsb+:QuotaW];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters: any write sets a counter to the events of that cycle
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_regs
    if (!rst_ni) begin
      throttled_q <= '0;
      charged_q   <= '0;
      win_count_q <= '0;
    end else begin
      for (int p = 0; p < int'(NParts); p++) begin
        throttled_q[p] <= (wr_throttled[p] ? '0 : throttled_q[p])
                        + CntW'(bw_stat_i.throttled[p]);
        charged_q[p]   <= (wr_charged[p] ? '0 : charged_q[p]) + CntW'(bw_stat_i.charged[p]);
      end
      win_count_q <= win_count_q + CntW'(bw_state_i.win_start);
    end
  end

  always_comb begin : cfg_out
    bw_cfg_o.win_len   = win_len_q;
    bw_cfg_o.restart   = restart_q;
    bw_cfg_o.max_lines = max_q;
    bw_cfg_o.min_lines = min_q;
    bw_cfg_o.hard      = hard_q;
    bw_cfg_o.quota     = quota_q;
  end

  // Fields of the state the registers do not show (the quotas are the registers' own).
  logic unused_state;
  assign unused_state = ^bw_state_i.mshr_quota;

  `AXL_ASSERT(a_win_len_legal, win_len_q >= AXL_BW_WIN_W'(AXL_BW_WIN_MIN), clk_i, rst_ni)
  `AXL_ASSERT(a_restart_pulse, restart_q |=> !restart_q || $past(wr_window), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_wr_known, wr_en_i, clk_i, rst_ni)
  // the window counter advances by the window starts only; a counter not written only grows by
  // its events of the cycle
  `AXL_ASSERT(a_win_count_step, win_count_q == $past(win_count_q) + CntW'($past
              (bw_state_i.win_start)), clk_i, rst_ni)
  for (genvar p = 0; p < NParts; p++) begin : gen_cnt_chk
    `AXL_ASSERT(a_charged_step,
                !$past(
                  wr_charged[p]
                ) |-> charged_q[p] == $past(
                  charged_q[p]
                ) + CntW'($past(
                  bw_stat_i.charged[p]
                )),
                clk_i, rst_ni)
    `AXL_ASSERT(a_throttled_step,
                !$past(
                  wr_throttled[p]
                ) |-> throttled_q[p] == $past(
                  throttled_q[p]
                ) + CntW'($past(
                  bw_stat_i.throttled[p]
                )),
                clk_i, rst_ni)
  end
  `AXL_ASSERT_ONEHOT0(a_one_write, {wr_window, wr_limit, wr_cfg, wr_throttled, wr_charged}, clk_i,
                      rst_ni)

endmodule
