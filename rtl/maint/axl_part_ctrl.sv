// -----------------------------------------------------------------------------------------------
// axl_part_ctrl -- partition control: the scratchpad split between cache ways and scratchpad.
// Function : on an SP_WAYS request for k ways (n open, W ways) runs the split sequence. k > n:
//            close ways W-k..W-n-1 to allocation, clean-and-invalidate them, zero them through
//            the maintenance engine's split command port, then open the window. k < n: shrink
//            the window, wait until no scratchpad access of the returning ways is in flight,
//            invalidate their tag entries, then return them to allocation. Drives sp_ways and
//            sp_alloc_off for every unit and the SP_STATUS view with a done pulse.
// Latency  : sp_ways / sp_alloc_off change one edge after the request (the first step) and
//            one edge after the last split_done; a request for the open count completes in
//            two cycles.
// Handshake: sp_req is a pulse accepted only while idle (the register block refuses writes
//            while busy). split_cmd is valid/ready with valid and payload from registers, held
//            until ready; split_done is a pulse per accepted split command.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_part_ctrl
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // SP_WAYS request from the register block, SP_STATUS back
  input  logic                     sp_req_valid_i,
  input  logic [AXL_WAY_CNT_W-1:0] sp_req_ways_i,
  output axl_sp_status_t           sp_status_o,
  // split commands to the maintenance engine (valid/ready), completion pulse
  output logic                     split_cmd_valid_o,
  output axl_mnt_cmd_t             split_cmd_o,
  input  logic                     split_cmd_ready_i,
  input  logic                     split_done_i,
  // ways with a scratchpad access in flight (in-flight tracker)
  input  logic [AXL_MAX_WAYS-1:0]  sp_busy_ways_i,
  // override of cfg.sp_ways and cfg.sp_alloc_off for every unit (registered)
  output logic [AXL_WAY_CNT_W-1:0] sp_ways_o,
  output logic [AXL_WAY_CNT_W-1:0] sp_alloc_off_o
);

  localparam int unsigned NumWays = Cfg.num_ways;
  localparam logic [AXL_WAY_CNT_W-1:0] WaysCnt = AXL_WAY_CNT_W'(NumWays);
  // Cycles after the window shrinks before the in-flight view is tested: the new sp_ways
  // reaches the front ends' decode one edge after it is loaded; a request decoded in the cycle
  // before shows in the tracker (or the front end's pending view) one edge later, and the
  // tracker's view is registered here once more.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  `AXL_ELAB_CHECK(gen_chk_ways, (NumWays >= 2) && (NumWays <= AXL_MAX_WAYS),
                  "axl_part_ctrl: way count out of range")

  typedef enum logic [3:0] {
    IDLE,
    GROW_CLEAN,   // split command CLEAN_INV offered
    GROW_CWAIT,   // waiting for its completion
    GROW_ZERO,    // split command INVAL with zero offered
    GROW_ZWAIT,
    SHR_SETTLE,   // window shrunk, settle cycles
    SHR_DRAIN,    // waiting for scratchpad accesses of the returning ways
    SHR_INVAL,    // split command INVAL offered
    SHR_IWAIT,
    DONE
  } state_e;

  state_e                    state_q;
  state_e                    state_d;
  logic [AXL_WAY_CNT_W-1:0]  sp_ways_q;       // open window
  logic [AXL_WAY_CNT_W-1:0]  sp_ways_d;
  logic [AXL_WAY_CNT_W-1:0]  alloc_off_q;     // top ways closed to allocation
  logic [AXL_WAY_CNT_W-1:0]  alloc_off_d;
  logic [AXL_WAY_CNT_W-1:0]  req_ways_q;      // last accepted request
  logic [AXL_WAY_CNT_W-1:0]  old_ways_q;      // open count when the change started
  logic [SettleW-1:0]        settle_q;
  logic [SettleW-1:0]        settle_d;
  logic [AXL_MAX_WAYS-1:0]   busy_ways_q;     // registered in-flight view
  logic [AXL_MAX_WAYS-1:0]   ret_mask_q;      // returning ways W-n .. W-k-1 of a shrink
  logic                      done_q;
  logic                      cmd_valid_q;
  logic                      cmd_valid_d;
  axl_mnt_cmd_t              cmd_q;
  axl_mnt_cmd_t              cmd_d;
  logic                      cmd_load;
  logic                      start;

  assign start = sp_req_valid_i && (state_q == IDLE);

  // Ways W-hi .. W-lo-1 of a change between the counts lo < hi: a mask over the way index.
  function automatic logic [AXL_MAX_WAYS-1:0] way_range(logic [AXL_WAY_CNT_W-1:0] lo,
                                                        logic [AXL_WAY_CNT_W-1:0] hi);
    logic [AXL_MAX_WAYS-1:0] m;
    for (int w = 0; w < AXL_MAX_WAYS; w++) begin
      m[w] = (w < int'(NumWays)) && (w + int'(hi) >= int'(NumWays)) &&
             (w + int'(lo) < int'(NumWays));
    end
    return m;
  endfunction

  // Split command toward the engine: TOP_WAYS from the lowest way of the change.
  function automatic axl_mnt_cmd_t split_cmd(axl_mnt_kind_e kind, logic zero,
                                             logic [AXL_WAY_CNT_W-1:0] hi);
    axl_mnt_cmd_t c;
    c       = '0;
    c.kind  = kind;
    c.scope = AXL_MNT_SCOPE_TOP_WAYS;
    c.way   = AXL_WAY_IDX_W'(WaysCnt - hi);
    c.zero  = zero;
    return c;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------------------------
  always_comb begin : seq_next
    state_d  = state_q;
    settle_d = settle_q;
    cmd_load = 1'b0;
    cmd_d    = cmd_q;
    unique case (state_q)
      IDLE: begin
        if (sp_req_valid_i) begin
          if (sp_req_ways_i > sp_ways_q) begin
            state_d  = GROW_CLEAN;
            cmd_load = 1'b1;
            cmd_d    = split_cmd(AXL_MNT_CLEAN_INV, 1'b0, sp_req_ways_i);
          end else if (sp_req_ways_i < sp_ways_q) begin
            state_d  = SHR_SETTLE;
            settle_d = SettleW'(SettleCycles);
          end else begin
            state_d = DONE;
          end
        end
      end
      GROW_CLEAN: begin
        if (split_cmd_ready_i) begin
          state_d = GROW_CWAIT;
        end
      end
      GROW_CWAIT: begin
        if (split_done_i) begin
          state_d  = GROW_ZERO;
          cmd_load = 1'b1;
          cmd_d    = split_cmd(AXL_MNT_INVAL, 1'b1, req_ways_q);
        end
      end
      GROW_ZERO: begin
        if (split_cmd_ready_i) begin
          state_d = GROW_ZWAIT;
        end
      end
      GROW_ZWAIT: begin
        if (split_done_i) begin
          state_d = DONE;
        end
      end
      SHR_SETTLE: begin
        settle_d = settle_q - 1'b1;
        if (settle_q == SettleW'(1)) begin
          state_d = SHR_DRAIN;
        end
      end
      SHR_DRAIN: begin
        if ((busy_ways_q & ret_mask_q) == '0) begin
          state_d  = SHR_INVAL;
          cmd_load = 1'b1;
          cmd_d    = split_cmd(AXL_MNT_INVAL, 1'b0, old_ways_q);
        end
      end
      SHR_INVAL: begin
        if (split_cmd_ready_i) begin
          state_d = SHR_IWAIT;
        end
      end
      SHR_IWAIT: begin
        if (split_done_i) begin
          state_d = DONE;
        end
      end
      DONE: begin
        state_d = IDLE;
      end
      default: begin
        state_d = IDLE;
      end
    endcase
  end

  // Split command register: offered in the *_CLEAN, *_ZERO and *_INVAL states.
  always_comb begin : cmd_valid_next
    cmd_valid_d = cmd_valid_q;
    if (cmd_load) begin
      cmd_valid_d = 1'b1;
    end else if (split_cmd_ready_i) begin
      cmd_valid_d = 1'b0;
    end
  end

  // Configuration override: the window grows at the end of its sequence and shrinks at the
  // start; allocation closes at the start of a growth and reopens at the end of a shrink, so
  // sp_alloc_off >= sp_ways at every edge.
  always_comb begin : cfg_next
    sp_ways_d   = sp_ways_q;
    alloc_off_d = alloc_off_q;
    if (start && (sp_req_ways_i > sp_ways_q)) begin
      alloc_off_d = sp_req_ways_i;
    end
    if (start && (sp_req_ways_i < sp_ways_q)) begin
      sp_ways_d = sp_req_ways_i;
    end
    if ((state_q == GROW_ZWAIT) && split_done_i) begin
      sp_ways_d = req_ways_q;
    end
    if ((state_q == SHR_IWAIT) && split_done_i) begin
      alloc_off_d = req_ways_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q     <= IDLE;
      sp_ways_q   <= '0;
      alloc_off_q <= '0;
      req_ways_q  <= '0;
      settle_q    <= '0;
      busy_ways_q <= '0;
      done_q      <= 1'b0;
      cmd_valid_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      sp_ways_q   <= sp_ways_d;
      alloc_off_q <= alloc_off_d;
      settle_q    <= settle_d;
      busy_ways_q <= sp_busy_ways_i;
      done_q      <= (state_q == DONE);
      cmd_valid_q <= cmd_valid_d;
      if (start) begin
        req_ways_q <= sp_req_ways_i;
      end
    end
  end

  // Datapath registers of the change: loaded at its start, and the command at each step.
  always_ff @(posedge clk_i) begin : data_regs
    if (start) begin
      old_ways_q <= sp_ways_q;
      ret_mask_q <= way_range(sp_req_ways_i, sp_ways_q);
    end
    if (cmd_load) begin
      cmd_q <= cmd_d;
    end
  end

  assign split_cmd_valid_o = cmd_valid_q;
  assign split_cmd_o       = cmd_q;
  assign sp_ways_o         = sp_ways_q;
  assign sp_alloc_off_o    = alloc_off_q;

  // busy from the accepted request to the done pulse; done in the cycle busy has fallen
  always_comb begin : status_out
    sp_status_o          = '0;
    sp_status_o.cur_ways = sp_ways_q;
    sp_status_o.req_ways = req_ways_q;
    sp_status_o.busy     = (state_q != IDLE);
    sp_status_o.done     = done_q;
  end

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_alloc_covers_window, alloc_off_q >= sp_ways_q, clk_i, rst_ni)
  `AXL_ASSERT(a_window_below_ways, sp_ways_q < WaysCnt, clk_i, rst_ni)
  `AXL_ASSERT(a_req_idle, sp_req_valid_i |-> (state_q == IDLE), clk_i, rst_ni)
  `AXL_ASSERT(a_req_range, sp_req_valid_i |-> (sp_req_ways_i < WaysCnt), clk_i, rst_ni)
  `AXL_ASSERT(a_cmd_hold, split_cmd_valid_o && !split_cmd_ready_i |=> split_cmd_valid_o && $stable
                          (split_cmd_o), clk_i, rst_ni)
  `AXL_ASSERT(a_done_in_wait,
              split_done_i |-> (state_q inside {GROW_CWAIT, GROW_ZWAIT, SHR_IWAIT}), clk_i, rst_ni)
  `AXL_ASSERT(a_done_pulse, done_q |=> !done_q, clk_i, rst_ni)
  `AXL_ASSERT(a_cmd_valid_state,
              split_cmd_valid_o |-> (state_q inside {GROW_CLEAN, GROW_ZERO, SHR_INVAL}), clk_i,
              rst_ni)
  `AXL_ASSERT_KNOWN(a_known, {split_cmd_valid_o, sp_ways_o, sp_alloc_off_o}, clk_i, rst_ni)

endmodule
