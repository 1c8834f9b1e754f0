// -----------------------------------------------------------------------------------------------
// axl_bank_tag_check -- stage S2 of the bank pipeline: tag check, compare and decision.
// Function : SECDED check of every way's tag entry in parallel with the raw compare (a way hits
//            only when its syndrome is zero); victim choice (allowed ways: the partition's mask
//            minus scratchpad ways and fill-pending ways; an invalid allowed way first, else
//            the pseudo-LRU way; none allowed makes the access non-allocating); then the
//            decision of a demand or prefetch operation from the hazards and resources found:
//            replay (with the event the replay waits for), respond, hit access, MSHR allocation
//            with victim rewrite and write-back, secondary access of a line with an MSHR (read
//            answered from its line buffer or recorded as a target, write merged into it,
//            prefetch dropped, atomic held until the FILL), non-allocating write-back, tag
//            corrections, atomics (performed on a hit with the line locked; a miss allocates an
//            MSHR with no target and replays), reads and atomics retried from S4 on an
//            uncorrectable data word (clean line invalidated, dirty line poisoned), atomics
//            woken by a failed refill (answered its error). This is the
//            bank's serialization point. Precedence: set hazard, tag UE, tag CE, order, line
//            and lock hazards, exclusive failure, MSHR of the line, hit or miss.
// Latency  : combinational (S2); the bank registers the decision into S3.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_tag_check
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t    Cfg  = AXL_CFG_GATEWAY,
  localparam int unsigned Ways = Cfg.num_ways,
  localparam int unsigned TagW = axl_tag_bits(Cfg),
  localparam int unsigned EntW = TagW + AXL_STATE_W,
  localparam int unsigned ChkW = axl_secded_check_w(EntW),
  localparam int unsigned CwW  = EntW + ChkW,
  localparam int unsigned WayW = axl_w(Ways)
) (
  input  axl_reg_cfg_t                cfg_i,
  // operation in S2
  input  logic                        op_req_i,     // demand request
  input  logic                        op_pf_i,      // prefetch
  input  logic                        op_mnt_i,     // maintenance (axl_bank_mnt_check decides)
  input  axl_req_t                    req_i,
  input  logic [AXL_LINE_BYTES-1:0]   wmask_i,
  input  axl_bank_ue_t                ue_i,         // retried on an uncorrectable data word
  // tag entries of the set (registered at the end of S1)
  input  logic [Ways-1:0][CwW-1:0]    tag_cw_i,
  output logic [Ways-1:0]             hit_vec_o,     // ways that hold the line (for checks)
  // way power gating: ways whose data RAMs may be accessed (a hit elsewhere waits for a wake)
  input  logic [Ways-1:0]             pwr_way_on_i,
  // pseudo-LRU victim over allowed_o
  output logic [Ways-1:0]             allowed_o,
  input  logic [WayW-1:0]             plru_victim_i,
  // hazards
  input  logic                        set_hazard_i,
  input  logic                        order_hazard_i, // older replay of the line queued
  input  logic                        line_hazard_i,
  input  logic                        lock_hazard_i,  // a write of the line of an atomic in S4
  // MSHR of the line
  input  logic                        mshr_match_i,
  input  logic                        mshr_busy_i,    // allocated or in its FILL in S3
  input  axl_mshr_stat_t              mshr_stat_i,
  input  logic                        wb_match_i,
  input  logic                        wb_issued_i,
  input  logic                        excl_ok_i,     // exclusive write finds its reservation
  // resources left after the operations in flight
  input  logic                        mshr_ok_i,
  input  logic                        pf_mshr_ok_i,
  input  logic                        bw_hold_i,     // the partition is held (hard limit)
  input  logic                        bw_quota_ok_i, // ... may take one more MSHR (quota)
  input  logic                        wb_ok_i,
  input  logic                        wmb_ok_i,
  // decision
  output logic                        replay_o,
  output axl_bank_wait_e              wait_o,        // event the replay waits for
  output logic                        excl_fail_o,   // exclusive write dropped (OKAY)
  output logic [WayW-1:0]             way_o,         // hit way or victim way
  output logic                        data_rd_o,     // S3 reads the line at way_o
  output logic                        data_wr_o,     // S3 writes whole words at way_o
  output logic [AXL_WORDS-1:0]        data_wword_o,
  output logic [Ways-1:0]             tag_we_o,
  output logic [Ways-1:0][EntW-1:0]   tag_wentry_o,
  output logic                        alloc_o,
  output logic                        alloc_allocate_o,
  output logic                        alloc_full_line_o,
  output axl_tgt_kind_e               alloc_tgt_o,
  output logic                        evict_o,       // dirty victim to the eviction buffer
  output logic [TagW-1:0]             victim_tag_o,
  output logic                        wmb_inv_o,     // victim location leaves the merge buffer
  output logic                        wb_write_o,    // non-allocating write-back
  output logic                        wb_merge_o,
  output logic                        wmb_ins_o,     // partial write merged in S4
  output logic                        tgt_add_o,     // read recorded as a target of the MSHR
  output logic                        tgt_merge_o,   // write merged into the MSHR line buffer
  output logic                        mshr_rsp_o,    // read answered from the MSHR line buffer
  output logic                        rsp_rd_o,
  output logic                        rsp_ack_o,
  output axl_resp_e                   resp_o,
  output logic                        plru_upd_o,
  output logic [Ways-1:0]             way_valid_o,   // cached ways valid as checked (no UE)
  output logic                        tag_ue_o,
  output logic                        tag_lost_o,    // an uncorrectable way read as valid, dirty
  output logic                        tag_ce_o,
  output logic [WayW-1:0]             err_way_o,
  output logic [AXL_SYND_W-1:0]       err_synd_o,
  output logic                        evt_hit_o,
  output logic                        evt_miss_o,
  output logic                        evt_pf_hit_o,  // first demand hit on a prefetched line
  output logic                        evt_pf_late_o, // demand access met a prefetch's MSHR
  output logic                        at_op_o,       // atomic performed (S3 to S5 line lock)
  // uncorrectable data: S4 retries this read or atomic hit if its line has such a word
  output logic                        ue_chk_o,
  output logic                        ue_dirty_o,    // the line hit is dirty
  output logic                        ue_keep_o,     // a replay keeps the retry flags
  output logic                        vic_poison_o,  // the line read in S3 is poisoned
  output logic                        mnt_own_o,     // maintenance: no set hazard, no tag error
  // prefetch not allocated: dropped (line resident, in flight, or no cache way in its
  // partition), or taken again (any other reason: hazard, tag error, no free way or resource)
  output logic                        pf_drop_o,
  output logic                        pf_again_o
);

  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned BankBits = axl_bank_bits(Cfg);

  `AXL_ELAB_CHECK(g_chk_tag, TagW <= AXL_MAX_TAG_W, "axl_bank_tag_check: tag too wide")
  `AXL_ELAB_CHECK(g_chk_synd, ChkW <= AXL_SYND_W, "axl_bank_tag_check: syndrome too wide")

  logic [Ways-1:0][EntW-1:0]  corr;
  logic [Ways-1:0][ChkW-1:0]  synd;
  logic [Ways-1:0]            ce_raw;
  logic [Ways-1:0]            ue_raw;
  axl_line_state_t [Ways-1:0] st;
  axl_line_state_t [Ways-1:0] corr_st;  // line state after correction
  logic [Ways-1:0][TagW-1:0]  tg;
  logic [Ways-1:0]            sp_mask;
  logic [Ways-1:0]            alloc_off;
  logic [Ways-1:0]            ok;
  logic [Ways-1:0]            ce_m;
  logic [Ways-1:0]            ue_m;
  logic [Ways-1:0]            hit_vec;
  logic [Ways-1:0]            pend_vec;
  logic [Ways-1:0]            free_vec;
  logic [Ways-1:0]            ue_valid;
  logic [Ways-1:0]            ue_dirty;
  logic [TagW-1:0]            req_tag;
  logic [WayW-1:0]            hit_way;
  logic                       hit_any;
  logic [WayW-1:0]            free_way;
  logic                       free_any;
  logic [WayW-1:0]            victim;
  logic [WayW-1:0]            ue_way;
  logic                       ue_any;
  logic [WayW-1:0]            ce_way;
  logic                       ce_any;
  logic [AXL_WORDS-1:0]       part_word;
  logic [AXL_WORDS-1:0]       full_word;
  logic                       any_partial;
  logic                       full_line;
  logic                       is_rd;
  logic                       is_wr;
  logic                       is_at;
  logic                       at_ret;
  logic                       allocate;
  logic                       victim_dirty;
  logic                       part_ways_any;  // the partition has a way outside the scratchpad
  logic                       at_no_way;      // atomic miss with no way free to take now
  logic                       ue_done;        // a retry flag was acted on
  axl_line_state_t            hit_st;
  axl_line_state_t            vic_st;
  axl_line_state_t            new_st;

  for (genvar w = 0; w < int'(Ways); w++) begin : g_way
    axl_secded_dec #(
      .DataW(EntW)
    ) u_dec (
      .code_i    (tag_cw_i[w]),
      .data_o    (corr[w]),
      .syndrome_o(synd[w]),
      .ce_o      (ce_raw[w]),
      .ue_o      (ue_raw[w])
    );
    // raw fields: used only where the syndrome is zero, so the compare runs beside the check
    assign st[w] = axl_line_state_t'(tag_cw_i[w][AXL_STATE_W-1:0]);
    assign tg[w] = tag_cw_i[w][EntW-1:AXL_STATE_W];
    assign corr_st[w] = axl_line_state_t'(corr[w][AXL_STATE_W-1:0]);
    // scratchpad ways are the top cfg_i.sp_ways ways
    assign sp_mask[w] = (w + int'(cfg_i.sp_ways)) >= int'(Ways);
    // ways leaving the cache for the scratchpad: still hit and cleaned, never allocated
    assign alloc_off[w] = (w + int'(cfg_i.sp_alloc_off)) >= int'(Ways);
  end

  assign req_tag = req_i.la[BankBits+SetBits+:TagW];

  always_comb begin : way_vectors
    for (int w = 0; w < int'(Ways); w++) begin
      ok[w]        = !ce_raw[w] && !ue_raw[w];
      ce_m[w]      = ce_raw[w] && !sp_mask[w];
      ue_m[w]      = ue_raw[w] && !sp_mask[w];
      ue_valid[w]  = ue_m[w] && st[w].valid;
      ue_dirty[w]  = st[w].dirty;
      hit_vec[w]   = ok[w] && st[w].valid && (tg[w] == req_tag) && !sp_mask[w];
      pend_vec[w]  = ok[w] && st[w].fill_pending && (tg[w] == req_tag) && !sp_mask[w];
      allowed_o[w] = cfg_i.part_way_mask[req_i.part][w] && !sp_mask[w] && !alloc_off[w]
                  && !(ok[w] && st[w].fill_pending);
      free_vec[w]  = allowed_o[w] && ok[w] && !st[w].valid;
      // the state of a way after a correction; an uncorrectable way is always written invalid
      way_valid_o[w] = !ue_raw[w] && !sp_mask[w] && corr_st[w].valid;
    end
  end

  axl_prio_enc #(
    .N(Ways)
  ) u_hit_enc (
    .req_i  (hit_vec),
    .idx_o  (hit_way),
    .valid_o(hit_any)
  );

  axl_prio_enc #(
    .N(Ways)
  ) u_free_enc (
    .req_i  (free_vec),
    .idx_o  (free_way),
    .valid_o(free_any)
  );

  axl_prio_enc #(
    .N(Ways)
  ) u_ue_enc (
    .req_i  (ue_m),
    .idx_o  (ue_way),
    .valid_o(ue_any)
  );

  axl_prio_enc #(
    .N(Ways)
  ) u_ce_enc (
    .req_i  (ce_m),
    .idx_o  (ce_way),
    .valid_o(ce_any)
  );

  assign hit_vec_o = hit_vec;

  assign victim   = free_any ? free_way : plru_victim_i;
  assign hit_st   = st[hit_way];
  assign vic_st   = st[victim];
  assign err_way_o  = ue_any ? ue_way : ce_way;
  assign err_synd_o = AXL_SYND_W'(synd[err_way_o]);
  assign victim_tag_o = tg[victim];

  always_comb begin : write_shape
    for (int w = 0; w < int'(AXL_WORDS); w++) begin
      full_word[w] = &wmask_i[8*w +: 8];
      part_word[w] = (|wmask_i[8*w +: 8]) && !full_word[w];
    end
  end
  assign any_partial = |part_word;
  assign full_line   = &wmask_i;
  assign is_rd  = (req_i.op == AXL_OP_READ) || op_pf_i;
  assign is_wr  = (req_i.op == AXL_OP_WRITE) && op_req_i;
  assign is_at  = (req_i.op == AXL_OP_ATOMIC) && op_req_i;
  assign at_ret = axl_atop_type(req_i.atop) != AXL_ATOP_STORE;
  // An exclusive write that misses is written back at once, so its EXOKAY comes from S4. An
  // atomic always fetches its line (it is performed only as a hit).
  assign allocate     = (|allowed_o) && (op_pf_i || req_i.alloc || is_at) && !(is_wr && req_i.excl);
  assign victim_dirty = allocate && vic_st.valid && vic_st.dirty;
  assign part_ways_any = |(cfg_i.part_way_mask[req_i.part][Ways-1:0] & ~sp_mask);
  assign at_no_way     = is_at && !allocate;

  always_comb begin : decide
    replay_o          = 1'b0;
    wait_o            = mshr_match_i ? AXL_WAIT_FILL : AXL_WAIT_NONE;
    excl_fail_o       = 1'b0;
    way_o             = hit_way;
    data_rd_o         = 1'b0;
    data_wr_o         = 1'b0;
    data_wword_o      = full_word;
    tag_we_o          = '0;
    tag_wentry_o      = corr;
    alloc_o           = 1'b0;
    alloc_allocate_o  = allocate;
    alloc_full_line_o = 1'b0;
    alloc_tgt_o       = (op_pf_i || is_at) ? AXL_TGT_NONE
                                         : (is_wr ? AXL_TGT_WRITE : AXL_TGT_READ);
    evict_o           = 1'b0;
    wmb_inv_o         = 1'b0;
    wb_write_o        = 1'b0;
    wb_merge_o        = 1'b0;
    wmb_ins_o         = 1'b0;
    tgt_add_o         = 1'b0;
    tgt_merge_o       = 1'b0;
    mshr_rsp_o        = 1'b0;
    evt_pf_late_o     = 1'b0;
    rsp_rd_o          = 1'b0;
    rsp_ack_o         = 1'b0;
    resp_o            = AXL_RESP_OKAY;
    plru_upd_o        = 1'b0;
    tag_ue_o          = 1'b0;
    tag_lost_o        = 1'b0;
    tag_ce_o          = 1'b0;
    evt_hit_o         = 1'b0;
    evt_miss_o        = 1'b0;
    evt_pf_hit_o      = 1'b0;
    at_op_o           = 1'b0;
    ue_chk_o          = 1'b0;
    ue_done           = 1'b0;
    mnt_own_o         = 1'b0;
    new_st            = hit_st;
    if (!(op_req_i || op_pf_i || op_mnt_i)) begin
      // not a tag-checked operation
    end else if (set_hazard_i) begin
      // the tag read missed an older write of this set: nothing decided from it
      replay_o = op_req_i || op_mnt_i;
      wait_o   = AXL_WAIT_NONE;
    end else if (req_i.scratch && op_req_i) begin
      way_o = req_i.sp_way[WayW-1:0];
      if (order_hazard_i) begin
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_ORDER;
      end else if (line_hazard_i) begin
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_NONE;
      end else if (lock_hazard_i) begin
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_LOCK;
      end else if (((is_wr && any_partial) || is_at) && !wmb_ok_i) begin
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_WMB;
      end else if (is_at) begin
        // scratchpad atomic: performed in place (no tag, so the line lock alone holds others)
        rsp_ack_o = 1'b1;
        rsp_rd_o  = at_ret;
        data_rd_o = 1'b1;
        at_op_o   = 1'b1;
      end else if (is_wr && req_i.excl && !excl_ok_i) begin
        // exclusive write without its reservation: not performed, like a cached one
        excl_fail_o = 1'b1;
        rsp_ack_o   = 1'b1;
      end else if (is_wr) begin
        rsp_ack_o = 1'b1;
        resp_o    = req_i.excl ? AXL_RESP_EXOKAY : AXL_RESP_OKAY;
        data_rd_o = any_partial;
        wmb_ins_o = any_partial;
        data_wr_o = !any_partial;
      end else begin
        rsp_rd_o  = 1'b1;
        data_rd_o = 1'b1;
      end
    end else if (ue_any) begin
      // uncorrectable tag: invalidate those ways, correct the others, error to the access
      tag_ue_o    = 1'b1;
      // the raw state bits are all that is left of the entry: a dirty line is reported lost
      tag_lost_o  = |(ue_valid & ue_dirty);
      tag_we_o    = ue_m | ce_m;
      for (int w = 0; w < int'(Ways); w++) begin
        if (ue_m[w]) begin
          tag_wentry_o[w] = '0;
        end
      end
      rsp_rd_o  = op_req_i && (is_rd || (is_at && at_ret));
      rsp_ack_o = is_wr || is_at;
      resp_o    = op_mnt_i ? AXL_RESP_OKAY : AXL_RESP_SLVERR;
      replay_o  = op_mnt_i;
    end else if (ce_any) begin
      // correctable tag: write the corrected entries back, decide again after the replay
      tag_ce_o = 1'b1;
      tag_we_o = ce_m;
      replay_o = op_req_i || op_mnt_i;
      wait_o   = AXL_WAIT_NONE;
    end else if (op_mnt_i) begin
      // a maintenance operation on error-free entries: decided by axl_bank_mnt_check
      mnt_own_o = 1'b1;
    end else if (order_hazard_i) begin
      // an older access of the line waits in the replay queue: queue behind it
      replay_o = op_req_i;
      wait_o   = AXL_WAIT_ORDER;
    end else if (line_hazard_i) begin
      replay_o = op_req_i;
      wait_o   = AXL_WAIT_NONE;
    end else if (lock_hazard_i) begin
      // a write of the line of an atomic in S4: parked until the line unlocked event
      replay_o = op_req_i;
      wait_o   = AXL_WAIT_LOCK;
    end else if (is_at && ue_i.fill_err) begin
      // atomic whose line's refill failed downstream: answered with the refill's response and
      // not performed, whatever the line's state now (fetching it again could fail forever)
      rsp_ack_o = 1'b1;
      rsp_rd_o  = at_ret;
      resp_o    = ue_i.fill_resp;
    end else if (is_wr && req_i.excl && !excl_ok_i) begin
      // exclusive write without its reservation: not performed
      excl_fail_o = 1'b1;
      rsp_ack_o   = 1'b1;
    end else if (mshr_match_i || (|pend_vec)) begin
      // The line has an outstanding refill: the MSHR is its point of coherence until the FILL.
      if (op_pf_i) begin
        // prefetch of a line in flight: dropped
      end else if (mshr_busy_i || !mshr_match_i) begin
        // entry allocated or filled in S3 (state not settled): again next cycle
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_NONE;
      end else if (is_at) begin
        // an atomic is never a target: it is performed on the line once the FILL wrote it
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_FILL;
      end else if (is_rd) begin
        if (&mshr_stat_i.half_in) begin
          // the whole line is in the buffer: answered in S4 like a hit
          rsp_rd_o      = 1'b1;
          mshr_rsp_o    = 1'b1;
          evt_pf_late_o = mshr_stat_i.prefetch;
        end else if (mshr_stat_i.slots_free != '0) begin
          tgt_add_o     = 1'b1;
          evt_pf_late_o = mshr_stat_i.prefetch;
        end else begin
          replay_o = 1'b1;
          wait_o   = AXL_WAIT_SLOT;
        end
      end else begin
        // a write merges into the line buffer and is acknowledged at once, also while read
        // targets wait (a target's FWD after the merge returns the write's bytes)
        tgt_merge_o   = 1'b1;
        rsp_ack_o     = 1'b1;
        resp_o        = req_i.excl ? AXL_RESP_EXOKAY : AXL_RESP_OKAY;
        evt_pf_late_o = mshr_stat_i.prefetch;
      end
    end else if (hit_any) begin
      if (op_pf_i) begin
        // prefetch of a resident line: dropped
      end else if (|(hit_vec & ~pwr_way_on_i)) begin
        // the line is in a way whose data RAMs are not on (retention): parked until a way
        // returns to ON; the bank raises the way's wake request
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_PWR;
      end else if (ue_i.retry && !hit_st.poisoned && !ue_i.dirty) begin
        // retried on an uncorrectable word of a clean line: invalidate the way and replay, so
        // that the next pass fetches the line from memory (the bad data is never returned)
        ue_done     = 1'b1;
        replay_o    = 1'b1;
        wait_o      = AXL_WAIT_NONE;
        tag_we_o[hit_way]     = 1'b1;
        tag_wentry_o[hit_way] = '0;
      end else if (ue_i.retry && !hit_st.poisoned) begin
        // retried on an uncorrectable word of a dirty line: the line becomes poisoned and the
        // access answers SLVERR without reading the array again (the error is counted once)
        ue_done         = 1'b1;
        rsp_rd_o        = is_rd || at_ret;
        rsp_ack_o       = is_at;
        resp_o          = AXL_RESP_SLVERR;
        new_st.poisoned = 1'b1;
        tag_we_o[hit_way]     = 1'b1;
        tag_wentry_o[hit_way] = {tg[hit_way], new_st};
      end else if (is_at && hit_st.poisoned) begin
        // atomic on a poisoned line: not performed; the line goes out as a read of it would
        rsp_ack_o = 1'b1;
        rsp_rd_o  = at_ret;
        resp_o    = AXL_RESP_SLVERR;
        data_rd_o = at_ret;
      end else if (((is_wr && any_partial) || is_at) && !wmb_ok_i) begin
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_WMB;
      end else if (is_at) begin
        // atomic hit: the line is read in S3, returned in S4 and its result written into the
        // merge buffer after S4 (the atomic unit's locks hold back what would miss it); the
        // line becomes dirty.
        plru_upd_o        = 1'b1;
        evt_hit_o         = 1'b1;
        evt_pf_hit_o      = hit_st.prefetched;
        rsp_ack_o         = 1'b1;
        rsp_rd_o          = at_ret;
        data_rd_o         = 1'b1;
        at_op_o           = 1'b1;
        ue_chk_o          = 1'b1;
        new_st.prefetched = 1'b0;
        new_st.dirty      = 1'b1;
        tag_we_o[hit_way] = !hit_st.dirty || hit_st.prefetched;
        tag_wentry_o[hit_way] = {tg[hit_way], new_st};
      end else begin
        plru_upd_o   = 1'b1;
        evt_hit_o    = 1'b1;
        evt_pf_hit_o = hit_st.prefetched;
        new_st.prefetched = 1'b0;
        if (is_wr) begin
          rsp_ack_o = 1'b1;
          resp_o    = req_i.excl ? AXL_RESP_EXOKAY : AXL_RESP_OKAY;
          data_rd_o = any_partial;
          wmb_ins_o = any_partial;
          data_wr_o = !any_partial;
          new_st.dirty = 1'b1;
          if (full_line) begin
            new_st.poisoned = 1'b0;
          end
          tag_we_o[hit_way] = !hit_st.dirty || hit_st.prefetched || (full_line && hit_st.poisoned);
        end else begin
          rsp_rd_o = 1'b1;
          resp_o   = hit_st.poisoned ? AXL_RESP_SLVERR : AXL_RESP_OKAY;
          data_rd_o = 1'b1;
          ue_chk_o  = !hit_st.poisoned;
          tag_we_o[hit_way] = hit_st.prefetched;
        end
        tag_wentry_o[hit_way] = {tg[hit_way], new_st};
      end
    end else begin
      // miss
      way_o = victim;
      if (is_wr && !allocate) begin
        if ((wb_match_i && wb_issued_i) || !wb_ok_i) begin
          replay_o = 1'b1;
          wait_o   = AXL_WAIT_WB;
        end else begin
          wb_write_o = 1'b1;
          wb_merge_o = wb_match_i;
          rsp_ack_o  = 1'b1;
          resp_o     = req_i.excl ? AXL_RESP_EXOKAY : AXL_RESP_OKAY;
          evt_miss_o = 1'b1;
        end
      end else if (op_pf_i && !(allocate && pf_mshr_ok_i && !bw_hold_i && bw_quota_ok_i
                                && (!victim_dirty || wb_ok_i))) begin
        // prefetch without an allowed way, spare MSHR (its partition held or at its quota
        // counts as none) or eviction entry: dropped
      end else if (is_at && !allocate && !part_ways_any) begin
        // atomic of a partition without a cache way: the line cannot be fetched
        rsp_ack_o  = 1'b1;
        rsp_rd_o   = at_ret;
        resp_o     = AXL_RESP_SLVERR;
        evt_miss_o = 1'b1;
      end else if (!op_pf_i && bw_hold_i) begin
        // bandwidth regulation, hard limit: the partition allocates no new MSHR; parked until
        // its partition is no longer held (a new window); hits and secondaries are not held
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_WIN;
      end else if (!op_pf_i && !bw_quota_ok_i) begin
        // the partition holds its MSHR quota in this bank: parked until one of them is freed
        replay_o = 1'b1;
        wait_o   = AXL_WAIT_QUOTA;
      end else if (!op_pf_i && (!(mshr_ok_i && (!victim_dirty || wb_ok_i)) || at_no_way)) begin
        // (an atomic also waits while every way it may take is reserved by a refill: a FILL,
        // which frees its MSHR, releases one)
        replay_o = 1'b1;
        wait_o   = (mshr_ok_i && !at_no_way) ? AXL_WAIT_WB : AXL_WAIT_MSHR;
      end else begin
        alloc_o           = 1'b1;
        alloc_full_line_o = is_wr && full_line;
        evt_miss_o        = op_req_i;
        // an atomic fetches the line (MSHR with no target) and replays until it hits
        replay_o          = is_at;
        // a write's bytes are in the MSHR line buffer from here: acknowledged at once
        rsp_ack_o         = is_wr;
        if (allocate) begin
          evict_o     = victim_dirty;
          data_rd_o   = victim_dirty;
          wmb_inv_o   = 1'b1;
          tag_we_o[victim] = 1'b1;
          tag_wentry_o[victim] = {req_tag, axl_line_state_t'{
            valid: 1'b0, dirty: 1'b0, fill_pending: 1'b1, poisoned: 1'b0, prefetched: 1'b0,
            part: req_i.part}};
        end
      end
    end
  end

  // A prefetch is dropped only on a decision from error-free tags without a hazard: its line is
  // resident or has a refill in flight, or its partition has no cache way at all. Whatever
  // else keeps it from allocating (a hazard, a tag error, every allowed way fill-pending, no
  // MSHR above the reserve or no eviction entry for a dirty victim) gives it back to the bank's
  // prefetch admission, which issues it again: a bank that took a prefetch never loses it.
  assign pf_drop_o  = op_pf_i && !set_hazard_i && !ue_any && !ce_any && !order_hazard_i
                   && !line_hazard_i && !lock_hazard_i
                   && (mshr_match_i || (|pend_vec) || hit_any || !part_ways_any);
  assign pf_again_o = op_pf_i && !alloc_o && !pf_drop_o;

  // A replay keeps the retry flags only while the line is resident and not being fetched, and
  // they were not acted on: a line fetched again is new data.
  assign ue_keep_o    = ue_i.retry && replay_o && hit_any && !mshr_match_i && !(|pend_vec)
                     && !ue_done;
  assign ue_dirty_o   = hit_st.dirty;
  // The line S3 reads is poisoned: the hit line, else the victim (its error was counted when
  // the line was poisoned, so S4 reports nothing found in it again)
  assign vic_poison_o = (op_req_i || op_pf_i) && !req_i.scratch
                     && (hit_any ? hit_st.poisoned : vic_st.poisoned);

  // Fields of the request, the configuration, the victim state and the MSHR state that S2 does
  // not read (a write merges whether or not read targets wait).
  logic unused_inputs;
  assign unused_inputs = ^{req_i, cfg_i, vic_st, mshr_stat_i.rd_pend};

endmodule
