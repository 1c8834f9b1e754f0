// -----------------------------------------------------------------------------------------------
// axl_mshr_file -- miss status holding registers of one bank.
// Function : Cfg.num_mshr entries, one outstanding line miss each: the allocation record (line,
//            victim way, primary target), AXL_MSHR_TGTS read target slots, a line buffer (fill
//            beats and merged write bytes in two 1R1W RAMs, the byte mask of merged bytes in
//            flops, merged on read), a received bit per manager beat and the worst fill
//            response. An entry requests its refill (held while an eviction tracker entry of
//            the line is valid), takes fill beats in WRAP order, asks S0 for a FWD of each half
//            of every read target (critical half first) once that half is in, each half to the
//            targets in the order they were recorded, then for FILL; S3 of the FILL frees it,
//            or retries it while a target waits.
// Latency  : refill request valid the cycle after allocation when no older request waits; a
//            fill beat, a merge or a target is in the entry the cycle after; an operation
//            request is valid the cycle after its condition holds. Line buffer: read in S2
//            (pre_*), data at rd_data_o in S3 with the merge of the S2 cycle applied; the rest
//            of the read port is combinational on rd_idx_i (S3).
// Handshake: mem_rd and op are valid/ready from output registers (payload stable until ready);
//            fill beats always accepted; allocation, target, merge, FWD done, free and retry are
//            one-cycle pulses from S3, at most one operation a cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_mshr_file
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // occupancy
  output logic [AXL_MSHR_IDX_W:0]             free_cnt_o,     // registered free entries
  // allocation, from S3 (one per cycle)
  input  logic                                alloc_valid_i,
  input  axl_mshr_alloc_t                     alloc_i,
  input  axl_wline_t                          alloc_wline_i,  // bytes of a write primary
  output logic [AXL_MSHR_IDX_W-1:0]           alloc_idx_o,    // lowest free entry
  // eviction tracker state: a refill waits behind a write-back of the same line
  input  logic [AXL_MAX_WB_TRK-1:0]               wb_valid_i,
  input  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la_i,
  // entry state for the S2 decision of a secondary access (registered)
  output axl_mshr_stat_t [AXL_MAX_MSHR-1:0]   stat_o,
  // secondary access performed in S3 on entry rd_idx_i: read target, write merge, met
  input  logic                                tgt_add_i,
  input  axl_mshr_tgt_t                       tgt_i,
  input  logic                                merge_i,
  input  axl_wline_t                          merge_wline_i,
  input  logic                                met_i,          // a demand access met it
  // refill requests to the memory-side manager (valid/ready)
  output logic                                mem_rd_valid_o,
  output axl_mem_rd_t                         mem_rd_o,
  input  logic                                mem_rd_ready_i,
  // fill beats (always accepted)
  input  logic                                fill_valid_i,
  input  axl_fill_hdr_t                       fill_hdr_i,
  input  logic [Cfg.mem_data_w-1:0]           fill_data_i,
  // fill bypass: the critical half of a primary read, to the response queue (valid/ready)
  output logic                                byp_valid_o,
  output axl_rdata_t                          byp_o,
  output logic [AXL_MSHR_IDX_W-1:0]           byp_mshr_o,     // its entry
  input  logic                                byp_ready_i,
  // operation requests to S0 (valid/ready)
  output logic                                op_valid_o,
  output axl_mshr_op_t                        op_o,
  input  logic                                op_ready_i,
  // line buffer read in S2 (data in S3): the entry of a FWD or FILL, else the entry of the line
  input  logic                                pre_op_i,       // a FWD or FILL is in S2
  input  logic [AXL_MSHR_IDX_W-1:0]           pre_idx_i,      // ... of this entry
  input  logic [AXL_LA_W-1:0]                 pre_la_i,       // line of the S2 operation
  // entry read port for S3 of a FWD, a FILL or a secondary access (combinational)
  input  logic [AXL_MSHR_IDX_W-1:0]           rd_idx_i,
  input  logic [AXL_TGT_IDX_W-1:0]            rd_tgt_idx_i,   // target slot of a FWD
  output axl_mshr_alloc_t                     rd_entry_o,
  output axl_mshr_tgt_t                       rd_tgt_o,
  output logic [AXL_LINE_W-1:0]               rd_data_o,      // entry read in S2
  output logic [AXL_LINE_BYTES-1:0]           rd_merged_o,
  output axl_resp_e                           rd_resp_o,
  output logic                                rd_pend_o,      // a read target is still valid
  output logic                                rd_met_o,       // a demand access met it
  // FWD of target slot fwd_tgt_i of entry free_idx_i read in S3
  input  logic                                fwd_done_i,
  input  logic [AXL_TGT_IDX_W-1:0]            fwd_tgt_i,
  input  logic                                fwd_half_i,
  // FILL in S3 of entry free_idx_i: performed (free) or retried
  input  logic                                free_valid_i,
  input  logic                                fill_retry_i,
  input  logic [AXL_MSHR_IDX_W-1:0]           free_idx_i
);

  localparam int unsigned NumMshr = Cfg.num_mshr;
  localparam int unsigned Beats = axl_mem_beats(Cfg);
  localparam int unsigned BeatW = axl_w(Beats);
  localparam int unsigned Halves = 2;  // half lines, forwarded separately
  localparam int unsigned HalfBeats = Beats / Halves;
  localparam int unsigned ArbW = axl_w(NumMshr);
  localparam int unsigned Tgts = AXL_MSHR_TGTS;
  localparam int unsigned TgtW = axl_w(Tgts);
  localparam int unsigned CntW = AXL_MSHR_IDX_W + 1;
  localparam logic [CntW-1:0] NumMshrCnt = CntW'(NumMshr);

  `AXL_ELAB_CHECK(g_chk_mshr, (NumMshr >= 2) && (NumMshr <= AXL_MAX_MSHR),
                  "axl_mshr_file: num_mshr must be 2 to 16")
  `AXL_ELAB_CHECK(g_chk_mdw, (Cfg.mem_data_w == 64) || (Cfg.mem_data_w == 128),
                  "axl_mshr_file: mem_data_w must be 64 or 128")
  `AXL_ELAB_CHECK(g_chk_beats, (Beats <= AXL_MAX_BEATS) && (BeatW <= AXL_BEAT_IDX_W),
                  "axl_mshr_file: too many manager beats a line")
  `AXL_ELAB_CHECK(g_chk_tgts, (Tgts >= 2) && (TgtW <= AXL_TGT_IDX_W),
                  "axl_mshr_file: target slots out of range")

  typedef logic [NumMshr-1:0] mshr_vec_t;

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  // Control (reset)
  mshr_vec_t                              valid_q;
  mshr_vec_t                              valid_d;
  logic [NumMshr-1:0][Beats-1:0]          rcvd_q;     // manager beats in the line buffer
  logic [NumMshr-1:0][Beats-1:0]          rcvd_d;
  logic [NumMshr-1:0][BeatW-1:0]          ptr_q;      // line position of the next fill beat
  logic [NumMshr-1:0][BeatW-1:0]          ptr_d;
  logic [NumMshr-1:0][AXL_RESP_W-1:0]     resp_q;     // worst fill response so far
  logic [NumMshr-1:0][AXL_RESP_W-1:0]     resp_d;
  logic [NumMshr-1:0][Tgts-1:0]           tv_q;       // read target slot valid
  logic [NumMshr-1:0][Tgts-1:0]           tv_d;
  logic [NumMshr-1:0][Tgts-1:0][Halves-1:0] tg_q;     // FWD of each half granted
  logic [NumMshr-1:0][Tgts-1:0][Halves-1:0] tg_d;
  logic [NumMshr-1:0][Tgts-1:0][Halves-1:0] td_q;     // FWD of each half read in S3
  logic [NumMshr-1:0][Tgts-1:0][Halves-1:0] td_d;
  logic [NumMshr-1:0][Tgts-1:0][Tgts-1:0] older_q;    // slots recorded before each slot
  logic [NumMshr-1:0][Tgts-1:0][Tgts-1:0] older_d;
  mshr_vec_t                              met_q;      // a demand access met the entry
  mshr_vec_t                              met_d;
  mshr_vec_t                              fill_q;     // FILL granted
  mshr_vec_t                              fill_d;
  mshr_vec_t                              busy_q;     // an operation of the entry is presented
  mshr_vec_t                              busy_d;
  logic [CntW-1:0]                        free_cnt_q;
  logic [CntW-1:0]                        free_cnt_d;
  // Datapath (written with enables, read only while the entry is valid)
  axl_mshr_alloc_t [NumMshr-1:0]          entry_q;
  axl_mshr_tgt_t [NumMshr-1:0][Tgts-1:0]  tgt_q;      // read targets: port, slot, half
  logic [NumMshr-1:0][AXL_LINE_BYTES-1:0] merged_q;

  // ---------------------------------------------------------------------------------------------
  // Allocation: lowest free entry; a refill waits for every valid eviction entry of its line
  // ---------------------------------------------------------------------------------------------
  logic [ArbW-1:0]       free_idx;
  logic                  any_free;
  mshr_vec_t             alloc_oh;
  mshr_vec_t             free_oh;
  logic                  alloc_is_write;
  logic                  alloc_is_read;
  mshr_vec_t             s3_oh;      // entry of the secondary access in S3
  mshr_vec_t             done_oh;    // entry of the FWD, free or retry in S3
  logic [Tgts-1:0]       add_free;   // free target slots of the entry in S3
  logic [TgtW-1:0]       add_slot;   // lowest of them
  logic                  add_any;

  axl_prio_enc #(
    .N(NumMshr)
  ) u_free_enc (
    .req_i  (~valid_q),
    .idx_o  (free_idx),
    .valid_o(any_free)
  );

  assign alloc_idx_o    = AXL_MSHR_IDX_W'(free_idx);
  assign alloc_is_write = (alloc_i.tgt.kind == AXL_TGT_WRITE);
  assign alloc_is_read  = (alloc_i.tgt.kind == AXL_TGT_READ);

  always_comb begin : alloc_free_decode
    for (int i = 0; i < NumMshr; i++) begin
      alloc_oh[i] = alloc_valid_i && any_free && (free_idx == ArbW'(i));
      free_oh[i]  = free_valid_i && (free_idx_i == AXL_MSHR_IDX_W'(i));
      s3_oh[i]    = (rd_idx_i == AXL_MSHR_IDX_W'(i));
      done_oh[i]  = (free_idx_i == AXL_MSHR_IDX_W'(i));
    end
  end

  // A secondary read takes the lowest free target slot of its entry (S2 found one).
  always_comb begin : add_slot_mux
    add_free = ~tv_q[0];
    for (int i = 1; i < NumMshr; i++) begin
      if (s3_oh[i]) begin
        add_free = ~tv_q[i];
      end
    end
  end

  axl_prio_enc #(
    .N(Tgts)
  ) u_slot_enc (
    .req_i  (add_free),
    .idx_o  (add_slot),
    .valid_o(add_any)
  );

  // ---------------------------------------------------------------------------------------------
  // Refill requests (axl_mshr_refill): round-robin over entries whose eviction wait mask is
  // clear; a new allocation goes straight into the output register when nothing older waits.
  // ---------------------------------------------------------------------------------------------
  mshr_vec_t rd_sent;

  axl_mshr_refill #(
    .NumMshr(NumMshr),
    .NumTrk (axl_wb_trk(Cfg))
  ) u_refill (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid_q),
    .entry_i       (entry_q),
    .alloc_oh_i    (alloc_oh),
    .alloc_i       (alloc_i),
    .alloc_idx_i   (alloc_idx_o),
    .wb_valid_i    (wb_valid_i),
    .wb_la_i       (wb_la_i),
    .mem_rd_valid_o(mem_rd_valid_o),
    .mem_rd_o      (mem_rd_o),
    .mem_rd_ready_i(mem_rd_ready_i),
    .sent_o        (rd_sent)
  );

  // ---------------------------------------------------------------------------------------------
  // Fill beats: beat position = (crit_beat + beats received) within the line, kept as a pointer
  // that wraps in BeatW bits. Merged bytes are never overwritten.
  // ---------------------------------------------------------------------------------------------
  mshr_vec_t fill_oh;

  always_comb begin : fill_decode
    for (int i = 0; i < NumMshr; i++) begin
      fill_oh[i] = fill_valid_i && (fill_hdr_i.mshr == AXL_MSHR_IDX_W'(i));
    end
  end

  always_comb begin : fill_state_next
    for (int i = 0; i < NumMshr; i++) begin
      rcvd_d[i] = rcvd_q[i];
      ptr_d[i]  = ptr_q[i];
      resp_d[i] = resp_q[i];
      if (alloc_oh[i]) begin
        rcvd_d[i] = alloc_i.full_line ? '1 : '0;
        ptr_d[i]  = alloc_i.crit_beat[BeatW-1:0];
        resp_d[i] = AXL_RESP_OKAY;
      end else if (fill_oh[i]) begin
        rcvd_d[i][ptr_q[i]] = 1'b1;
        ptr_d[i]            = ptr_q[i] + 1'b1;
        // SLVERR and DECERR win over OKAY; the first error is kept.
        if (!axl_resp_is_err(resp_q[i])) begin
          resp_d[i] = axl_resp_is_err(fill_hdr_i.resp) ? fill_hdr_i.resp : AXL_RESP_OKAY;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fill bypass (axl_mshr_byp): the halves of a primary read go from the fill beats to the read
  // data queue, the critical half first, when no merged byte is in them; the entry then marks
  // the half granted and read and offers no FWD for it (the FILL waits for both halves as for
  // FWDs). A half the bypass cannot take is sent by a FWD.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned HalfBytes = AXL_LINE_BYTES / Halves;

  logic [BeatW-1:0]  f_pos;       // line position of the fill beat
  logic              f_half_new;  // first beat of its half
  logic              f_tv;        // the beat's entry has a read in slot 0
  logic [Halves-1:0] f_tg;        // ... its halves granted
  logic [Halves-1:0] f_merged;    // merged bytes in each half of the entry
  axl_mshr_tgt_t     f_tgt;
  logic [AXL_RESP_W-1:0] f_resp;  // worst response with this beat
  logic              byp_take;
  logic              byp_half;
  mshr_vec_t         byp_claim;

  always_comb begin : byp_fill_entry
    f_pos      = '0;
    f_half_new = 1'b0;
    f_tgt      = '0;
    f_tv       = 1'b0;
    f_tg       = '0;
    f_merged   = '0;
    f_resp     = '0;
    for (int i = 0; i < NumMshr; i++) begin
      if (fill_oh[i]) begin
        f_pos      = ptr_q[i];
        f_half_new = ptr_q[i][BeatW-1] ? (rcvd_q[i][Beats-1:HalfBeats] == '0)
                                       : (rcvd_q[i][HalfBeats-1:0] == '0);
        f_tgt      = tgt_q[i][0];
        f_tv       = tv_q[i][0];
        f_tg       = tg_q[i][0];
        for (int h = 0; h < Halves; h++) begin
          f_merged[h] = |merged_q[i][HalfBytes*h+:HalfBytes];
        end
        f_resp = resp_d[i];
      end
    end
  end

  axl_mshr_byp #(
    .MemDataW(Cfg.mem_data_w)
  ) u_byp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fill_valid_i  (fill_valid_i),
    .fill_idx_i    (fill_hdr_i.mshr),
    .fill_pos_i    (f_pos),
    .fill_data_i   (fill_data_i),
    .ent_half_new_i(f_half_new),
    .ent_tv_i      (f_tv),
    .ent_tg_i      (f_tg),
    .ent_merged_i  (f_merged),
    .ent_tgt_i     (f_tgt),
    .ent_resp_i    (axl_resp_e'(f_resp)),
    .take_o        (byp_take),
    .take_half_o   (byp_half),
    .byp_valid_o   (byp_valid_o),
    .byp_o         (byp_o),
    .byp_mshr_o    (byp_mshr_o),
    .byp_ready_i   (byp_ready_i)
  );

  always_comb begin : byp_claim_decode
    for (int i = 0; i < NumMshr; i++) begin
      byp_claim[i] = byp_take && fill_oh[i];
    end
  end


  always_ff @(posedge clk_i) begin : entry_regs
    for (int i = 0; i < NumMshr; i++) begin
      if (alloc_oh[i]) begin
        entry_q[i]  <= alloc_i;
        merged_q[i] <= alloc_is_write ? alloc_wline_i.mask : '0;
      end else if (merge_i && s3_oh[i]) begin
        merged_q[i] <= merged_q[i] | merge_wline_i.mask;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line buffer (axl_mshr_line): fill beats and merged write bytes in two RAMs, merged on read by
  // the byte mask, so fill beats never overwrite merged bytes and a write merged in the cycle of
  // a fill beat of the same bytes wins. Both RAMs are read in S2 for the operation's S3; a merge
  // in S3 to the entry read in the same cycle is applied on top. A fill beat written in the S2
  // cycle is not needed: FWD and FILL are offered only after their beats are in, and S2 answers
  // a secondary read from the line buffer only on the received bits of the previous cycle.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RamAw = $clog2(NumMshr);

  mshr_vec_t                 pre_hit;
  logic [ArbW-1:0]           pre_hit_idx;
  logic                      pre_hit_any;
  logic [AXL_MSHR_IDX_W-1:0] pre_idx;
  logic                      wr_we;

  // Entry read in S2: that of a FWD or FILL, else the valid entry of the S2 operation's line (a
  // secondary read that S2 may answer from the line buffer).
  always_comb begin : pre_compare
    for (int i = 0; i < NumMshr; i++) begin
      pre_hit[i] = valid_q[i] && (entry_q[i].la == pre_la_i);
    end
  end

  axl_prio_enc #(
    .N(NumMshr)
  ) u_pre_enc (
    .req_i  (pre_hit),
    .idx_o  (pre_hit_idx),
    .valid_o(pre_hit_any)
  );

  assign pre_idx = pre_op_i ? pre_idx_i : AXL_MSHR_IDX_W'(pre_hit_idx);

  // Without a match the read is of no use (nothing in S3 takes its data); index bits above the
  // entries are zero.
  logic unused_pre;
  assign unused_pre = ^{pre_hit_any, pre_idx};

  // Allocation (a write primary) and merge are both S3 operations: at most one a cycle.
  assign wr_we = (alloc_valid_i && any_free && alloc_is_write) || merge_i;

  axl_mshr_line #(
    .NumMshr (NumMshr),
    .MemDataW(Cfg.mem_data_w)
  ) u_line (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fill_we_i  (fill_valid_i),
    .fill_idx_i (RamAw'(fill_hdr_i.mshr)),
    .fill_beat_i(f_pos),
    .fill_data_i(fill_data_i),
    .wr_we_i    (wr_we),
    .wr_idx_i   (merge_i ? RamAw'(rd_idx_i) : RamAw'(free_idx)),
    .wr_mask_i  (merge_i ? merge_wline_i.mask : alloc_wline_i.mask),
    .wr_data_i  (merge_i ? merge_wline_i.data : alloc_wline_i.data),
    .rd_idx_i   (RamAw'(pre_idx)),
    .merged_i   (rd_merged_o),
    .rdata_o    (rd_data_o)
  );

  // Read target records: the primary read in slot 0 at allocation, a secondary read in the
  // lowest free slot of its entry.
  always_ff @(posedge clk_i) begin : tgt_regs
    for (int i = 0; i < NumMshr; i++) begin
      if (alloc_oh[i] && alloc_is_read) begin
        tgt_q[i][0] <= alloc_i.tgt;
      end else if (tgt_add_i && s3_oh[i]) begin
        tgt_q[i][add_slot] <= tgt_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Operation requests: per entry at most one candidate, the FWD of the lowest target slot that
  // has one (its critical half, then its other half, each once all its beats are in), else the
  // FILL once every beat is in and every target slot has both FWDs granted; round-robin among
  // entries into the output register.
  // ---------------------------------------------------------------------------------------------
  logic                   op_valid_q;
  logic                   op_valid_d;
  axl_mshr_op_t           op_q;
  axl_mshr_op_t           op_d;
  mshr_vec_t              op_cand;
  mshr_vec_t              op_cand_fwd;
  mshr_vec_t              op_cand_half;
  logic [NumMshr-1:0][TgtW-1:0] op_cand_tgt;
  mshr_vec_t              op_gnt;
  logic [ArbW-1:0]        op_gnt_idx;
  logic                   op_gnt_valid;
  logic                   op_load;
  logic                   op_take;
  logic                   op_hs;
  logic [NumMshr-1:0][Halves-1:0] half_in;
  logic [NumMshr-1:0][Tgts-1:0]   slot_fwd;    // slot has a FWD to offer
  logic [NumMshr-1:0][Tgts-1:0]   slot_half;   // the half it offers
  mshr_vec_t              slot_any;
  logic [NumMshr-1:0][TgtW-1:0]   slot_idx;
  logic [NumMshr-1:0][Tgts-1:0][Halves-1:0] in_order;  // every older target has the half

  // Each half goes to the targets in the order they were recorded (the bypass and FWDs alike):
  // a FWD of a half is offered only once every valid older target has that half granted, so
  // its S2 read of the line buffer comes after theirs (FWDs pass S0 to S3 in grant order) and a
  // write merged in between is seen by the younger target too. Slots are taken lowest first, so
  // slot order is not record order once a slot is reused: the order is kept per slot.
  always_comb begin : slot_order
    for (int i = 0; i < NumMshr; i++) begin
      for (int t = 0; t < Tgts; t++) begin
        for (int h = 0; h < Halves; h++) begin
          in_order[i][t][h] = 1'b1;
          for (int u = 0; u < Tgts; u++) begin
            if (older_q[i][t][u] && tv_q[i][u] && !tg_q[i][u][h]) begin
              in_order[i][t][h] = 1'b0;
            end
          end
        end
      end
    end
  end

  // A beat written in this cycle counts: the operation reads the line buffer in its S3, at least
  // three cycles after it is offered, so the beat is there by then.
  always_comb begin : slot_candidates
    for (int i = 0; i < NumMshr; i++) begin
      half_in[i][0] = &rcvd_d[i][HalfBeats-1:0];
      half_in[i][1] = &rcvd_d[i][Beats-1:HalfBeats];
      for (int t = 0; t < Tgts; t++) begin
        logic crit;
        logic fwd_crit;
        logic fwd_other;
        crit      = tgt_q[i][t].half;
        // the half the bypass takes in this cycle is not offered
        fwd_crit  = !tg_q[i][t][crit] && half_in[i][crit] && in_order[i][t][crit]
                 && !(byp_claim[i] && (t == 0));
        fwd_other = tg_q[i][t][crit] && !tg_q[i][t][!crit] && half_in[i][!crit]
                 && in_order[i][t][!crit] && !(byp_claim[i] && (t == 0));
        slot_fwd[i][t]  = tv_q[i][t] && (fwd_crit || fwd_other);
        slot_half[i][t] = fwd_crit ? crit : !crit;
      end
    end
  end

  for (genvar g = 0; g < NumMshr; g++) begin : g_slot_enc
    axl_prio_enc #(
      .N(Tgts)
    ) u_enc (
      .req_i  (slot_fwd[g]),
      .idx_o  (slot_idx[g]),
      .valid_o(slot_any[g])
    );
  end

  always_comb begin : op_candidates
    for (int i = 0; i < NumMshr; i++) begin
      logic all_gnt;
      all_gnt = 1'b1;
      for (int t = 0; t < Tgts; t++) begin
        if (tv_q[i][t] && !(&tg_q[i][t])) begin
          all_gnt = 1'b0;
        end
      end
      op_cand_fwd[i]  = slot_any[i];
      op_cand_tgt[i]  = slot_idx[i];
      op_cand_half[i] = slot_half[i][slot_idx[i]];
      op_cand[i]      = valid_q[i] && !busy_q[i]
                     && (slot_any[i] || ((&rcvd_d[i]) && all_gnt && !fill_q[i]));
    end
  end

  axl_rr_arb #(
    .N(NumMshr)
  ) u_op_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (op_cand),
    .advance_i(op_take),
    .gnt_o    (op_gnt),
    .gnt_idx_o(op_gnt_idx),
    .valid_o  (op_gnt_valid)
  );

  assign op_load    = !op_valid_q || op_ready_i;
  assign op_take    = op_load && op_gnt_valid;
  assign op_hs      = op_valid_q && op_ready_i;
  assign op_valid_d = op_take || (op_valid_q && !op_ready_i);

  always_comb begin : op_payload
    op_d = op_q;
    if (op_take) begin
      op_d.mshr = AXL_MSHR_IDX_W'(op_gnt_idx);
      op_d.kind = (|(op_gnt & op_cand_fwd)) ? AXL_MOP_FWD : AXL_MOP_FILL;
      op_d.half = |(op_gnt & op_cand_half);
      op_d.tgt  = AXL_TGT_IDX_W'(op_cand_tgt[op_gnt_idx]);
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o       = op_q;

  // Busy while the entry's operation sits in the register; FWD halves granted at the handshake
  // and done at S3; FILL granted at the handshake, cleared again by a retry.
  always_comb begin : op_state_next
    for (int i = 0; i < NumMshr; i++) begin
      logic hs_here;
      hs_here   = op_hs && (op_q.mshr == AXL_MSHR_IDX_W'(i));
      busy_d[i] = (busy_q[i] && !hs_here) || (op_take && op_gnt[i]);
      fill_d[i] = fill_q[i];
      if (hs_here && (op_q.kind == AXL_MOP_FILL)) begin
        fill_d[i] = 1'b1;
      end
      if (fill_retry_i && done_oh[i]) begin
        fill_d[i] = 1'b0;
      end
      if (alloc_oh[i]) begin
        busy_d[i] = 1'b0;
        fill_d[i] = 1'b0;
      end
    end
  end

  always_comb begin : tgt_state_next
    for (int i = 0; i < NumMshr; i++) begin
      tv_d[i]    = tv_q[i];
      tg_d[i]    = tg_q[i];
      td_d[i]    = td_q[i];
      older_d[i] = older_q[i];
      if (op_hs && (op_q.mshr == AXL_MSHR_IDX_W'(i)) && (op_q.kind == AXL_MOP_FWD)) begin
        tg_d[i][op_q.tgt[TgtW-1:0]][op_q.half] = 1'b1;
      end
      if (fwd_done_i && done_oh[i]) begin
        td_d[i][fwd_tgt_i[TgtW-1:0]][fwd_half_i] = 1'b1;
      end
      // the bypass took a half of the primary read
      if (byp_claim[i]) begin
        tg_d[i][0][byp_half] = 1'b1;
        td_d[i][0][byp_half] = 1'b1;
      end
      for (int t = 0; t < Tgts; t++) begin
        // a slot is free once both of its halves were read in S3
        if (&td_d[i][t]) begin
          tv_d[i][t] = 1'b0;
          tg_d[i][t] = '0;
          td_d[i][t] = '0;
        end
      end
      // a new target is younger than every target still valid, and older than none
      if (tgt_add_i && s3_oh[i]) begin
        for (int t = 0; t < Tgts; t++) begin
          older_d[i][t][add_slot] = 1'b0;
        end
        older_d[i][add_slot] = tv_d[i] & ~(Tgts'(1) << add_slot);
        tv_d[i][add_slot]    = 1'b1;
        tg_d[i][add_slot]    = '0;
        td_d[i][add_slot]    = '0;
      end
      if (alloc_oh[i]) begin
        tv_d[i]    = '0;
        tv_d[i][0] = alloc_is_read;
        tg_d[i]    = '0;
        td_d[i]    = '0;
        older_d[i] = '0;
      end
    end
  end

  always_comb begin : met_next
    for (int i = 0; i < NumMshr; i++) begin
      met_d[i] = alloc_oh[i] ? 1'b0 : (met_q[i] || (met_i && s3_oh[i]));
    end
  end

  // The halves received as of the previous cycle: a read that S2 answers from the line buffer
  // reads it in that cycle, before a beat of the same cycle is written.
  logic [NumMshr-1:0][Halves-1:0] half_in_q;

  always_comb begin : half_in_prev
    for (int i = 0; i < NumMshr; i++) begin
      half_in_q[i][0] = &rcvd_q[i][HalfBeats-1:0];
      half_in_q[i][1] = &rcvd_q[i][Beats-1:HalfBeats];
    end
  end

  // State for S2, zero above num_mshr.
  logic [NumMshr-1:0][axl_log2(Tgts+1)-1:0] slots_free;

  for (genvar g = 0; g < NumMshr; g++) begin : g_slot_cnt
    axl_popcount #(
      .N(Tgts)
    ) u_cnt (
      .vec_i  (~tv_q[g]),
      .count_o(slots_free[g])
    );
  end

  always_comb begin : stat_out
    stat_o = '0;
    for (int i = 0; i < NumMshr; i++) begin
      stat_o[i].half_in    = half_in_q[i];
      stat_o[i].slots_free = AXL_TGT_IDX_W'(slots_free[i]);
      stat_o[i].rd_pend    = |tv_q[i];
      stat_o[i].prefetch   = entry_q[i].prefetch;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry valid and free count
  // ---------------------------------------------------------------------------------------------
  always_comb begin : valid_next
    valid_d = (valid_q | alloc_oh) & ~free_oh;
  end

  always_comb begin : free_cnt_next
    free_cnt_d = free_cnt_q;
    if (alloc_valid_i && !free_valid_i) begin
      free_cnt_d = free_cnt_q - 1'b1;
    end else if (free_valid_i && !alloc_valid_i) begin
      free_cnt_d = free_cnt_q + 1'b1;
    end
  end

  assign free_cnt_o = free_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q    <= '0;
      rcvd_q     <= '0;
      ptr_q      <= '0;
      resp_q     <= '0;
      tv_q       <= '0;
      tg_q       <= '0;
      td_q       <= '0;
      older_q    <= '0;
      met_q      <= '0;
      fill_q     <= '0;
      busy_q     <= '0;
      free_cnt_q <= NumMshrCnt;
      op_valid_q <= 1'b0;
    end else begin
      valid_q    <= valid_d;
      rcvd_q     <= rcvd_d;
      ptr_q      <= ptr_d;
      resp_q     <= resp_d;
      tv_q       <= tv_d;
      tg_q       <= tg_d;
      td_q       <= td_d;
      older_q    <= older_d;
      met_q      <= met_d;
      fill_q     <= fill_d;
      busy_q     <= busy_d;
      free_cnt_q <= free_cnt_d;
      op_valid_q <= op_valid_d;
    end
  end

  // Output payload registers: loaded only together with their valid.
  always_ff @(posedge clk_i) begin : out_regs
    if (op_take) begin
      op_q <= op_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry read port (combinational)
  // ---------------------------------------------------------------------------------------------
  // An AND-OR selection by the decoded index (s3_oh), so that the depth is that of an OR tree: a
  // chain of overriding assignments per entry would put NumMshr multiplexers in a row on the
  // path from the S3 index through the FILL decision into the tag and data array writes.
  logic [AXL_RESP_W-1:0] rd_resp_or;

  always_comb begin : read_port
    rd_entry_o  = '0;
    rd_tgt_o    = '0;
    rd_merged_o = '0;
    rd_resp_or  = '0;
    rd_pend_o   = 1'b0;
    rd_met_o    = 1'b0;
    for (int i = 0; i < NumMshr; i++) begin
      rd_entry_o  = axl_mshr_alloc_t'(rd_entry_o | ({$bits(axl_mshr_alloc_t){s3_oh[i]}} &
                                                    entry_q[i]));
      rd_tgt_o    = axl_mshr_tgt_t'(rd_tgt_o | ({$bits(axl_mshr_tgt_t){s3_oh[i]}} &
                                                tgt_q[i][rd_tgt_idx_i[TgtW-1:0]]));
      rd_merged_o = rd_merged_o | ({AXL_LINE_BYTES{s3_oh[i]}} & merged_q[i]);
      rd_resp_or  = rd_resp_or | ({AXL_RESP_W{s3_oh[i]}} & resp_q[i]);
      rd_pend_o   = rd_pend_o | (s3_oh[i] && (|tv_q[i]));
      rd_met_o    = rd_met_o | (s3_oh[i] && met_q[i]);
    end
    rd_resp_o = axl_resp_e'(rd_resp_or);
  end


  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CntW-1:0] free_pop;
  logic            fwd_ok;
  logic            byp_ok;
  logic            fill_ok;
  logic            fill_last_ok;
  logic            free_ok;

  axl_popcount #(
    .N(NumMshr)
  ) u_free_pop (
    .vec_i  (~valid_q),
    .count_o(free_pop[axl_log2(NumMshr+1)-1:0])
  );
  if (CntW > axl_log2(NumMshr + 1)) begin : g_pop_pad
    assign free_pop[CntW-1:axl_log2(NumMshr+1)] = '0;
  end

  always_comb begin : chk_terms
    fill_ok      = 1'b0;
    fill_last_ok = 1'b0;
    free_ok      = 1'b0;
    fwd_ok       = 1'b1;
    byp_ok       = 1'b1;
    for (int i = 0; i < NumMshr; i++) begin
      // A FWD granted, and a half taken by the bypass (slot 0), only after every older valid
      // target of the entry has that half granted.
      if (op_q.mshr == AXL_MSHR_IDX_W'(i)) begin
        for (int u = 0; u < Tgts; u++) begin
          if (older_q[i][op_q.tgt[TgtW-1:0]][u] && tv_q[i][u] && !tg_q[i][u][op_q.half]) begin
            fwd_ok = 1'b0;
          end
        end
      end
      if (byp_claim[i] && (|(older_q[i][0] & tv_q[i]))) begin
        byp_ok = 1'b0;
      end
      if (fill_hdr_i.mshr == AXL_MSHR_IDX_W'(i)) begin
        // A fill beat is legal only for a valid entry whose refill went out and is incomplete.
        fill_ok      = valid_q[i] && rd_sent[i] && !(&rcvd_q[i]);
        fill_last_ok = (&(rcvd_q[i] | (Beats'(1) << ptr_q[i]))) == fill_hdr_i.last;
      end
      if (free_idx_i == AXL_MSHR_IDX_W'(i)) begin
        free_ok = valid_q[i] && fill_q[i] && !(|tv_q[i]);
      end
    end
  end

  `AXL_ASSERT(a_alloc_not_full, alloc_valid_i |-> any_free, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_pre_line_unique, pre_hit, clk_i, rst_ni)
  `AXL_ASSERT(a_alloc_no_merge, alloc_valid_i |-> !merge_i, clk_i, rst_ni)
  `AXL_ASSERT(a_byp_live, byp_take |-> (|(fill_oh & valid_q)) && f_tv, clk_i, rst_ni)
  `AXL_ASSERT(a_fwd_in_order, op_hs && (op_q.kind == AXL_MOP_FWD) |-> fwd_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_byp_in_order, byp_take |-> byp_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_fill_idle_mshr, fill_valid_i |-> fill_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_fill_last, fill_valid_i |-> fill_last_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_free_after_fill, free_valid_i |-> free_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_retry_after_fill, fill_retry_i |-> !free_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_tgt_slot_free, tgt_add_i |-> add_any, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_s3_one_op, {tgt_add_i, merge_i, free_valid_i, fill_retry_i, fwd_done_i},
                      clk_i, rst_ni)
  `AXL_ASSERT(a_free_cnt_range, free_cnt_q <= NumMshrCnt, clk_i, rst_ni)
  `AXL_ASSERT(a_free_cnt_match, free_cnt_q == free_pop, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_busy_onehot, busy_q, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_alloc_onehot, alloc_oh, clk_i, rst_ni)
  `AXL_ASSERT(a_op_gnt_req, op_take |-> ((op_gnt & op_cand) == op_gnt), clk_i, rst_ni)
  `AXL_ASSERT(a_op_stable, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {alloc_valid_i, fill_valid_i, free_valid_i, op_ready_i,
                                   mem_rd_ready_i, tgt_add_i, merge_i, fwd_done_i, fill_retry_i},
                    clk_i, rst_ni)
`endif

endmodule
