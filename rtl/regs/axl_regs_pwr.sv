// -----------------------------------------------------------------------------------------------
// axl_regs_pwr -- way power registers of the register block (core clock domain).
// Function : the group 0x400 to 0x4FF (Registers chapter): PWR_CTRL (idle clock gating off),
//            WAY_PWR (requested state per way; refused for a reserved code or a scratchpad way
//            asked for anything but ON), WAY_STATE, WAY_BUSY and PWR_STATUS (read only),
//            PWR_CNT_SEL with the selected way's ON, RET and OFF cycle counters, WAKE_COUNT,
//            CG_GATED_CYCLESb (counters: any write clears, events of that cycle still count)
//            and IDLE_LIMITw. Drives the power controller's configuration (axl_pwr_cfg_t).
// Latency  : a write reaches pwr_cfg_o at the next edge (write pulses one cycle); rdata_o,
//            unmapped_o and refuse_o are combinational from the word, the write data and the
//            registers.
// Handshake: none; wr_en_i is a one-cycle strobe of an accepted write to the group.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_regs_pwr
  import axl_pkg::*;
  import axl_pwr_pkg::*;
#(
  parameter axl_cfg_t     Cfg      = AXL_CFG_GATEWAY,
  localparam int unsigned GrpWordW = 6  // words within the group (0x400 to 0x4FC)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // access: word within the group, write data and strobes, write strobe, refusal, read data
  input  logic [GrpWordW-1:0]       word_i,
  input  logic [AXL_APB_DATA_W-1:0] wdata_i,
  input  logic [AXL_APB_STRB_W-1:0] strb_i,
  input  logic                      wr_en_i,
  output logic                      unmapped_o,  // no register at the word
  output logic                      refuse_o,    // a write of the word is refused
  output logic [AXL_APB_DATA_W-1:0] rdata_o,
  // scratchpad split state (protection of the window's ways)
  input  axl_sp_status_t            sp_i,
  // power controller: configuration out, status in; banks: gated cycles
  output axl_pwr_cfg_t              pwr_cfg_o,
  input  axl_pwr_status_t           pwr_i,
  input  logic [AXL_MAX_BANKS-1:0]  cg_gated_i
);

  localparam int unsigned DataW = AXL_APB_DATA_W;
  localparam int unsigned StrbW = AXL_APB_STRB_W;
  localparam int unsigned NW = Cfg.num_ways;
  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned CntW = AXL_PWR_CNT_W;
  localparam int unsigned IdleW = AXL_PWR_IDLE_W;
  localparam int unsigned SelW = axl_w(NW);  // PWR_CNT_SEL.WAY bits in use
  localparam int unsigned NStates = 3;  // ON, RET, OFF
  // Words of the group (offset - 0x400) / 4
  localparam logic [GrpWordW-1:0] WCtrl = GrpWordW'(6'h00);  // 0x400
  localparam logic [GrpWordW-1:0] WWayPwr = GrpWordW'(6'h01);  // 0x404
  localparam logic [GrpWordW-1:0] WWayState = GrpWordW'(6'h02);  // 0x408
  localparam logic [GrpWordW-1:0] WWayBusy = GrpWordW'(6'h03);  // 0x40C
  localparam logic [GrpWordW-1:0] WStatus = GrpWordW'(6'h04);  // 0x410
  localparam logic [GrpWordW-1:0] WCntSel = GrpWordW'(6'h05);  // 0x414
  localparam logic [GrpWordW-1:0] WOnCyc = GrpWordW'(6'h06);  // 0x418
  localparam logic [GrpWordW-1:0] WRetCyc = GrpWordW'(6'h07);  // 0x41C
  localparam logic [GrpWordW-1:0] WOffCyc = GrpWordW'(6'h08);  // 0x420
  localparam logic [GrpWordW-1:0] WWake = GrpWordW'(6'h09);  // 0x424
  localparam logic [GrpWordW-2-1:0] WGated = 4'h3;  // 0x430 + 4b: word {3, b}
  localparam logic [GrpWordW-4-1:0] WIdle = 2'h2;  // 0x480 + 4w: word {2, w}
  // Field positions
  localparam int unsigned CtrlCgDis = 0;
  localparam int unsigned BusyWakeLsb = 16;  // WAY_BUSY WAKE [31:16]
  localparam int unsigned StSettled = 0;  // PWR_STATUS
  localparam int unsigned StWalk = 1;
  localparam int unsigned StWalkWayLsb = 8;
  localparam int unsigned StWalkOff = 12;

  `AXL_ELAB_CHECK(g_chk_ways, (NW >= 2) && (NW <= 16), "axl_regs_pwr: the map has 16 ways")
  `AXL_ELAB_CHECK(g_chk_banks, (NB >= 1) && (NB <= 4), "axl_regs_pwr: the map has four banks")

  logic                             cg_dis_q;
  logic [SelW-1:0]                  cnt_sel_q;
  logic [NW-1:0][IdleW-1:0]         idle_q;
  logic                             req_we_q;
  axl_way_pwr_e [NW-1:0]            req_q;       // the accepted WAY_PWR fields
  logic [NW-1:0]                    idle_we_q;
  logic [NW-1:0][NStates-1:0][CntW-1:0] st_cnt_q;
  logic [CntW-1:0]                  wake_cnt_q;
  logic [NB-1:0][CntW-1:0]          gated_q;
  logic [DataW-1:0]                 wmask;
  logic [DataW-1:0]                 old;
  logic [DataW-1:0]                 merged;
  logic [3:0]                       idx;         // lower word bits: bank or way
  logic                             in_gated;
  logic                             in_idle;
  logic [NW-1:0]                    protect;     // scratchpad ways: stay ON
  logic [AXL_WAY_CNT_W-1:0]         prot_cnt;
  logic                             req_bad;     // WAY_PWR write refused
  logic [NStates-1:0]               wr_st_cnt;
  logic                             wr_wake;
  logic [NB-1:0]                    wr_gated;
  logic [NW-1:0]                    wr_idle;
  logic                             wr_req;

  assign idx      = word_i[3:0];
  assign in_gated = (word_i[GrpWordW-1:2] == WGated);
  assign in_idle  = (word_i[GrpWordW-1:4] == WIdle);

  always_comb begin : strobe_mask
    for (int i = 0; i < StrbW; i++) begin
      wmask[8*i+:8] = {8{strb_i[i]}};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_data
    old = '0;
    unique case (1'b1)
      (word_i == WCtrl): old[CtrlCgDis] = cg_dis_q;
      (word_i == WWayPwr): begin
        for (int w = 0; w < int'(NW); w++) begin
          old[2*w+:2] = pwr_i.req[w];
        end
      end
      (word_i == WWayState): begin
        for (int w = 0; w < int'(NW); w++) begin
          old[2*w+:2] = pwr_i.state[w];
        end
      end
      (word_i == WWayBusy): begin
        old[NW-1:0]             = pwr_i.busy[NW-1:0];
        old[BusyWakeLsb+:NW]    = pwr_i.wake[NW-1:0];
      end
      (word_i == WStatus): begin
        old[StSettled]                     = pwr_i.settled;
        old[StWalk]                        = pwr_i.walk;
        old[StWalkWayLsb+:AXL_WAY_IDX_W]   = pwr_i.walk_way;
        old[StWalkOff]                     = pwr_i.walk_off;
      end
      (word_i == WCntSel): old[SelW-1:0] = cnt_sel_q;
      (word_i == WOnCyc):  old = st_cnt_q[cnt_sel_q][0];
      (word_i == WRetCyc): old = st_cnt_q[cnt_sel_q][1];
      (word_i == WOffCyc): old = st_cnt_q[cnt_sel_q][2];
      (word_i == WWake):   old = wake_cnt_q;
      in_gated: begin
        if (int'(idx[1:0]) < int'(NB)) begin
          old = gated_q[idx[1:0]];
        end
      end
      in_idle: begin
        if (int'(idx) < int'(NW)) begin
          old = DataW'(idle_q[idx]);
        end
      end
      default: old = '0;
    endcase
  end

  assign merged  = (old & ~wmask) | (wdata_i & wmask);
  assign rdata_o = old;

  // ---------------------------------------------------------------------------------------------
  // Map and refusals
  // ---------------------------------------------------------------------------------------------
  assign unmapped_o = !((word_i <= WWake) || in_gated || in_idle);

  // Protected: the open window and the ways a running split change moves.
  assign prot_cnt = (sp_i.busy && (sp_i.req_ways > sp_i.cur_ways)) ? sp_i.req_ways : sp_i.cur_ways;

  always_comb begin : way_pwr_check
    req_bad = 1'b0;
    for (int w = 0; w < int'(NW); w++) begin
      protect[w] = (w + int'(prot_cnt)) >= int'(NW);
      if ((merged[2*w+:2] == 2'(AXL_WAY_RSVD)) ||
          (protect[w] && (merged[2*w+:2] != 2'(AXL_WAY_ON)))) begin
        req_bad = 1'b1;
      end
    end
  end

  // Read-only words refuse writes; WAY_PWR its rules.
  assign refuse_o = (word_i inside {WWayState, WWayBusy, WStatus}) ||
                    ((word_i == WWayPwr) && req_bad);

  // ---------------------------------------------------------------------------------------------
  // Write selects
  // ---------------------------------------------------------------------------------------------
  assign wr_req       = wr_en_i && (word_i == WWayPwr);
  assign wr_st_cnt[0] = wr_en_i && (word_i == WOnCyc);
  assign wr_st_cnt[1] = wr_en_i && (word_i == WRetCyc);
  assign wr_st_cnt[2] = wr_en_i && (word_i == WOffCyc);
  assign wr_wake      = wr_en_i && (word_i == WWake);

  always_comb begin : write_selects
    for (int b = 0; b < int'(NB); b++) begin
      wr_gated[b] = wr_en_i && in_gated && (idx[1:0] == 2'(b));
    end
    for (int w = 0; w < int'(NW); w++) begin
      wr_idle[w] = wr_en_i && in_idle && (idx == 4'(w));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : cfg_regs
    if (!rst_ni) begin
      cg_dis_q  <= 1'b0;
      cnt_sel_q <= '0;
      idle_q    <= '0;
      req_we_q  <= 1'b0;
      req_q     <= '0;
      idle_we_q <= '0;
    end else begin
      req_we_q  <= wr_req;
      idle_we_q <= wr_idle;
      if (wr_en_i && (word_i == WCtrl)) begin
        cg_dis_q <= merged[CtrlCgDis];
      end
      if (wr_en_i && (word_i == WCntSel)) begin
        cnt_sel_q <= merged[SelW-1:0];
      end
      if (wr_req) begin
        for (int w = 0; w < int'(NW); w++) begin
          req_q[w] <= axl_way_pwr_e'(merged[2*w+:2]);
        end
      end
      for (int w = 0; w < int'(NW); w++) begin
        if (wr_idle[w]) begin
          idle_q[w] <= merged[IdleW-1:0];
        end
      end
    end
  end

  always_comb begin : cfg_out
    pwr_cfg_o        = '0;
    pwr_cfg_o.req_we = req_we_q;
    pwr_cfg_o.cg_dis = cg_dis_q;
    for (int w = 0; w < int'(NW); w++) begin
      pwr_cfg_o.req[w]        = req_q[w];
      pwr_cfg_o.idle_we[w]    = idle_we_q[w];
      pwr_cfg_o.idle_limit[w] = idle_q[w];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters: any write sets a counter to the events of that cycle
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_regs
    if (!rst_ni) begin
      st_cnt_q   <= '0;
      wake_cnt_q <= '0;
      gated_q    <= '0;
    end else begin
      for (int w = 0; w < int'(NW); w++) begin
        for (int s = 0; s < int'(NStates); s++) begin
          st_cnt_q[w][s] <= ((wr_st_cnt[s] && (cnt_sel_q == SelW'(w))) ? '0 : st_cnt_q[w][s])
                          + CntW'(pwr_i.state[w] == axl_way_pwr_e'(s));
        end
      end
      wake_cnt_q <= (wr_wake ? '0 : wake_cnt_q) + CntW'($countones(pwr_i.wake_up));
      for (int b = 0; b < int'(NB); b++) begin
        gated_q[b] <= (wr_gated[b] ? '0 : gated_q[b]) + CntW'(cg_gated_i[b]);
      end
    end
  end

  // Status fields the group does not show.
  logic unused_status;
  assign unused_status = ^{pwr_i, cg_gated_i, sp_i};

  `AXL_ASSERT_KNOWN(a_wr_known, wr_en_i, clk_i, rst_ni)
  `AXL_ASSERT(a_wr_not_refused, wr_en_i |-> !refuse_o && !unmapped_o, clk_i, rst_ni)
  for (genvar w = 0; w < int'(NW); w++) begin : g_chk
    `AXL_ASSERT(a_req_legal, req_we_q |-> (req_q[w] != AXL_WAY_RSVD), clk_i, rst_ni)
  end
  `AXL_ASSERT_ONEHOT0(a_one_write, {wr_req, wr_st_cnt, wr_wake, wr_gated, wr_idle}, clk_i, rst_ni)

endmodule
