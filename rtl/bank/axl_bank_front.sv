// -----------------------------------------------------------------------------------------------
// axl_bank_front -- front end of a bank pipeline: the sources of S0, S0 to S2, landing buffer.
// Function : S0 (axl_bank_s0: input queue, replay queue, arbiter) with the wake-up events of
//            the replay queue; the maintenance link and its replay queue (axl_bank_mnt); the
//            prefetch hold (a prefetch waits at S0 while an older operation could give it a set
//            hazard at S2); the scrub grant; S1 and S2 (axl_bank_s2: stage registers, hazards,
//            resources, tag check, decision registered into S3); the landing buffer
//            (axl_bank_land) with the byte mask read in S2, the line read in S3 and the slot
//            freed after S4.
// Latency  : input queue registered, S0 winner combinational the next cycle, S1, S2 and S3
//            records registered at the following edges (axl_bank_s2); the prefetch offer is
//            combinational from the S1 to S3 state.
// Handshake: demand requests credited (req_credit_o); prefetch, maintenance, scrub and MSHR
//            operations valid/ready with the S0 grant as ready; the write-data link has no
//            back-pressure (the crossbar sends a line only to a free landing slot).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_front
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t     Cfg     = AXL_CFG_GATEWAY,
  parameter int unsigned  RqDepth = axl_replay_depth(Cfg),  // replay queue entries
  parameter int unsigned  LandSlots = axl_land_slots(Cfg),  // landing buffer slots
  parameter int unsigned  WmbDepth = axl_bank_wmb_depth(Cfg),  // write merge buffer entries
  // derived
  localparam int unsigned Ways    = Cfg.num_ways,
  localparam int unsigned EntW    = axl_tag_store_bits(Cfg) + AXL_STATE_W,
  localparam int unsigned CwW     = EntW + axl_secded_check_w(EntW),
  localparam int unsigned WayW    = axl_w(Ways),
  localparam int unsigned SetW    = axl_w(Cfg.sets_per_bank),
  localparam int unsigned SetLsb  = axl_bank_bits(Cfg),
  localparam int unsigned WmbCntW = $clog2(WmbDepth + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  axl_reg_cfg_t                cfg_i,
  input  logic                        init_done_i,     // tag walk finished
  // demand requests from the request crossbar (credited)
  input  logic                        req_valid_i,
  input  axl_req_t                    req_i,
  output logic                        req_credit_o,
  // write-data link from the request crossbar and landing slots freed
  input  logic                        wdata_valid_i,
  input  logic [AXL_LAND_IDX_W-1:0]   wdata_land_i,
  input  axl_wline_t                  wdata_i,
  output logic                        land_free_o,
  output logic [AXL_LAND_IDX_W-1:0]   land_free_idx_o,
  // prefetch requests (valid/ready)
  input  logic                        pf_req_valid_i,
  input  axl_pf_req_t                 pf_req_i,
  output logic                        pf_req_ready_o,
  // maintenance engine (valid/ready, done pulse)
  input  logic                        mnt_valid_i,
  input  axl_mnt_op_t                 mnt_op_i,
  output logic                        mnt_ready_o,
  output logic                        mnt_done_o,
  // scrubber (valid/ready)
  input  logic                        scrub_valid_i,
  input  axl_scrub_req_t              scrub_i,
  output logic                        scrub_ready_o,
  // operations in S0 to S3 and the S3 decision
  output axl_bank_op_t                s0_op_o,
  output axl_bank_op_t                s1_op_o,
  output axl_bank_op_t                s2_op_o,
  output axl_bank_op_t                s3_op_o,
  output axl_bank_rec#(Cfg)::dec_t    s3_dec_o,
  output logic                        s3_set_valid_o,  // S3's set holds a valid line after it
  // tag entries of the set read in S1, and the pseudo-LRU victim over allowed_o
  input  logic [Ways-1:0][CwW-1:0]    tag_rcode_i,
  output logic [Ways-1:0]             allowed_o,
  input  logic [WayW-1:0]             plru_victim_i,
  // S3: tag write, decision taken; the operation's line (landing buffer)
  input  logic                        s3_tag_op_i,
  input  logic                        s3_tagw_i,
  input  logic [SetW-1:0]             s3_tset_i,
  output axl_wline_t                  s3_wline_o,
  // S4: record, retry on an uncorrectable word, data error of a scrub
  input  logic                        s4_valid_i,
  input  axl_bank_rec#(Cfg)::s4_t     s4_i,
  input  logic                        rq_retry_i,
  input  logic                        s4_data_ue_i,
  input  logic [AXL_LA_W-1:0]         s4_err_la_i,
  // response slots that S0 can reserve
  input  logic                        rd_slot_i,
  input  logic                        ack_slot_i,
  // MSHR file and eviction buffer: free entries and state, operations to S0, the events
  // replays wait for
  input  logic [AXL_MSHR_IDX_W:0]     mshr_free_cnt_i,
  input  logic [AXL_MSHR_IDX_W-1:0]   alloc_idx_i,
  input  axl_mshr_stat_t [AXL_MAX_MSHR-1:0] mshr_stat_i,
  input  logic                        fill_wb_i,       // the FILL in S3 needs an eviction entry
  input  logic [AXL_WB_IDX_W:0]       wb_free_cnt_i,
  input  logic [AXL_MAX_WB_TRK-1:0]   wb_valid_i,
  input  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la_i,
  input  logic [AXL_MAX_WB_TRK-1:0]   wb_issued_i,
  input  logic                        mop_valid_i,
  input  axl_mshr_op_t                mop_i,
  output logic                        gnt_mshr_o,
  input  logic                        mshr_free_i,
  input  logic                        fwd_done_i,
  input  logic [AXL_LA_W-1:0]         fill_la_i,
  input  logic                        fill_err_i,
  input  axl_resp_e                   fill_resp_i,
  input  logic                        wb_release_i,
  // write merge buffer and atomic unit
  input  logic [WmbCntW-1:0]          wmb_free_i,
  input  logic                        wmb_full_i,
  input  logic                        wmb_drain_i,
  input  logic                        at_set_lock_i,
  input  logic                        at_line_lock_i,
  input  logic [1:0]                  at_pend_i,
  input  logic                        unlock_valid_i,
  input  logic [AXL_LA_W-1:0]         unlock_la_i,
  // bandwidth regulation: state; quota flags and event of the MSHR side; crossbar stop
  input  axl_bw_state_t               bw_state_i,
  input  logic [AXL_MAX_PARTS-1:0]    at_quota_i,
  input  logic [AXL_MAX_PARTS-1:0]    near_quota_i,
  input  logic [AXL_MAX_PARTS-1:0]    evt_quota_i,
  output logic [AXL_MAX_PARTS-1:0]    bw_stop_o,
  // way power gating: ways whose data RAMs may be accessed, the wake event, wake requests
  input  logic [Ways-1:0]             pwr_way_on_i,
  input  logic                        pwr_wake_i,
  output logic [Ways-1:0]             pwr_wake_req_o
);

  // S2 decision and S3 to S4 records (widths follow Cfg)
  typedef axl_bank_rec#(Cfg)::dec_t dec_t;
  typedef axl_bank_rec#(Cfg)::s4_t s4_t;

  logic [1:0]           rq_late_cnt;  // operations in S3 and S4 that may retry
  logic [1:0]           fl_at;        // replayed atomics in S1 (0) and S2 (1)
  axl_bank_ue_t         rq_retry_ue;  // flags of a retry from S4
  logic                 gnt_mnt;
  logic                 gnt_scrub;
  logic                 mnt_src_valid;
  axl_mnt_op_t          mnt_src_op;
  logic [AXL_LA_W-1:0]  mnt_src_la;
  logic                 fix_arm;      // scrub follow-up: armed by S4
  logic                 pf_offer;     // prefetch offered to S0 (admitted)
  axl_pf_req_t          pf_offer_req;
  logic                 gnt_pf;
  logic                 pf_again;     // prefetch given back by S2
  axl_pf_req_t          pf_again_req;
  axl_bank_op_t         s1_op;
  axl_bank_op_t         s2_op;
  axl_bank_op_t         s3_op;
  dec_t                 s3_dec;
  logic                 rq_match;
  logic                 rq_push;
  axl_bank_wait_e       rq_wait;
  axl_bank_ue_t         rq_ue;
  logic                 mnt_push;
  axl_bank_wait_e       mnt_wait;
  logic                 mnt_wb_wait;  // a parked maintenance operation waits for an eviction entry
  logic                 rq_wb_wait;   // ... a parked demand request
  logic [AXL_WB_TRK_IDX_W:0] rq_wb_older;  // ... parked demand requests older than the S2 one
  logic                 rq_pop_wb;    // the replay granted at S0 was parked for one
  logic                 wb_wake;      // the share of the eviction entries wakes them
  logic                 evt_wb;       // wake-up of the operations parked for an eviction entry
  logic                 fix_s2;       // scrub follow-up in S2
  logic                 fix_rearm;    // ... replayed in S2
  logic                 fix_ok;       // ... its line unchanged since the scrub
  logic                 scrub_room;   // a follow-up entry is left for a new scrub step
  logic                 line_wr;      // demand write or atomic of the S2 line decided
  logic [AXL_LINE_BYTES-1:0] s2_wmask;  // byte mask of the S2 write (landing buffer)

  // ---------------------------------------------------------------------------------------------
  // S0: input queue, replay queue, arbitration
  // ---------------------------------------------------------------------------------------------
  axl_bank_s0 #(
    .RqDepth(RqDepth),
    .SetLsb (SetLsb),
    .SetW   (SetW)
  ) u_s0 (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_i),
    .req_valid_i    (req_valid_i),
    .req_i          (req_i),
    .req_credit_o   (req_credit_o),
    .rq_push_i      (rq_push),
    .rq_push_req_i  (s2_op.req),
    .rq_push_age_i  (s2_op.age),
    .rq_push_wait_i (rq_wait),
    .rq_push_ue_i   (rq_ue),
    .rq_retry_i     (rq_retry_i),
    .rq_retry_req_i (s4_i.req),
    .rq_retry_age_i (s4_i.age),
    .rq_retry_ue_i  (rq_retry_ue),
    .rq_match_la_i  (s2_op.req.la),
    .rq_match_age_i (s2_op.age),
    .rq_match_o     (rq_match),
    .evt_mshr_i     (mshr_free_i),
    .evt_slot_i     (fwd_done_i),
    .evt_fill_i     (mshr_free_i),
    .evt_fill_la_i  (fill_la_i),
    .evt_fill_err_i (fill_err_i),
    .evt_fill_resp_i(fill_resp_i),
    .evt_wb_i       (evt_wb),
    .evt_wmb_i      (wmb_drain_i),
    .evt_unlock_i   (unlock_valid_i),
    .evt_unlock_la_i(unlock_la_i),
    .evt_quota_i    (evt_quota_i),
    .evt_pwr_i      (pwr_wake_i),
    .bw_state_i     (bw_state_i),
    .at_quota_i     (at_quota_i),
    .bw_stop_o      (bw_stop_o),
    .rq_wb_wait_o   (rq_wb_wait),
    .rq_wb_older_o  (rq_wb_older),
    .rq_pop_wb_o    (rq_pop_wb),
    .s1_kind_i      (s1_op.kind),
    .s2_kind_i      (s2_op.kind),
    .rq_late_i      (rq_late_cnt),
    .fl_at_i        (fl_at),
    .fl_la_i        ({s2_op.req.la, s1_op.req.la}),
    .fl_age_i       ({s2_op.age, s1_op.age}),
    .rd_slot_i      (rd_slot_i),
    .ack_slot_i     (ack_slot_i),
    .mop_valid_i    (mop_valid_i),
    .mop_i          (mop_i),
    .gnt_mshr_o     (gnt_mshr_o),
    .wmb_full_i     (wmb_full_i),
    .mnt_valid_i    (mnt_src_valid),
    .mnt_op_i       (mnt_src_op),
    .mnt_la_i       (mnt_src_la),
    .gnt_mnt_o      (gnt_mnt),
    .scrub_valid_i  (scrub_valid_i && scrub_room),
    .scrub_i        (scrub_i),
    .gnt_scrub_o    (gnt_scrub),
    .pf_offer_i     (pf_offer),
    .pf_offer_req_i (pf_offer_req),
    .gnt_pf_o       (gnt_pf),
    .s0_op_o        (s0_op_o)
  );

  // Wake-up events of the replay queue: a FWD in S3 may complete a read target slot (the slot
  // count is visible the next cycle); the atomic unit's line unlock wakes replays that wait for
  // an unlocked line.

  // Demand operations in S3 and S4 that S4 may still retry on an uncorrectable word: S0 keeps
  // replay queue room for them.
  assign rq_late_cnt = 2'(s3_tag_op_i && s3_dec.ue_chk) + 2'(s4_valid_i && s4_i.ue_chk);

  // A retry from S4 hit its line, so it carries no refill error.
  assign rq_retry_ue = '{
      retry: 1'b1,
      dirty: s4_i.ue_dirty,
      fill_err: 1'b0,
      fill_resp: AXL_RESP_OKAY
  };

  // A replayed atomic in S1 or S2 may replay again (set lock): the replay queue holds back the
  // younger entries of its line until it has passed S2, so that they take no S0 slot only to
  // meet it (same-address atomics then follow each other at the pace of the pipeline).
  assign fl_at[0] = (s1_op.kind == AXL_BANK_OP_REQ) && s1_op.replayed
                 && (s1_op.req.op == AXL_OP_ATOMIC);
  assign fl_at[1] = (s2_op.kind == AXL_BANK_OP_REQ) && s2_op.replayed
                 && (s2_op.req.op == AXL_OP_ATOMIC);

  // A scrub is taken at its S0 grant; it never replays (a scrub that meets a hazard is dropped).
  assign scrub_ready_o = gnt_scrub;

  // Operations parked for an eviction entry wake when one is released, or when the class that
  // had the last one's turn no longer wants it (axl_bank_wb_share).
  assign evt_wb = wb_release_i || wb_wake;

  // ---------------------------------------------------------------------------------------------
  // Maintenance: the link from the engine, the maintenance replay queue, the done pulse, and
  // the eviction tracker status the engine's completion waits on
  // ---------------------------------------------------------------------------------------------
  axl_bank_mnt #(
    .Cfg     (Cfg),
    .Depth   (axl_bank_mnt_depth(Cfg)),
    .FixDepth(AXL_BANK_FIX_DEPTH)
  ) u_mnt (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mnt_valid_i  (mnt_valid_i),
    .mnt_op_i     (mnt_op_i),
    .mnt_ready_o  (mnt_ready_o),
    .mnt_done_o   (mnt_done_o),
    .wb_wait_o    (mnt_wb_wait),
    .src_valid_o  (mnt_src_valid),
    .src_op_o     (mnt_src_op),
    .src_la_o     (mnt_src_la),
    .gnt_i        (gnt_mnt),
    .s1_mnt_i     (s1_op.kind == AXL_BANK_OP_MNT),
    .s2_mnt_i     (s2_op.kind == AXL_BANK_OP_MNT),
    .push_i       (mnt_push),
    .push_op_i    (s2_op.mnt),
    .push_wait_i  (mnt_wait),
    .s3_last_i    ((s3_op.kind == AXL_BANK_OP_MNT) && !s3_dec.replay
                   && (s3_op.mnt.kind != AXL_BANK_MNT_SCRUB)),
    .evt_mshr_i   (mshr_free_i),
    .evt_wb_i     (evt_wb),
    .fix_arm_i    (fix_arm),
    .fix_arm_la_i (s4_err_la_i),
    .fix_arm_way_i(AXL_WAY_IDX_W'(s4_i.way)),
    .fix_s2_i     (fix_s2),
    .fix_rearm_i  (fix_rearm),
    .line_wr_i    (line_wr),
    .line_wr_la_i (s2_op.req.la),
    .fill_i       (mshr_free_i),
    .fill_la_i    (fill_la_i),
    .fix_ok_o     (fix_ok),
    .scrub_gnt_i  (gnt_scrub),
    .scrub_room_o (scrub_room)
  );

  // An uncorrectable word found by the scrub of a valid cached way arms its line's follow-up.
  assign fix_arm = s4_valid_i && s4_i.scrub_fix && s4_data_ue_i;

  // ---------------------------------------------------------------------------------------------
  // S1 and S2: stage registers, hazards, resources, tag check and decision; S3 registers
  // ---------------------------------------------------------------------------------------------
  axl_bank_s2 #(
    .Cfg     (Cfg),
    .WmbDepth(WmbDepth),
    .dec_t   (dec_t),
    .s4_t    (s4_t)
  ) u_s2 (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .s0_op_i        (s0_op_o),
    .s1_op_o        (s1_op),
    .s2_op_o        (s2_op),
    .s2_wmask_i     (s2_wmask),
    .tag_rcode_i    (tag_rcode_i),
    .allowed_o      (allowed_o),
    .plru_victim_i  (plru_victim_i),
    .rq_push_o      (rq_push),
    .rq_wait_o      (rq_wait),
    .rq_ue_o        (rq_ue),
    .rq_match_i     (rq_match),
    .mnt_push_o     (mnt_push),
    .mnt_wait_o     (mnt_wait),
    .mnt_wb_wait_i  (mnt_wb_wait),
    .rq_wb_wait_i   (rq_wb_wait),
    .rq_wb_older_i  (rq_wb_older),
    .rq_pop_wb_i    (rq_pop_wb),
    .wb_wake_o      (wb_wake),
    .fix_s2_o       (fix_s2),
    .fix_rearm_o    (fix_rearm),
    .fix_ok_i       (fix_ok),
    .line_wr_o      (line_wr),
    .s3_tagw_i      (s3_tagw_i),
    .s3_tset_i      (s3_tset_i),
    .s4_valid_i     (s4_valid_i),
    .s4_i           (s4_i),
    .mshr_free_cnt_i(mshr_free_cnt_i),
    .alloc_idx_i    (alloc_idx_i),
    .mshr_stat_i    (mshr_stat_i),
    .s3_free_i      (mshr_free_i),
    .s3_fill_err_i  (fill_err_i),
    .s3_fill_la_i   (fill_la_i),
    .s3_fill_wb_i   (fill_wb_i),
    .wb_free_cnt_i  (wb_free_cnt_i),
    .wb_valid_i     (wb_valid_i),
    .wb_la_i        (wb_la_i),
    .wb_issued_i    (wb_issued_i),
    .wmb_free_i     (wmb_free_i),
    .bw_hold_i      (bw_state_i.hold),
    .at_quota_i     (at_quota_i),
    .near_quota_i   (near_quota_i),
    .at_set_lock_i  (at_set_lock_i),
    .at_line_lock_i (at_line_lock_i),
    .at_pend_i      (at_pend_i),
    .s3_op_o        (s3_op),
    .s3_dec_o       (s3_dec),
    .s3_set_valid_o (s3_set_valid_o),
    .pf_again_o     (pf_again),
    .pwr_way_on_i   (pwr_way_on_i),
    .pwr_wake_req_o (pwr_wake_req_o)
  );

  assign s1_op_o  = s1_op;
  assign s2_op_o  = s2_op;
  assign s3_op_o  = s3_op;
  assign s3_dec_o = s3_dec;

  // ---------------------------------------------------------------------------------------------
  // Landing buffer: lines of demand writes and atomics, read by slot in S2 (mask) and S3 (line)
  // ---------------------------------------------------------------------------------------------
  logic s2_has_line;
  logic s3_has_line;
  logic land_free;

  assign s2_has_line = (s2_op.kind == AXL_BANK_OP_REQ) && axl_op_has_line(s2_op.req.op);
  assign s3_has_line = (s3_op.kind == AXL_BANK_OP_REQ) && axl_op_has_line(s3_op.req.op);
  // The slot is freed when the operation leaves S4 without a retry: a replayed or retried one
  // reads its line again on its next pass.
  assign land_free   = s4_valid_i && s4_i.land_rel && !rq_retry_i;

  axl_bank_land #(
    .Slots(LandSlots)
  ) u_land (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_valid_i     (wdata_valid_i),
    .wr_slot_i      (wdata_land_i),
    .wr_line_i      (wdata_i),
    .s2_valid_i     (s2_has_line),
    .s2_slot_i      (s2_op.req.land),
    .s2_mask_o      (s2_wmask),
    .s3_valid_i     (s3_has_line),
    .s3_slot_i      (s3_op.req.land),
    .s3_line_o      (s3_wline_o),
    .free_i         (land_free),
    .free_slot_i    (s4_i.req.land),
    .land_free_o    (land_free_o),
    .land_free_idx_o(land_free_idx_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Prefetch admission: the S0 offer of the prefetch input and of the prefetches S2 gave back
  // ---------------------------------------------------------------------------------------------
  axl_bank_pf_adm #(
    .SetLsb(SetLsb),
    .SetW  (SetW)
  ) u_pf_adm (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reserve_i      (cfg_i.pf_mshr_reserve),
    // prefetch input
    .pf_req_valid_i (pf_req_valid_i),
    .pf_req_i       (pf_req_i),
    .pf_req_ready_o (pf_req_ready_o),
    // given back by S2
    .again_i        (pf_again),
    .again_req_i    (pf_again_req),
    // MSHRs and the operations ahead
    .mshr_free_cnt_i(mshr_free_cnt_i),
    .s3_alloc_i     (s3_tag_op_i && s3_dec.alloc),
    .s1_kind_i      (s1_op.kind),
    .s1_la_i        (s1_op.req.la),
    .s2_kind_i      (s2_op.kind),
    .s2_la_i        (s2_op.req.la),
    .s3_tagw_i      (s3_tagw_i),
    .s3_tset_i      (s3_tset_i),
    // offer to S0
    .offer_o        (pf_offer),
    .offer_req_o    (pf_offer_req),
    .gnt_i          (gnt_pf)
  );

  assign pf_again_req = '{la: s2_op.req.la, part: s2_op.req.part};

  // Record fields this level passes on but does not read.
  logic unused_fields;
  assign unused_fields = ^{s3_dec, s4_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // S0 grants one source a cycle.
  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, {gnt_mshr_o, gnt_mnt, gnt_scrub, gnt_pf}, clk_i, rst_ni)
  `AXL_ASSERT(a_scrub_gnt_valid, gnt_scrub |-> scrub_valid_i, clk_i, rst_ni)

endmodule
