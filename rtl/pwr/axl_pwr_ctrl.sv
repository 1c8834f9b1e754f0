// -----------------------------------------------------------------------------------------------
// axl_pwr_ctrl -- way power controller: per way ON, RET or OFF, reached by hardware sequences.
// Function : one sequencer per way (axl_pwr_way) with its requested state, idle timer and the
//            SoC request and acknowledge pairs (acknowledges through axl_sync); one power walk
//            at a time through the maintenance engine (lowest way first); the access gate,
//            allocation off and RAM power inputs per way toward every bank, the wake event, the
//            window protection of the scratchpad ways, the status and the PWR_DONE pulse.
// Latency  : every output is a register except sp_ok_ways_o (combinational from registers
//            and this cycle's REQ writes, for the register block's SP_WAYS check).
// Handshake: pwr_cmd valid/ready (valid and payload from registers, held until ready),
//            pwr_done a pulse per accepted walk; SoC pairs four-phase (Integration chapter).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_pwr_ctrl
  import axl_pkg::*;
  import axl_pwr_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  // derived
  localparam int unsigned NB = Cfg.num_banks,
  localparam int unsigned NW = Cfg.num_ways
) (
  input  logic clk_i,
  input  logic rst_ni,
  // register block
  input  axl_pwr_cfg_t                  pwr_cfg_i,
  output axl_pwr_status_t               pwr_status_o,
  output logic [AXL_MAX_WAYS-1:0]       sp_ok_ways_o,  // settled ON at the end of this cycle
  // partition control: the scratchpad window (SP_STATUS) and a split change requested
  input  axl_sp_status_t                sp_status_i,
  input  logic                          sp_req_i,
  // maintenance engine: power walks
  output logic                          pwr_cmd_valid_o,
  output axl_mnt_cmd_t                  pwr_cmd_o,
  input  logic                          pwr_cmd_ready_i,
  input  logic                          pwr_done_i,
  // banks
  output logic [NW-1:0]                 way_on_o,      // access gate per way
  output logic [NW-1:0]                 alloc_off_o,   // folded into the allocation masks
  output logic [NW-1:0]                 ram_ret_o,     // data RAM retention inputs
  output logic [NW-1:0]                 ram_pd_o,      // data RAM power-down inputs
  output logic                          wake_o,        // wake event (pulse)
  output logic                          cg_dis_o,      // idle clock gating off
  input  logic [NB-1:0][NW-1:0]         busy_i,        // accesses in flight per way
  input  logic [NB-1:0][NW-1:0]         wake_req_i,    // wake requests per way
  // SoC power interface
  output logic [NW-1:0]                 pwr_ret_req_o,
  input  logic [NW-1:0]                 pwr_ret_ack_i,
  output logic [NW-1:0]                 pwr_off_req_o,
  input  logic [NW-1:0]                 pwr_off_ack_i
);

  `AXL_ELAB_CHECK(g_chk_ways, (NW >= 2) && (NW <= AXL_MAX_WAYS),
                  "axl_pwr_ctrl: way count out of range")

  localparam int unsigned WayW = AXL_WAY_IDX_W;

  logic [NW-1:0]          busy_any;
  logic [NW-1:0]          wake_any;
  logic [NW-1:0]          ret_ack;
  logic [NW-1:0]          off_ack;
  logic [NW-1:0]          protect;       // scratchpad ways: stay ON
  logic [AXL_WAY_CNT_W-1:0] prot_cnt;
  logic                   idle_hold;
  logic [NW-1:0]          walk_req;
  logic [NW-1:0]          walk_off;
  logic [NW-1:0]          walk_done;
  logic [NW-1:0]          wake_evt;
  logic [NW-1:0]          wake_up;
  logic [NW-1:0]          busy;
  logic [NW-1:0]          wake_pend;
  axl_way_pwr_e [NW-1:0]  req;
  axl_way_pwr_e [NW-1:0]  req_next;
  axl_way_pwr_e [NW-1:0]  state;
  logic [WayW-1:0]        pick_way;
  logic                   pick_any;
  logic                   walk_q;        // a walk is offered or runs
  logic                   walk_off_q;
  logic [WayW-1:0]        walk_way_q;
  logic                   cmd_valid_q;
  logic                   settled;
  logic                   settled_q;
  logic                   req_we_q;
  logic                   done_q;
  logic                   wake_q;
  logic                   cg_dis_q;

  // ---------------------------------------------------------------------------------------------
  // Inputs from the banks and the SoC
  // ---------------------------------------------------------------------------------------------
  always_comb begin : bank_or
    busy_any = '0;
    wake_any = '0;
    for (int b = 0; b < int'(NB); b++) begin
      busy_any = busy_any | busy_i[b];
      wake_any = wake_any | wake_req_i[b];
    end
  end

  for (genvar w = 0; w < int'(NW); w++) begin : g_sync
    axl_sync #(
      .Stages  (2),
      .ResetVal(1'b0)
    ) u_ret_ack (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pwr_ret_ack_i[w]),
      .q_o   (ret_ack[w])
    );

    axl_sync #(
      .Stages  (2),
      .ResetVal(1'b0)
    ) u_off_ack (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pwr_off_ack_i[w]),
      .q_o   (off_ack[w])
    );
  end

  // The open window and the ways a growing split change adds stay ON (the register block
  // refuses the requests that would not, with the same count); the idle timers wait while a
  // split change is requested or runs.
  assign prot_cnt = (sp_status_i.busy && (sp_status_i.req_ways > sp_status_i.cur_ways)) ?
                    sp_status_i.req_ways : sp_status_i.cur_ways;

  always_comb begin : protection
    for (int w = 0; w < int'(NW); w++) begin
      protect[w] = (w + int'(prot_cnt)) >= int'(NW);
    end
  end
  assign idle_hold = sp_status_i.busy || sp_req_i;

  // The split's completion pulse is the register block's (IRQ_STATUS.MAINT).
  logic unused_sp;
  assign unused_sp = sp_status_i.done;

  // ---------------------------------------------------------------------------------------------
  // Sequencers
  // ---------------------------------------------------------------------------------------------
  for (genvar w = 0; w < int'(NW); w++) begin : g_way
    axl_pwr_way u_way (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_we_i    (pwr_cfg_i.req_we),
      .req_i       (pwr_cfg_i.req[w]),
      .idle_we_i   (pwr_cfg_i.idle_we[w]),
      .idle_limit_i(pwr_cfg_i.idle_limit[w]),
      .idle_hold_i (idle_hold || protect[w]),
      .busy_i      (busy_any[w]),
      .wake_req_i  (wake_any[w]),
      .ret_req_o   (pwr_ret_req_o[w]),
      .ret_ack_i   (ret_ack[w]),
      .off_req_o   (pwr_off_req_o[w]),
      .off_ack_i   (off_ack[w]),
      .walk_req_o  (walk_req[w]),
      .walk_off_o  (walk_off[w]),
      .walk_done_i (walk_done[w]),
      .way_on_o    (way_on_o[w]),
      .alloc_off_o (alloc_off_o[w]),
      .wake_evt_o  (wake_evt[w]),
      .req_o       (req[w]),
      .req_next_o  (req_next[w]),
      .state_o     (state[w]),
      .busy_o      (busy[w]),
      .wake_pend_o (wake_pend[w]),
      .wake_up_o   (wake_up[w])
    );
  end

  assign ram_ret_o = pwr_ret_req_o;
  assign ram_pd_o  = pwr_off_req_o;

  // ---------------------------------------------------------------------------------------------
  // Power walks: one at a time, lowest way first
  // ---------------------------------------------------------------------------------------------
  axl_prio_enc #(
    .N(NW)
  ) u_pick (
    .req_i  (walk_req),
    .idx_o  (pick_way[axl_w(NW)-1:0]),
    .valid_o(pick_any)
  );
  if (WayW > axl_w(NW)) begin : g_pick_pad
    assign pick_way[WayW-1:axl_w(NW)] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : walk_regs
    if (!rst_ni) begin
      walk_q      <= 1'b0;
      walk_off_q  <= 1'b0;
      walk_way_q  <= '0;
      cmd_valid_q <= 1'b0;
    end else if (!walk_q) begin
      if (pick_any) begin
        walk_q      <= 1'b1;
        walk_off_q  <= walk_off[pick_way[axl_w(NW)-1:0]];
        walk_way_q  <= pick_way;
        cmd_valid_q <= 1'b1;
      end
    end else begin
      if (cmd_valid_q && pwr_cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (pwr_done_i) begin
        walk_q     <= 1'b0;
        walk_off_q <= 1'b0;
        walk_way_q <= '0;
      end
    end
  end

  always_comb begin : walk_cmd
    pwr_cmd_o       = '0;
    pwr_cmd_o.kind  = walk_off_q ? AXL_MNT_CLEAN_INV : AXL_MNT_INVAL;
    pwr_cmd_o.scope = AXL_MNT_SCOPE_WAY;
    pwr_cmd_o.way   = walk_way_q;
    walk_done       = '0;
    walk_done[walk_way_q[axl_w(NW)-1:0]] = walk_q && pwr_done_i;
  end
  assign pwr_cmd_valid_o = cmd_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Status, wake event, PWR_DONE
  // ---------------------------------------------------------------------------------------------
  assign settled = (busy == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : status_regs
    if (!rst_ni) begin
      settled_q <= 1'b1;
      req_we_q  <= 1'b0;
      done_q    <= 1'b0;
      wake_q    <= 1'b0;
      cg_dis_q  <= 1'b0;
    end else begin
      settled_q <= settled;
      req_we_q  <= pwr_cfg_i.req_we;
      done_q    <= settled && (!settled_q || req_we_q);
      wake_q    <= |wake_evt;
      cg_dis_q  <= pwr_cfg_i.cg_dis;
    end
  end

  assign wake_o   = wake_q;
  assign cg_dis_o = cg_dis_q;

  always_comb begin : status
    pwr_status_o = '0;
    for (int w = 0; w < int'(NW); w++) begin
      pwr_status_o.req[w]     = req[w];
      pwr_status_o.state[w]   = state[w];
      pwr_status_o.busy[w]    = busy[w];
      pwr_status_o.wake[w]    = wake_pend[w];
      pwr_status_o.wake_up[w] = wake_up[w];
    end
    pwr_status_o.settled  = settled_q;
    pwr_status_o.walk     = walk_q;
    pwr_status_o.walk_way = walk_way_q;
    pwr_status_o.walk_off = walk_off_q;
    pwr_status_o.done     = done_q;
  end

  // SP_WAYS check: the way is settled ON and stays requested ON at the end of this cycle.
  always_comb begin : sp_ok
    sp_ok_ways_o = '0;
    for (int w = 0; w < int'(NW); w++) begin
      sp_ok_ways_o[w] = (req_next[w] == AXL_WAY_ON) && (state[w] == AXL_WAY_ON) && !busy[w];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_cmd_hold, pwr_cmd_valid_o && !pwr_cmd_ready_i |=> pwr_cmd_valid_o && $stable
                          (pwr_cmd_o), clk_i, rst_ni)
  `AXL_ASSERT(a_done_in_walk, pwr_done_i |-> walk_q && !cmd_valid_q, clk_i, rst_ni)
  `AXL_ASSERT(a_walk_way_req, walk_q |-> walk_req[walk_way_q[axl_w(NW)-1:0]], clk_i, rst_ni)
  for (genvar w = 0; w < int'(NW); w++) begin : g_chk
    // ways of the scratchpad stay ON (the register block refuses the requests that would not)
    `AXL_ASSERT(a_protect_on,
                protect[w] |-> (req[w] == AXL_WAY_ON) && (state[w] == AXL_WAY_ON) && way_on_o[w],
                clk_i, rst_ni)
  end

endmodule
