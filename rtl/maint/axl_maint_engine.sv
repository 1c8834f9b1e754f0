// -----------------------------------------------------------------------------------------------
// axl_maint_engine -- maintenance engine: command queue, split commands, walk, completion.
// Function : queues up to four register commands (mnt_cmd, ready while there is room); when idle
//            starts a split command from partition control ahead of the queue, then a power
//            walk of way power control, else the queue head (which stays queued until it
//            completes). The walk (axl_maint_engine_walk)
//            issues the command's operations, one a cycle per bank. Completion: every accepted
//            operation acknowledged (per-bank counters of mnt_done), then every eviction
//            tracker entry valid at that point freed by its B (ordering rule 6). Then the queue
//            pops (register command) or split_done / pwr_done pulses. Write-back errors of
//            any bank during a register command are reported in the status at its completion.
// Latency  : a command starts the cycle after it is at the queue head with the engine idle;
//            its completion pulse (status done, split_done_o) is a register.
// Handshake: mnt_cmd, split_cmd and pwr_cmd valid/ready (ready from registers and valid); bank
//            operations valid/ready; mnt_done, wb_trk_free and wb_err one-cycle pulses.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_maint_engine
  import axl_pkg::*;
#(
  parameter axl_cfg_t     Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NB  = Cfg.num_banks
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  axl_reg_cfg_t                           cfg_i,              // hash masks
  // register block: command queue and status
  input  logic                                   mnt_cmd_valid_i,
  input  axl_mnt_cmd_t                           mnt_cmd_i,
  output logic                                   mnt_cmd_ready_o,
  output axl_mnt_status_t                        mnt_status_o,
  // partition control: split commands
  input  logic                                   split_cmd_valid_i,
  input  axl_mnt_cmd_t                           split_cmd_i,
  output logic                                   split_cmd_ready_o,
  output logic                                   split_done_o,
  // way power control: power walks (one way of every bank)
  input  logic                                   pwr_cmd_valid_i,
  input  axl_mnt_cmd_t                           pwr_cmd_i,
  output logic                                   pwr_cmd_ready_o,
  output logic                                   pwr_done_o,
  // banks: operations, completions, eviction trackers, write-back errors
  output logic        [NB-1:0]                   mnt_valid_o,
  output axl_mnt_op_t [NB-1:0]                   mnt_op_o,
  input  logic        [NB-1:0]                   mnt_ready_i,
  input  logic        [NB-1:0]                   mnt_done_i,
  input  logic        [NB-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_valid_i,
  input  logic        [NB-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_free_i,
  input  logic        [NB-1:0]                   wb_err_i
);

  // Operations a bank holds between its S0 grant and its done pulse: S1 to S4, the done
  // registers and its maintenance replay queue; the counter has room to spare.
  localparam int unsigned OutW = 5;

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_maint_engine: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_q, AXL_MNT_QDEPTH == 4, "axl_maint_engine: the queue holds four commands")

  typedef enum logic [1:0] {
    ENG_IDLE   = 2'd0,
    ENG_WALK   = 2'd1,  // operations being issued (and acknowledged)
    ENG_DRAIN  = 2'd2,  // walk done: every operation acknowledged
    ENG_WBWAIT = 2'd3   // tracker entries recorded at the end of the walk: each freed by its B
  } eng_state_e;

  // Control (reset)
  eng_state_e                           state_q;
  eng_state_e                           state_d;
  logic                                 split_q;       // the running command is a split
  logic                                 pwr_q;         // ... a power walk
  logic                                 side_q;        // ... either (not from the queue)
  logic [NB-1:0][OutW-1:0]              out_q;         // accepted, not yet done, per bank
  logic [NB-1:0][AXL_MAX_WB_TRK-1:0]    trk_wait_q;    // tracker entries still to be freed
  logic [NB-1:0][AXL_MAX_WB_TRK-1:0]    trk_wait_d;
  logic                                 err_seen_q;    // a write-back error during the command
  logic                                 st_wb_err_q;
  logic [AXL_MNT_DONE_W-1:0]            done_cnt_q;
  logic                                 done_q;
  logic                                 split_done_q;
  logic                                 pwr_done_q;
  // Datapath (written at the start)
  axl_mnt_cmd_t                         run_q;

  logic                                 q_full;
  logic                                 q_empty;
  axl_mnt_cmd_t                         q_head;
  logic [$clog2(AXL_MNT_QDEPTH+1)-1:0]  q_count;
  logic                                 start;
  logic                                 start_split;
  logic                                 start_pwr;
  axl_mnt_cmd_t                         start_cmd;
  logic                                 walk_done;
  logic                                 all_acked;
  logic                                 finish;
  logic [NB-1:0]                        accept;

  // ---------------------------------------------------------------------------------------------
  // Command queue: the running register command stays at the head until it completes
  // ---------------------------------------------------------------------------------------------
  axl_fifo #(
    .T    (axl_mnt_cmd_t),
    .Depth(AXL_MNT_QDEPTH)
  ) u_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (mnt_cmd_valid_i && !q_full),
    .data_i (mnt_cmd_i),
    .full_o (q_full),
    .pop_i  (finish && !side_q),
    .data_o (q_head),
    .empty_o(q_empty),
    .count_o(q_count)
  );

  assign mnt_cmd_ready_o = !q_full;

  // ---------------------------------------------------------------------------------------------
  // Start: a split command first, then a power walk, at a command boundary
  // ---------------------------------------------------------------------------------------------
  assign start_split       = (state_q == ENG_IDLE) && split_cmd_valid_i;
  assign start_pwr         = (state_q == ENG_IDLE) && !split_cmd_valid_i && pwr_cmd_valid_i;
  assign start             = (state_q == ENG_IDLE) &&
                             (split_cmd_valid_i || pwr_cmd_valid_i || !q_empty);
  assign start_cmd         = start_split ? split_cmd_i : (start_pwr ? pwr_cmd_i : q_head);
  assign split_cmd_ready_o = start_split;
  assign pwr_cmd_ready_o   = start_pwr;
  assign side_q            = split_q || pwr_q;

  axl_maint_engine_walk #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .hash_mask_i(cfg_i.hash_mask),
    .start_i    (start),
    .cmd_i      (start_cmd),
    .done_o     (walk_done),
    .mnt_valid_o(mnt_valid_o),
    .mnt_op_o   (mnt_op_o),
    .mnt_ready_i(mnt_ready_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Completion: operations acknowledged, then the recorded tracker entries freed
  // ---------------------------------------------------------------------------------------------
  assign accept = mnt_valid_o & mnt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_counters
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      for (int b = 0; b < int'(NB); b++) begin
        out_q[b] <= out_q[b] + OutW'(accept[b]) - OutW'(mnt_done_i[b]);
      end
    end
  end

  assign all_acked = (out_q == '0);

  always_comb begin : sequence_next
    state_d    = state_q;
    trk_wait_d = trk_wait_q & ~wb_trk_free_i;
    finish     = 1'b0;
    unique case (state_q)
      ENG_IDLE: begin
        if (start) begin
          state_d = ENG_WALK;
        end
      end
      ENG_WALK: begin
        // the walk is in its SETUP cycle (done_o low) when this state is entered
        if (walk_done) begin
          state_d = ENG_DRAIN;
        end
      end
      ENG_DRAIN: begin
        if (all_acked) begin
          // every write-back of the command holds a tracker entry by now
          trk_wait_d = wb_trk_valid_i & ~wb_trk_free_i;
          state_d    = ENG_WBWAIT;
        end
      end
      ENG_WBWAIT: begin
        if (trk_wait_q == '0) begin
          finish  = 1'b1;
          state_d = ENG_IDLE;
        end
      end
      default: state_d = ENG_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sequence_regs
    if (!rst_ni) begin
      state_q        <= ENG_IDLE;
      split_q        <= 1'b0;
      pwr_q          <= 1'b0;
      trk_wait_q     <= '0;
      err_seen_q     <= 1'b0;
      st_wb_err_q    <= 1'b0;
      done_cnt_q     <= '0;
      done_q         <= 1'b0;
      split_done_q   <= 1'b0;
      pwr_done_q     <= 1'b0;
    end else begin
      state_q        <= state_d;
      trk_wait_q     <= trk_wait_d;
      done_q         <= finish && !side_q;
      split_done_q   <= finish && split_q;
      pwr_done_q     <= finish && pwr_q;
      if (start) begin
        split_q <= start_split;
        pwr_q   <= start_pwr;
      end
      // write-back errors of any bank while a command runs
      if (start) begin
        err_seen_q <= 1'b0;
      end else if ((state_q != ENG_IDLE) && (|wb_err_i)) begin
        err_seen_q <= 1'b1;
      end
      if (start && !start_split && !start_pwr) begin
        st_wb_err_q <= 1'b0;
      end else if (finish && !side_q) begin
        st_wb_err_q <= err_seen_q || (|wb_err_i);
      end
      if (finish && !side_q) begin
        done_cnt_q <= done_cnt_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : run_reg
    if (start) begin
      run_q <= start_cmd;
    end
  end

  assign split_done_o = split_done_q;
  assign pwr_done_o   = pwr_done_q;

  // Only the hash masks of the configuration, and the kind and scope of the running command.
  logic unused_fields;
  assign unused_fields = ^{cfg_i, run_q};

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  always_comb begin : status
    mnt_status_o           = '0;
    mnt_status_o.queued    = AXL_MNT_QCNT_W'(q_count);
    mnt_status_o.busy      = (state_q != ENG_IDLE);
    mnt_status_o.run_kind  = (state_q != ENG_IDLE) ? run_q.kind : AXL_MNT_CLEAN;
    mnt_status_o.run_scope = (state_q != ENG_IDLE) ? run_q.scope : AXL_MNT_SCOPE_RANGE;
    mnt_status_o.wb_err    = st_wb_err_q;
    mnt_status_o.done_cnt  = done_cnt_q;
    mnt_status_o.done      = done_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < int'(NB); b++) begin : g_chk
    `AXL_ASSERT(a_done_owed, mnt_done_i[b] |-> (out_q[b] != '0) || accept[b], clk_i, rst_ni)
    `AXL_ASSERT(a_out_range, out_q[b] < OutW'(20), clk_i, rst_ni)
  end
  `AXL_ASSERT(a_no_push_full, mnt_cmd_valid_i && q_full |-> !mnt_cmd_ready_o, clk_i, rst_ni)
  `AXL_ASSERT(a_split_hold, split_cmd_valid_i && !split_cmd_ready_o |=> split_cmd_valid_i && $stable
                            (split_cmd_i), clk_i, rst_ni)
  `AXL_ASSERT(a_pwr_hold, pwr_cmd_valid_i && !pwr_cmd_ready_o |=> pwr_cmd_valid_i && $stable
                          (pwr_cmd_i), clk_i, rst_ni)
  `AXL_ASSERT(a_pwr_scope, pwr_cmd_valid_i |-> (pwr_cmd_i.scope == AXL_MNT_SCOPE_WAY), clk_i,
              rst_ni)
  `AXL_ASSERT(a_one_side, !(split_q && pwr_q), clk_i, rst_ni)
  `AXL_ASSERT(a_idle_no_ops, (state_q == ENG_IDLE) |-> (mnt_valid_o == '0), clk_i, rst_ni)

endmodule
