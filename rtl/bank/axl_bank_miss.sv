// -----------------------------------------------------------------------------------------------
// axl_bank_miss -- miss handling of one bank: S3's MSHR side, the MSHR file, the eviction buffer.
// Function : S3 (axl_bank_s3) allocates MSHRs for misses, records secondary targets and merges,
//            performs or retries FILLs (tag and line write to the arrays) and registers the S4
//            record; the MSHR file (axl_mshr_file) holds the misses, requests refills, takes fill
//            beats and offers FWD and FILL operations to S0; the eviction buffer
//            (axl_evict_buf) holds victims and write-backs from S4 until their B. Also the
//            eviction-entry room of a FILL, the tracker status for the maintenance engine and
//            the prefetch pause on the MSHR reserve. The MSHR file's fill bypass (the critical
//            half of a primary read) goes to the read data queue beside S4. The entry state
//            passed to S2 has the read order applied: while a read target of an entry waits (or
//            S3 records one), no half counts as in and, with the whole line in, no target slot
//            as free, so S2 answers no younger read from the line buffer before that target.
// Latency  : as the sub-blocks: S3 combinational with the S4 record registered; the MSHR line
//            buffer is read in S2 for S3; refill request the cycle after allocation at the
//            earliest; write-back request the cycle after the S4 write.
// Handshake: mem_rd, mem_wr and MSHR operations valid/ready from registers; fill beats, write-back
//            reads and B responses always accepted (resources reserved before the requests).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_miss
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t     Cfg   = AXL_CFG_GATEWAY,
  // derived
  localparam int unsigned TagW  = axl_tag_store_bits(Cfg),
  localparam int unsigned EntW  = TagW + AXL_STATE_W,
  localparam int unsigned WayW  = axl_w(Cfg.num_ways),
  localparam int unsigned SetW  = axl_w(Cfg.sets_per_bank)
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic [AXL_MSHR_IDX_W:0]                 pf_reserve_i,   // prefetch MSHR reserve
  // operation in S2 (its kind, MSHR of a FWD or FILL, line), operation and decision in S3
  input  axl_bank_op_e                            s2_kind_i,
  input  logic [AXL_MSHR_IDX_W-1:0]               s2_mshr_i,
  input  logic [AXL_LA_W-1:0]                     s2_la_i,
  input  axl_bank_op_t                            s3_op_i,
  input  axl_wline_t                              s3_wline_i,
  input  axl_bank_rec#(Cfg)::dec_t                s3_dec_i,
  output logic                                    s3_tag_op_o,
  output logic [SetW-1:0]                         s3_set_o,
  // FILL write of the tag and data arrays, refill outcome of the FILL in S3
  output logic                                    fill_tag_wr_o,
  output logic                                    fill_data_wr_o,
  output logic [SetW-1:0]                         fill_set_o,
  output logic [WayW-1:0]                         fill_way_o,
  output logic [EntW-1:0]                         fill_wentry_o,
  output logic [AXL_LINE_W-1:0]                   fill_data_o,
  output logic                                    fill_err_o,
  output logic [AXL_LA_W-1:0]                     fill_la_o,
  output logic                                    fill_pf_unmet_o,  // refill of an unmet prefetch
  output axl_resp_e                               fill_resp_o,
  // MSHR state for S2, S0 and the events (free, FILL with merged bytes, FWD)
  output logic [AXL_MSHR_IDX_W:0]                 mshr_free_cnt_o,
  output logic [AXL_MSHR_IDX_W-1:0]               alloc_idx_o,
  output axl_mshr_stat_t [AXL_MAX_MSHR-1:0]       mshr_stat_o,
  output logic                                    mshr_free_o,
  output logic                                    fill_wb_o,
  output logic                                    fwd_done_o,
  output logic                                    pf_issued_o,
  output logic                                    pf_late_o,
  output logic                                    pf_pause_o,
  // response slots given back in S3
  output logic                                    rd_give_o,
  output logic                                    ack_give_o,
  // operation in S4
  output logic                                    s4_valid_o,
  output axl_bank_rec#(Cfg)::s4_t                 s4_o,
  output axl_wline_t                              s4_wline_o,
  output logic [AXL_LINE_W-1:0]                   s4_mshr_line_o,
  // fill bypass to the read data queue (valid/ready)
  output logic                                    byp_valid_o,
  output axl_rdata_t                              byp_o,
  input  logic                                    byp_ready_i,
  // MSHR operations to S0 (valid/ready, the S0 grant as ready)
  output logic                                    mop_valid_o,
  output axl_mshr_op_t                            mop_o,
  input  logic                                    mop_ready_i,
  // eviction buffer: state, write from S4, errors, tracker status
  output logic [AXL_WB_IDX_W:0]                   wb_free_cnt_o,
  output logic [AXL_MAX_WB_TRK-1:0]               wb_valid_o,
  output logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la_o,
  output logic [AXL_MAX_WB_TRK-1:0]               wb_issued_o,
  output logic                                    wb_release_o,
  input  logic                                    wb_wr_i,
  input  logic                                    wb_wr_merge_i,
  input  logic [AXL_WB_TRK_IDX_W-1:0]             wb_wr_idx_i,
  input  logic [AXL_LA_W-1:0]                     wb_wr_la_i,
  input  logic [AXL_PART_W-1:0]                   wb_wr_part_i,
  input  logic [AXL_LINE_W-1:0]                   wb_wr_data_i,
  input  logic [AXL_LINE_BYTES-1:0]               wb_wr_mask_i,
  input  logic [AXL_WORDS-1:0]                    wb_wr_poison_i,
  output logic                                    wb_err_valid_o,
  output logic [AXL_LA_W-1:0]                     wb_err_la_o,
  output logic [AXL_MAX_WB_TRK-1:0]               wb_trk_free_o,  // pulse: the entry's B
  // memory-side manager
  output logic                                    mem_rd_valid_o,
  output axl_mem_rd_t                             mem_rd_o,
  input  logic                                    mem_rd_ready_i,
  input  logic                                    fill_valid_i,
  input  axl_fill_hdr_t                           fill_hdr_i,
  input  logic [Cfg.mem_data_w-1:0]               fill_data_i,
  output logic                                    mem_wr_valid_o,
  output axl_mem_wr_t                             mem_wr_o,
  input  logic                                    mem_wr_ready_i,
  input  logic [AXL_WB_TRK_IDX_W-1:0]             wb_rd_idx_i,
  input  logic [AXL_BEAT_IDX_W-1:0]               wb_rd_beat_i,
  input  logic                                    wb_rd_last_i,
  output logic [Cfg.mem_data_w-1:0]               wb_rd_data_o,
  output logic [Cfg.mem_data_w/8-1:0]             wb_rd_strb_o,
  output logic                                    wb_rd_poison_o,
  input  logic                                    wb_resp_valid_i,
  input  axl_wb_resp_t                            wb_resp_i,
  // bandwidth regulation: state in; charges, quota flags and the quota event out
  input  axl_bw_state_t                           bw_state_i,
  output axl_bw_charge_t                          bw_charge_o,
  output logic [AXL_MAX_PARTS-1:0]                at_quota_o,
  output logic [AXL_MAX_PARTS-1:0]                near_quota_o,
  output logic [AXL_MAX_PARTS-1:0]                evt_quota_o
);

  // S2 decision and S3 to S4 records (widths follow Cfg)
  typedef axl_bank_rec#(Cfg)::dec_t dec_t;
  typedef axl_bank_rec#(Cfg)::s4_t s4_t;

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank_miss: illegal configuration")

  // S3 <-> MSHR file
  logic                       alloc_valid;
  logic                       tgt_add;
  logic [AXL_MSHR_IDX_W-1:0]  mrd_idx;
  axl_mshr_alloc_t            mrd_entry;
  axl_mshr_tgt_t              mrd_tgt;
  logic [AXL_LINE_W-1:0]      mrd_data;
  logic [AXL_LINE_BYTES-1:0]  mrd_merged;
  axl_resp_e                  mrd_resp;
  logic                       mrd_pend;
  logic                       mrd_met;
  axl_mshr_alloc_t            alloc;
  axl_wline_t                 alloc_wline;
  logic                       fill_retry;
  axl_mshr_tgt_t              tgt_rec;
  logic                       tgt_merge;
  logic                       tgt_met;
  logic                       wb_room;
  logic [AXL_MSHR_IDX_W-1:0]  byp_mshr;
  logic [AXL_WB_IDX_W:0]      wb_free_cnt;
  logic [AXL_MAX_WB_TRK-1:0]  wb_valid;
  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la;
  axl_mshr_stat_t [AXL_MAX_MSHR-1:0] mshr_stat;

  // ---------------------------------------------------------------------------------------------
  // S3: FILL write, MSHR allocation and free, response slots given back, S4 record
  // ---------------------------------------------------------------------------------------------
  axl_bank_s3 #(
    .Cfg  (Cfg),
    .dec_t(dec_t),
    .s4_t (s4_t)
  ) u_s3 (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s3_op_i       (s3_op_i),
    .s3_wline_i    (s3_wline_i),
    .s3_dec_i      (s3_dec_i),
    .s3_tag_op_o   (s3_tag_op_o),
    .s3_set_o      (s3_set_o),
    .rd_idx_o      (mrd_idx),
    .mrd_entry_i   (mrd_entry),
    .mrd_tgt_i     (mrd_tgt),
    .mrd_data_i    (mrd_data),
    .mrd_merged_i  (mrd_merged),
    .mrd_resp_i    (mrd_resp),
    .mrd_pend_i    (mrd_pend),
    .mrd_met_i     (mrd_met),
    .wb_room_i     (wb_room),
    .fill_tag_wr_o (fill_tag_wr_o),
    .fill_data_wr_o(fill_data_wr_o),
    .fill_set_o    (fill_set_o),
    .fill_way_o    (fill_way_o),
    .fill_wentry_o (fill_wentry_o),
    .fill_err_o    (fill_err_o),
    .alloc_valid_o (alloc_valid),
    .alloc_o       (alloc),
    .alloc_wline_o (alloc_wline),
    .free_valid_o  (mshr_free_o),
    .fill_retry_o  (fill_retry),
    .fill_wb_o     (fill_wb_o),
    .tgt_add_o     (tgt_add),
    .tgt_o         (tgt_rec),
    .merge_o       (tgt_merge),
    .met_o         (tgt_met),
    .fwd_done_o    (fwd_done_o),
    .pf_issued_o   (pf_issued_o),
    .pf_late_o     (pf_late_o),
    .rd_give_o     (rd_give_o),
    .ack_give_o    (ack_give_o),
    .s4_valid_o    (s4_valid_o),
    .s4_o          (s4_o),
    .s4_wline_o    (s4_wline_o),
    .s4_mshr_line_o(s4_mshr_line_o)
  );

  // An eviction entry is left for the merged bytes of a FILL in S3 after the operation in S4.
  assign wb_room = (int'(wb_free_cnt) - int'(s4_valid_o && (s4_o.evict || s4_o.wb_write))) >= 1;

  assign fill_data_o = mrd_data;
  assign fill_la_o   = mrd_entry.la;
  // the refilling MSHR is a prefetch that no demand access met (its error is only counted)
  assign fill_pf_unmet_o = mrd_entry.prefetch && !mrd_met;
  assign fill_resp_o = mrd_resp;

  // ---------------------------------------------------------------------------------------------
  // MSHR file: the line buffer is read in S2 for the FWD or FILL of S2, else for the entry of
  // the S2 line (a secondary read that S2 may answer from it)
  // ---------------------------------------------------------------------------------------------
  axl_mshr_file #(
    .Cfg(Cfg)
  ) u_mshr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .free_cnt_o    (mshr_free_cnt_o),
    .alloc_valid_i (alloc_valid),
    .alloc_i       (alloc),
    .alloc_wline_i (alloc_wline),
    .alloc_idx_o   (alloc_idx_o),
    .wb_valid_i    (wb_valid),
    .wb_la_i       (wb_la),
    .stat_o        (mshr_stat),
    .tgt_add_i     (tgt_add),
    .tgt_i         (tgt_rec),
    .merge_i       (tgt_merge),
    .merge_wline_i (s3_wline_i),
    .met_i         (tgt_met),
    .mem_rd_valid_o(mem_rd_valid_o),
    .mem_rd_o      (mem_rd_o),
    .mem_rd_ready_i(mem_rd_ready_i),
    .fill_valid_i  (fill_valid_i),
    .fill_hdr_i    (fill_hdr_i),
    .fill_data_i   (fill_data_i),
    .byp_valid_o   (byp_valid_o),
    .byp_o         (byp_o),
    .byp_mshr_o    (byp_mshr),
    .byp_ready_i   (byp_ready_i),
    .op_valid_o    (mop_valid_o),
    .op_o          (mop_o),
    .op_ready_i    (mop_ready_i),
    .pre_op_i      ((s2_kind_i == AXL_BANK_OP_FWD) || (s2_kind_i == AXL_BANK_OP_FILL)),
    .pre_idx_i     (s2_mshr_i),
    .pre_la_i      (s2_la_i),
    .rd_idx_i      (mrd_idx),
    .rd_tgt_idx_i  (s3_op_i.tgt),
    .rd_entry_o    (mrd_entry),
    .rd_tgt_o      (mrd_tgt),
    .rd_data_o     (mrd_data),
    .rd_merged_o   (mrd_merged),
    .rd_resp_o     (mrd_resp),
    .rd_pend_o     (mrd_pend),
    .rd_met_o      (mrd_met),
    .fwd_done_i    (fwd_done_o),
    .fwd_tgt_i     (s3_op_i.tgt),
    .fwd_half_i    (s3_op_i.half),
    .free_valid_i  (mshr_free_o),
    .fill_retry_i  (fill_retry),
    .free_idx_i    (s3_op_i.mshr)
  );

  assign pf_pause_o = int'(mshr_free_cnt_o) <= int'(pf_reserve_i);

  // Entry state for S2. A read that S2 answers from the line buffer reads both halves in its S2
  // cycle: it must come after every read target of the entry has read its halves, or an older
  // target's later FWD could see a write merged in between that the younger read missed. So
  // while a target waits (or is recorded by S3 in this cycle) the line does not count as in;
  // once the whole line is in, a read that finds a target waiting is not recorded either (no
  // free slot: it replays until a FWD completes), so the targets drain and the FILL follows.
  always_comb begin : s2_stat
    for (int i = 0; i < AXL_MAX_MSHR; i++) begin
      logic pend;
      pend           = mshr_stat[i].rd_pend || (tgt_add && (mrd_idx == AXL_MSHR_IDX_W'(i)));
      mshr_stat_o[i] = mshr_stat[i];
      if (pend) begin
        mshr_stat_o[i].half_in = '0;
        if (&mshr_stat[i].half_in) begin
          mshr_stat_o[i].slots_free = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Eviction buffer, and the tracker status that the maintenance engine's completion waits on
  // ---------------------------------------------------------------------------------------------
  axl_evict_buf #(
    .Cfg(Cfg)
  ) u_evict (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_cnt_o     (wb_free_cnt),
    .valid_o        (wb_valid),
    .la_o           (wb_la),
    .issued_o       (wb_issued_o),
    .release_o      (wb_release_o),
    .wr_valid_i     (wb_wr_i),
    .wr_merge_i     (wb_wr_merge_i),
    .wr_merge_idx_i (wb_wr_idx_i),
    .wr_la_i        (wb_wr_la_i),
    .wr_part_i      (wb_wr_part_i),
    .wr_data_i      (wb_wr_data_i),
    .wr_mask_i      (wb_wr_mask_i),
    .wr_poison_i    (wb_wr_poison_i),
    .mem_wr_valid_o (mem_wr_valid_o),
    .mem_wr_o       (mem_wr_o),
    .mem_wr_ready_i (mem_wr_ready_i),
    .wb_rd_idx_i    (wb_rd_idx_i),
    .wb_rd_beat_i   (wb_rd_beat_i),
    .wb_rd_last_i   (wb_rd_last_i),
    .wb_rd_data_o   (wb_rd_data_o),
    .wb_rd_strb_o   (wb_rd_strb_o),
    .wb_rd_poison_o (wb_rd_poison_o),
    .wb_resp_valid_i(wb_resp_valid_i),
    .wb_resp_i      (wb_resp_i),
    .wb_err_valid_o (wb_err_valid_o),
    .wb_err_la_o    (wb_err_la_o)
  );

  assign wb_free_cnt_o = wb_free_cnt;
  assign wb_valid_o    = wb_valid;
  assign wb_la_o       = wb_la;

  always_comb begin : wb_trk_status
    for (int e = 0; e < int'(AXL_MAX_WB_TRK); e++) begin
      wb_trk_free_o[e] = wb_resp_valid_i && (wb_resp_i.wb == AXL_WB_TRK_IDX_W'(e));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bandwidth regulation: charges of the memory links, MSHRs held per partition, quota
  // ---------------------------------------------------------------------------------------------
  axl_bank_bw #(
    .Cfg(Cfg)
  ) u_bw (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (alloc_valid),
    .alloc_part_i   (alloc.part),
    .free_i         (mshr_free_o),
    .free_part_i    (mrd_entry.part),
    .mshr_free_cnt_i(mshr_free_cnt_o),
    .mem_rd_valid_i (mem_rd_valid_o),
    .mem_rd_ready_i (mem_rd_ready_i),
    .mem_rd_part_i  (mem_rd_o.part),
    .mem_wr_valid_i (mem_wr_valid_o),
    .mem_wr_ready_i (mem_wr_ready_i),
    .mem_wr_part_i  (mem_wr_o.part),
    .bw_state_i     (bw_state_i),
    .bw_charge_o    (bw_charge_o),
    .at_quota_o     (at_quota_o),
    .near_quota_o   (near_quota_o),
    .evt_quota_o    (evt_quota_o)
  );

  // Entry record fields that S3 carries but this level does not read.
  logic unused_fields;
  assign unused_fields = ^{mrd_entry.crit_beat, mrd_entry.full_line, byp_mshr};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The line buffer word in S3 is that of the S3 operation's entry (read in S2).
  logic                      pre_rd_q;
  logic [AXL_MSHR_IDX_W-1:0] pre_idx_q;
  logic                      s3_mshr_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin : pre_track
    if (!rst_ni) begin
      pre_rd_q  <= 1'b0;
      pre_idx_q <= '0;
    end else begin
      pre_rd_q  <= (s2_kind_i == AXL_BANK_OP_FWD) || (s2_kind_i == AXL_BANK_OP_FILL);
      pre_idx_q <= s2_mshr_i;
    end
  end

  assign s3_mshr_rd = (s3_op_i.kind == AXL_BANK_OP_FWD) || (s3_op_i.kind == AXL_BANK_OP_FILL);

  `AXL_ASSERT(a_pre_read_op, s3_mshr_rd |-> pre_rd_q && (pre_idx_q == s3_op_i.mshr), clk_i, rst_ni)
  `AXL_ASSERT(a_mshr_alloc_free, alloc_valid |-> mshr_free_cnt_o != '0, clk_i, rst_ni)
  `AXL_ASSERT(a_wb_alloc_free, wb_wr_i && !wb_wr_merge_i |-> wb_free_cnt != '0, clk_i, rst_ni)
  `AXL_ASSERT(a_fill_frees_used,
              mshr_free_o |-> mshr_free_cnt_o != (AXL_MSHR_IDX_W + 1)'(Cfg.num_mshr), clk_i, rst_ni)
  `AXL_ASSERT(a_mshr_op_stable, mop_valid_o && !mop_ready_i |=> mop_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_fill_wb_room, mshr_free_o && fill_wb_o |-> wb_room, clk_i, rst_ni)

endmodule
