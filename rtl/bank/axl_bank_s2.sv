// -----------------------------------------------------------------------------------------------
// axl_bank_s2 -- stage S2 of the bank pipeline: hazards, resources and the decision.
// Function : carries the operation from S0 through S1 into S2 with the tag entries read in S1
//            (a write's byte mask comes from its landing slot); finds the hazards of the S2
//            operation (axl_bank_hazard) and the MSHRs, eviction entries and merge buffer
//            entries left after the older operations
//            in S3 and S4; checks and compares the tags and decides (axl_bank_tag_check); keeps
//            the exclusive reservations (axl_bank_excl); pushes a replaying demand operation to
//            the replay queue; registers the operation and its decision into S3. This is the
//            bank's serialization point.
// Latency  : S1 and S2 operation records registered at the edges after S0 and S1; the decision
//            is combinational in S2 and registered into S3 at the next edge (s3_op_o, s3_dec_o).
//            The tag writes of S3 are delayed here by one and two cycles for the set hazard.
// Handshake: none; the replay push (rq_push_o, payload s2_op_o) is taken by S0,
//            which keeps room for every demand operation in S1 and S2.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_s2
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t    Cfg      = AXL_CFG_GATEWAY,
  parameter int unsigned WmbDepth = 4,  // write merge buffer entries
  // S2 decision and S3 to S4 records, declared by axl_bank (widths follow Cfg)
  parameter type          dec_t = logic,
  parameter type          s4_t  = logic,
  // derived
  localparam int unsigned Ways    = Cfg.num_ways,
  localparam int unsigned TagW    = axl_tag_store_bits(Cfg),
  localparam int unsigned EntW    = TagW + AXL_STATE_W,
  localparam int unsigned CwW     = EntW + axl_secded_check_w(EntW),
  localparam int unsigned WayW    = axl_w(Ways),
  localparam int unsigned SetW    = axl_w(Cfg.sets_per_bank),
  localparam int unsigned WmbCntW = $clog2(WmbDepth + 1)
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  axl_reg_cfg_t                        cfg_i,
  // operation granted by S0 (enters S1)
  input  axl_bank_op_t                        s0_op_i,
  // operations in S1 and S2 (S0 replay room, tag array and PLRU reads)
  output axl_bank_op_t                        s1_op_o,
  output axl_bank_op_t                        s2_op_o,
  // byte mask of the S2 operation's line (landing buffer, by s2_op_o.req.land)
  input  logic [AXL_LINE_BYTES-1:0]           s2_wmask_i,
  // tag entries of the set read in S1, and the pseudo-LRU victim over allowed_o
  input  logic [Ways-1:0][CwW-1:0]            tag_rcode_i,
  output logic [Ways-1:0]                     allowed_o,
  input  logic [WayW-1:0]                     plru_victim_i,
  // replay queue: push of the S2 operation with its wait event, and its line match against
  // older replays
  output logic                                rq_push_o,
  output axl_bank_wait_e                      rq_wait_o,
  output axl_bank_ue_t                        rq_ue_o,
  input  logic                                rq_match_i,
  // maintenance replay queue: push of the S2 maintenance operation (payload s2_op_o.mnt)
  output logic                                mnt_push_o,
  output axl_bank_wait_e                      mnt_wait_o,
  // parked operations that wait for an eviction entry: maintenance, demand (their share);
  // demand ones older than the S2 operation; the replay granted at S0 was one
  input  logic                                mnt_wb_wait_i,
  input  logic                                rq_wb_wait_i,
  input  logic [AXL_WB_TRK_IDX_W:0]           rq_wb_older_i,
  input  logic                                rq_pop_wb_i,
  output logic                                wb_wake_o,      // wakes them (with the releases)
  // scrub follow-up: in S2, replayed (armed again); whether its line is unchanged; a demand
  // write or performed atomic of the S2 line (drops a follow-up of that line)
  output logic                                fix_s2_o,
  output logic                                fix_rearm_o,
  input  logic                                fix_ok_i,
  output logic                                line_wr_o,
  // tag write of the operation in S3 (from the arrays)
  input  logic                                s3_tagw_i,
  input  logic [SetW-1:0]                     s3_tset_i,
  // older operation in S4: buffer writes of a line and entries it takes
  input  logic                                s4_valid_i,
  input  s4_t             s4_i,
  // MSHR file: free entries, the index of the allocation in S3, entry state, the FILL in S3
  // (freed, or needing an eviction entry for merged bytes)
  input  logic [AXL_MSHR_IDX_W:0]             mshr_free_cnt_i,
  input  logic [AXL_MSHR_IDX_W-1:0]           alloc_idx_i,
  input  axl_mshr_stat_t [AXL_MAX_MSHR-1:0]   mshr_stat_i,
  input  logic                                s3_free_i,
  input  logic                                s3_fill_err_i,  // ... and its refill failed
  input  logic [AXL_LA_W-1:0]                 s3_fill_la_i,
  input  logic                                s3_fill_wb_i,
  // eviction buffer: free entries and tracker state
  input  logic [AXL_WB_IDX_W:0]                   wb_free_cnt_i,
  input  logic [AXL_MAX_WB_TRK-1:0]               wb_valid_i,
  input  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la_i,
  input  logic [AXL_MAX_WB_TRK-1:0]               wb_issued_i,
  // write merge buffer: free entries
  input  logic [WmbCntW-1:0]                  wmb_free_i,
  // bandwidth regulation: partitions held by their hard limit; partitions at their MSHR quota
  // in this bank, and those one MSHR below it (an allocation in S3 reaches it)
  input  logic [AXL_MAX_PARTS-1:0]            bw_hold_i,
  input  logic [AXL_MAX_PARTS-1:0]            at_quota_i,
  input  logic [AXL_MAX_PARTS-1:0]            near_quota_i,
  // atomic unit: set lock (an atomic of the set in S3, a one-cycle set hazard), line lock (a
  // write of the line of an atomic in S4); atomics in S4 and S5 that insert into the buffer
  input  logic                                at_set_lock_i,
  input  logic                                at_line_lock_i,
  input  logic [1:0]                          at_pend_i,
  // operation and decision in S3; after its tag writes the set holds a valid cached line
  output axl_bank_op_t                        s3_op_o,
  output dec_t            s3_dec_o,
  output logic                                s3_set_valid_o,
  // prefetch in S2 given back to the prefetch admission (not dropped, not allocated)
  output logic                                pf_again_o,
  // way power gating: ways whose data RAMs may be accessed; wake requests of the S2 operation
  input  logic [Ways-1:0]                     pwr_way_on_i,
  output logic [Ways-1:0]                     pwr_wake_req_o
);

  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned AgeW = AXL_BANK_AGE_W;  // age stamp of demand requests

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank_s2: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_types, ($bits(dec_t) > 1) && ($bits(s4_t) > 1),
                  "axl_bank_s2: the record type parameters must be given")
  `AXL_ELAB_CHECK(g_chk_wmb, WmbDepth >= 1, "axl_bank_s2: merge buffer depth out of range")


  axl_bank_op_t             s1_op_q;
  axl_bank_op_t             s2_op_q;
  logic                     s1_wb_claim_q;  // the S1 operation was parked for an eviction entry
  logic                     s2_wb_claim_q;  // ... the S2 operation
  logic                     s3_wb_park_q;   // the S3 operation was parked for one, older than S2
  logic [Ways-1:0][CwW-1:0] s2_tag_q;
  axl_bank_op_t             s3_op_q;
  dec_t                     s3_dec_q;
  logic                     s4_tagw_q;
  logic [SetW-1:0]          s4_tset_q;
  logic                     s5_tagw_q;
  logic [SetW-1:0]          s5_tset_q;
  logic [SetW-1:0]          s2_set;
  dec_t                     s2_dec;
  logic [Ways-1:0]          hit_vec;
  logic [Ways-1:0]          mnt_wake;   // a clean waits for a way that is not on
  logic [Ways-1:0]          way_valid;     // cached ways valid as checked in S2
  logic [Ways-1:0]          s3_way_valid_q;
  logic [AgeW-1:0]          s1_age_diff;
  logic                     s1_older_replay;
  logic                     set_hazard;
  logic                     order_hazard;
  logic                     line_hazard;
  logic                     ue_hazard;    // write behind a read or atomic that may be retried
  logic                     scrub_hazard; // write of a set whose scrub is in S3 or S4
  logic                     s2_write;     // S2 holds a demand write or atomic
  logic                     mshr_match;
  logic                     mshr_busy;
  logic [AXL_MSHR_IDX_W-1:0] mshr_idx;
  axl_mshr_stat_t           mshr_stat;
  logic                     wb_match;
  logic                     wb_issued;
  logic [AXL_WB_TRK_IDX_W-1:0] wb_idx;
  logic                     mshr_ok;
  logic                     pf_mshr_ok;
  logic                     pf_drop;      // prefetch dropped: line resident or in flight
  logic                     bw_hold;       // the operation's partition is held
  logic                     bw_quota_ok;   // ... may take one more MSHR here
  logic                     wb_ok_dem;    // an eviction entry for demand and prefetch ...
  logic                     wb_ok_mnt;    // ... for maintenance (their share)
  int                       wb_left;
  logic [AXL_WB_TRK_IDX_W:0] wb_left_cnt;  // ... as a count, for the share
  logic [AXL_WB_TRK_IDX_W:0] wb_older;     // older demand operations waiting for an entry
  logic                     wmb_ok;
  logic                     excl_ok;
  logic                     excl_fail;
  logic                     s2_done;
  logic                     ue_keep;
  logic                     s3_tag_op;    // demand, prefetch or maintenance with a decision
  logic                     s3_alloc;
  logic                     s3_fill;      // FILL in S3
  logic                     s2_mnt;       // maintenance operation in S2
  logic                     mshr_set;
  logic                     mnt_own;
  dec_t                     s2_mnt_dec;
  axl_bank_wait_e           s2_mnt_wait;

  // ---------------------------------------------------------------------------------------------
  // S1 and S2 stage registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : s1_ctrl
    if (!rst_ni) begin
      s1_op_q       <= '0;
      s2_op_q       <= '0;
      s1_wb_claim_q <= 1'b0;
      s2_wb_claim_q <= 1'b0;
    end else begin
      s1_op_q       <= s0_op_i;
      s2_op_q       <= s1_op_q;
      s1_wb_claim_q <= rq_pop_wb_i;
      s2_wb_claim_q <= s1_wb_claim_q;
    end
  end

  always_ff @(posedge clk_i) begin : s12_data
    if ((s1_op_q.kind == AXL_BANK_OP_REQ) || (s1_op_q.kind == AXL_BANK_OP_PF)
        || (s1_op_q.kind == AXL_BANK_OP_MNT)) begin
      s2_tag_q <= tag_rcode_i;
    end
  end

  assign s1_op_o    = s1_op_q;
  assign s2_op_o    = s2_op_q;

  // ---------------------------------------------------------------------------------------------
  // Hazards
  // ---------------------------------------------------------------------------------------------
  assign s2_set = s2_op_q.req.la[BankBits+:SetW];

  // The older operations in S3 that a hazard or a resource count looks at.
  assign s3_tag_op = (s3_op_q.kind == AXL_BANK_OP_REQ) || (s3_op_q.kind == AXL_BANK_OP_PF)
                  || (s3_op_q.kind == AXL_BANK_OP_MNT);
  assign s3_alloc  = s3_tag_op && s3_dec_q.alloc;
  assign s3_fill   = (s3_op_q.kind == AXL_BANK_OP_FILL);

  // Tag writes one and two cycles past S3: the set hazard covers them until they are visible.
  always_ff @(posedge clk_i or negedge rst_ni) begin : tagw_delay
    if (!rst_ni) begin
      s4_tagw_q <= 1'b0;
      s4_tset_q <= '0;
      s5_tagw_q <= 1'b0;
      s5_tset_q <= '0;
    end else begin
      s4_tagw_q <= s3_tagw_i;
      s4_tset_q <= s3_tset_i;
      s5_tagw_q <= s4_tagw_q;
      s5_tset_q <= s4_tset_q;
    end
  end

  // A replayed operation in S1 holds back the S2 operation only if it is the older one.
  assign s1_age_diff     = s2_op_q.age - s1_op_q.age;
  assign s1_older_replay = (s1_op_q.kind == AXL_BANK_OP_REQ) && s1_op_q.replayed
                        && (s1_age_diff != '0) && !s1_age_diff[AgeW-1];

  axl_bank_hazard #(
    .NumMshr(Cfg.num_mshr),
    .NumWb  (axl_wb_trk(Cfg)),
    .SetW   (SetW),
    .SetLsb (BankBits)
  ) u_hazard (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .s2_la_i      (s2_op_q.req.la),
    .s2_set_i     (s2_set),
    .s3_tagw_i    (s3_tagw_i),
    .s3_set_i     (s3_tset_i),
    .s4_tagw_i    (s4_tagw_q),
    .s4_set_i     (s4_tset_q),
    .s5_tagw_i    (s5_tagw_q),
    .s5_set_i     (s5_tset_q),
    .s3_bufw_i    (s3_tag_op && (s3_dec_q.wmb_ins || s3_dec_q.wb_write)),
    .s3_la_i      (s3_op_q.req.la),
    .s4_bufw_i    (s4_valid_i && (s4_i.wmb_ins || s4_i.wb_write)),
    .s4_la_i      (s4_i.req.la),
    .rq_match_i   (rq_match_i),
    .s1_replay_i  (s1_older_replay),
    .s1_la_i      (s1_op_q.req.la),
    .alloc_i      (s3_alloc),
    .alloc_la_i   (s3_op_q.req.la),
    .alloc_idx_i  (alloc_idx_i),
    .fill_i       (s3_fill),
    .free_i       (s3_free_i),
    .free_idx_i   (s3_op_q.mshr),
    .mshr_stat_i  (mshr_stat_i),
    .s3_tgt_add_i (s3_tag_op && s3_dec_q.tgt_add),
    .s3_tgt_idx_i (s3_dec_q.mshr_idx),
    .wb_valid_i   (wb_valid_i),
    .wb_la_i      (wb_la_i),
    .wb_issued_i  (wb_issued_i),
    .set_hazard_o (set_hazard),
    .order_hazard_o(order_hazard),
    .line_hazard_o(line_hazard),
    .mshr_match_o (mshr_match),
    .mshr_busy_o  (mshr_busy),
    .mshr_set_o   (mshr_set),
    .mshr_idx_o   (mshr_idx),
    .mshr_stat_o  (mshr_stat),
    .wb_match_o   (wb_match),
    .wb_issued_o  (wb_issued),
    .wb_idx_o     (wb_idx)
  );

  // A write must not pass an older read or atomic hit of its line that S4 may still retry on an
  // uncorrectable word: it would be performed before that access, and a retry of a clean line
  // would drop it. A younger atomic passes: it reads the same uncorrectable word in its S4 and
  // is retried behind the older access, having written nothing.
  assign s2_write  = (s2_op_q.kind == AXL_BANK_OP_REQ) && (s2_op_q.req.op == AXL_OP_WRITE);
  assign ue_hazard = s2_write
                  && ((s3_tag_op && s3_dec_q.ue_chk && (s3_op_q.req.la == s2_op_q.req.la))
                      || (s4_valid_i && s4_i.ue_chk && (s4_i.req.la == s2_op_q.req.la)));

  // A write must not change a set whose valid line a scrub in S3 or S4 has read: an
  // uncorrectable word found there arms the scrub follow-up, which must not act on newer data.
  assign scrub_hazard = s2_write
                     && ((s3_tag_op && s3_dec_q.scrub_line && (s3_op_q.mnt.set[SetW-1:0] == s2_set))
                         || (s4_valid_i && s4_i.scrub_fix && (s4_i.set == s2_set)));

  // ---------------------------------------------------------------------------------------------
  // Resources left after the allocations of the older operations in S3 and S4
  // ---------------------------------------------------------------------------------------------
  assign mshr_ok    = int'(mshr_free_cnt_i) > int'(s3_alloc);
  // Regulation of the S2 operation's partition: held (no new MSHR until its window allows), or
  // at its MSHR quota counting an allocation of the same partition in S3.
  assign bw_hold    = bw_hold_i[s2_op_q.req.part];
  assign bw_quota_ok = !at_quota_i[s2_op_q.req.part]
                    && !(s3_alloc && (s3_op_q.req.part == s2_op_q.req.part)
                         && near_quota_i[s2_op_q.req.part]);
  assign pf_mshr_ok = (int'(mshr_free_cnt_i) - int'(s3_alloc)) > int'(cfg_i.pf_mshr_reserve);
  assign wb_left    = int'(wb_free_cnt_i)
                    - int'(s3_tag_op && (s3_dec_q.evict || s3_dec_q.wb_write))
                    - int'(s3_fill_wb_i)
                    - int'(s4_valid_i && (s4_i.evict || s4_i.wb_write));
  // Demand replays win S0 over maintenance, and a clean of dirty lines waits for an entry almost
  // always: first come would starve the clean, an entry kept for it the misses beside it. The
  // last entry left goes to the two classes in turn while both want one. Within the demand
  // class the entries go to the oldest waiting operations: those older than the S2 operation
  // that are parked in the replay queue or on their way from it (the queue's count, made
  // against this operation's age while it was in S1 and registered, so no compare lies on the
  // decision path), and the one the last S2 decision parked, if older (registered here).
  always_ff @(posedge clk_i or negedge rst_ni) begin : wb_park_reg
    if (!rst_ni) begin
      s3_wb_park_q <= 1'b0;
    end else begin
      s3_wb_park_q <= rq_push_o && (s2_dec.wait_ev == AXL_WAIT_WB) && s1_age_diff[AgeW-1];
    end
  end

  assign wb_older = rq_wb_older_i + (AXL_WB_TRK_IDX_W + 1)'(s3_wb_park_q);
  assign wb_left_cnt = (wb_left > 0) ? (AXL_WB_TRK_IDX_W + 1)'(wb_left) : '0;

  axl_bank_wb_share u_wb_share (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wb_left_i  (wb_left_cnt),
    .dem_wait_i (rq_wb_wait_i),
    .mnt_wait_i (mnt_wb_wait_i),
    .dem_older_i(wb_older),
    .dem_pf_i   (s2_op_q.kind == AXL_BANK_OP_PF),
    .dem_claim_i(s2_wb_claim_q),
    .dem_park_i (rq_push_o && (s2_dec.wait_ev == AXL_WAIT_WB)),
    .dem_take_i (((s2_op_q.kind == AXL_BANK_OP_REQ) || (s2_op_q.kind == AXL_BANK_OP_PF))
                 && (s2_dec.evict || s2_dec.wb_write)),
    .mnt_take_i (s2_mnt && s2_mnt_dec.evict),
    .dem_ok_o   (wb_ok_dem),
    .mnt_ok_o   (wb_ok_mnt),
    .wake_o     (wb_wake_o)
  );
  assign wmb_ok     = (int'(wmb_free_i) - int'(s3_tag_op && s3_dec_q.wmb_ins)
                       - int'(s4_valid_i && s4_i.wmb_ins) - int'(s3_tag_op && s3_dec_q.at_op)
                       - int'(at_pend_i)) >= 1;

  // ---------------------------------------------------------------------------------------------
  // Tag check, compare and decision
  // ---------------------------------------------------------------------------------------------
  axl_bank_tag_check #(
    .Cfg(Cfg)
  ) u_check (
    .cfg_i            (cfg_i),
    .op_req_i         (s2_op_q.kind == AXL_BANK_OP_REQ),
    .op_pf_i          (s2_op_q.kind == AXL_BANK_OP_PF),
    .op_mnt_i         (s2_mnt),
    .req_i            (s2_op_q.req),
    .wmask_i          ((s2_op_q.req.op == AXL_OP_WRITE) ? s2_wmask_i : '0),
    .ue_i             (s2_op_q.ue),
    .tag_cw_i         (s2_tag_q),
    .hit_vec_o        (hit_vec),
    .pwr_way_on_i     (pwr_way_on_i),
    .allowed_o        (allowed_o),
    .plru_victim_i    (plru_victim_i),
    .set_hazard_i     (set_hazard || at_set_lock_i),
    .order_hazard_i   (order_hazard),
    .line_hazard_i    (line_hazard || ue_hazard || scrub_hazard),
    .lock_hazard_i    (at_line_lock_i),
    .mshr_match_i     (mshr_match),
    .mshr_busy_i      (mshr_busy),
    .mshr_stat_i      (mshr_stat),
    .wb_match_i       (wb_match),
    .wb_issued_i      (wb_issued),
    .excl_ok_i        (excl_ok),
    .mshr_ok_i        (mshr_ok),
    .pf_mshr_ok_i     (pf_mshr_ok),
    .bw_hold_i        (bw_hold),
    .bw_quota_ok_i    (bw_quota_ok),
    .wb_ok_i          (wb_ok_dem),
    .wmb_ok_i         (wmb_ok),
    .replay_o         (s2_dec.replay),
    .wait_o           (s2_dec.wait_ev),
    .excl_fail_o      (excl_fail),
    .way_o            (s2_dec.way),
    .data_rd_o        (s2_dec.data_rd),
    .data_wr_o        (s2_dec.data_wr),
    .data_wword_o     (s2_dec.wword),
    .tag_we_o         (s2_dec.tag_we),
    .tag_wentry_o     (s2_dec.tag_wentry),
    .alloc_o          (s2_dec.alloc),
    .alloc_allocate_o (s2_dec.allocate),
    .alloc_full_line_o(s2_dec.full_line),
    .alloc_tgt_o      (s2_dec.tgt),
    .evict_o          (s2_dec.evict),
    .victim_tag_o     (s2_dec.victim_tag),
    .wmb_inv_o        (s2_dec.wmb_inv),
    .wb_write_o       (s2_dec.wb_write),
    .wb_merge_o       (s2_dec.wb_merge),
    .wmb_ins_o        (s2_dec.wmb_ins),
    .tgt_add_o        (s2_dec.tgt_add),
    .tgt_merge_o      (s2_dec.tgt_merge),
    .mshr_rsp_o       (s2_dec.mshr_rsp),
    .rsp_rd_o         (s2_dec.rsp_rd),
    .rsp_ack_o        (s2_dec.rsp_ack),
    .resp_o           (s2_dec.resp),
    .plru_upd_o       (s2_dec.plru_upd),
    .way_valid_o      (way_valid),
    .tag_ue_o         (s2_dec.tag_ue),
    .tag_lost_o       (s2_dec.tag_lost),
    .tag_ce_o         (s2_dec.tag_ce),
    .err_way_o        (s2_dec.err_way),
    .err_synd_o       (s2_dec.err_synd),
    .evt_hit_o        (s2_dec.evt_hit),
    .evt_miss_o       (s2_dec.evt_miss),
    .evt_pf_hit_o     (s2_dec.evt_pf_hit),
    .evt_pf_late_o    (s2_dec.evt_pf_late),
    .at_op_o          (s2_dec.at_op),
    .ue_chk_o         (s2_dec.ue_chk),
    .ue_dirty_o       (s2_dec.ue_dirty),
    .ue_keep_o        (ue_keep),
    .vic_poison_o     (s2_dec.vic_poison),
    .mnt_own_o        (mnt_own),
    .pf_drop_o        (pf_drop),
    .pf_again_o       (pf_again_o)
  );
  assign s2_dec.wb_idx   = wb_idx;
  assign s2_dec.scrub_line = 1'b0;
  assign s2_dec.mshr_idx = mshr_idx;

  // ---------------------------------------------------------------------------------------------
  // Maintenance operations: scope, waits and action (the tag check's decision where it found a
  // set hazard or a tag error); replays go to the maintenance replay queue
  // ---------------------------------------------------------------------------------------------
  assign s2_mnt = (s2_op_q.kind == AXL_BANK_OP_MNT);

  axl_bank_mnt_check #(
    .Cfg  (Cfg),
    .dec_t(dec_t)
  ) u_mnt_check (
    .cfg_i      (cfg_i),
    .op_mnt_i   (s2_mnt),
    .mnt_i      (s2_op_q.mnt),
    .tag_cw_i   (s2_tag_q),
    .tc_dec_i   (s2_dec),
    .tc_own_i   (mnt_own),
    .mshr_line_i(mshr_match),
    .mshr_set_i (mshr_set),
    .at_pend_i  (at_pend_i),
    .wb_ok_i    (wb_ok_mnt),
    .fix_ok_i   (fix_ok_i),
    .pwr_way_on_i(pwr_way_on_i),
    .pwr_wake_o (mnt_wake),
    .dec_o      (s2_mnt_dec),
    .wait_o     (s2_mnt_wait)
  );

  // a scrub never replays: one that meets a hazard is dropped (the next pass checks the way)
  assign mnt_push_o = s2_mnt && s2_mnt_dec.replay && (s2_op_q.mnt.kind != AXL_BANK_MNT_SCRUB);
  assign mnt_wait_o = s2_mnt_wait;
  // the scrub follow-up is armed again instead
  assign fix_s2_o    = s2_mnt && (s2_op_q.mnt.kind == AXL_BANK_MNT_SCRUB)
                    && (s2_op_q.mnt.sel == AXL_MNT_BY_LINE);
  assign fix_rearm_o = fix_s2_o && s2_mnt_dec.replay;

  assign rq_push_o = (s2_op_q.kind == AXL_BANK_OP_REQ) && s2_dec.replay;
  assign rq_wait_o = s2_dec.wait_ev;

  // Wake requests: a demand access parked on a way that is not on, a clean of a dirty line in
  // one (registered by the bank).
  assign pwr_wake_req_o = ((rq_push_o && (s2_dec.wait_ev == AXL_WAIT_PWR)) ? (hit_vec &
                          ~pwr_way_on_i) : '0) | (mnt_push_o ? mnt_wake : '0);
  // The retry flags are kept only as the tag check says; the refill error flag of an atomic is
  // kept on every replay (only a hazard replays such an atomic, which then answers the error).
  always_comb begin : replay_flags
    rq_ue_o           = ue_keep ? s2_op_q.ue : '0;
    rq_ue_o.fill_err  = s2_op_q.ue.fill_err;
    rq_ue_o.fill_resp = s2_op_q.ue.fill_resp;
  end

  // Exclusive reservations, updated by the demand operation performed in S2.
  assign s2_done = (s2_op_q.kind == AXL_BANK_OP_REQ) && !s2_dec.replay;
  assign line_wr_o = s2_done && ((s2_op_q.req.op == AXL_OP_WRITE) || s2_dec.at_op);

  axl_bank_excl #(
    .NumPorts(Cfg.num_ports)
  ) u_excl (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .port_i(s2_op_q.req.port),
    .slot_i(s2_op_q.req.excl_slot),
    .la_i  (s2_op_q.req.la),
    .ok_o  (excl_ok),
    .set_i (s2_done && (s2_op_q.req.op == AXL_OP_READ) && s2_op_q.req.excl),
    .set_err_i(axl_resp_is_err(s2_dec.resp)),
    .set_pend_i(s2_dec.alloc || s2_dec.tgt_add || s2_dec.mshr_rsp),
    .clr_i (s2_done && (((s2_op_q.req.op == AXL_OP_WRITE) && !excl_fail) || s2_dec.at_op)),
    .fill_i    (s3_free_i),
    .fill_err_i(s3_fill_err_i),
    .fill_la_i (s3_fill_la_i)
  );

  // ---------------------------------------------------------------------------------------------
  // S3 stage registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : s3_ctrl
    if (!rst_ni) begin
      s3_op_q  <= '0;
      s3_dec_q <= '0;
    end else begin
      s3_op_q  <= s2_op_q;
      s3_dec_q <= s2_mnt ? s2_mnt_dec : s2_dec;
    end
  end

  assign s3_op_o    = s3_op_q;
  assign s3_dec_o   = s3_dec_q;

  // The state of the S3 operation's set after its tag writes: the written ways by their new
  // entries, the others as S2 checked them (an uncorrectable entry is always written, so the
  // state it lost is never read). Used only with a tag write, which follows a check of the
  // whole set without a set hazard, so the ways not written are current.
  // verilator lint_off UNUSEDSIGNAL
  // Reason: only the valid bit of the entry is read.
  function automatic logic entry_valid(logic [EntW-1:0] entry);
    axl_line_state_t st;
    st = axl_line_state_t'(entry[AXL_STATE_W-1:0]);
    return st.valid;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin : s3_way_state
    if ((s2_op_q.kind == AXL_BANK_OP_REQ) || (s2_op_q.kind == AXL_BANK_OP_PF) || s2_mnt) begin
      s3_way_valid_q <= way_valid;
    end
  end

  always_comb begin : s3_set_state
    s3_set_valid_o = 1'b0;
    for (int w = 0; w < int'(Ways); w++) begin
      if (s3_dec_q.tag_we[w] ? entry_valid(s3_dec_q.tag_wentry[w]) : s3_way_valid_q[w]) begin
        s3_set_valid_o = 1'b1;
      end
    end
  end

  // The hazards and resource counts read only the buffer writes and the line of the S4 record.
  logic unused_fields;
  assign unused_fields = ^{s4_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // At most one valid way of the set holds the line (tag entries of a demand or prefetch).
  `AXL_ASSERT(a_hit_onehot0,
              (s2_op_q.kind == AXL_BANK_OP_REQ) || (s2_op_q.kind == AXL_BANK_OP_PF) |-> $onehot0
              (hit_vec), clk_i, rst_ni)
  // No prefetch is lost to a resource shortage: a prefetch in S2 is allocated, dropped because
  // its line is resident or in flight (or its partition has no cache way), or given back.
  logic                      s2_pf;        // assertion terms
  logic [AXL_MSHR_IDX_W:0]   pf_rsv;
  assign s2_pf  = (s2_op_q.kind == AXL_BANK_OP_PF);
  assign pf_rsv = cfg_i.pf_mshr_reserve;
  `AXL_ASSERT(a_pf_outcome, s2_pf |-> $onehot({s2_dec.alloc, pf_drop, pf_again_o}), clk_i, rst_ni)
  // The admission at S0 counted every allocation ahead of the prefetch: its MSHR above the
  // reserve is there (unless the reserve register changed meanwhile).
  `AXL_ASSERT(a_pf_mshr_admitted, s2_pf && $stable(pf_rsv) && (pf_rsv == $past(pf_rsv, 2)
                                  ) |-> pf_mshr_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_pf_again_kind, pf_again_o |-> (s2_op_q.kind == AXL_BANK_OP_PF), clk_i, rst_ni)
  // A replay woken from a wait for an eviction entry reaches S2 as a replayed demand operation.
  `AXL_ASSERT(a_wb_claim_kind,
              s2_wb_claim_q |-> (s2_op_q.kind == AXL_BANK_OP_REQ) && s2_op_q.replayed, clk_i,
              rst_ni)

endmodule
