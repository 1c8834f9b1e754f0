// -----------------------------------------------------------------------------------------------
// axl_bank_s3 -- stage S3 of the bank pipeline: MSHR allocation, FILL write and the S4 record.
// Function : from the S3 operation and its S2 decision, and for FWD, FILL and secondary
//            accesses from the MSHR entry read through the MSHR file's read port: the FILL tag
//            and line write of the tag and data arrays (or its retry while a read target waits,
//            or while merged bytes of a failed or non-allocating refill find no eviction entry),
//            the MSHR allocation record of a miss, the secondary read target, write merge and
//            FWD completion of the entry, the MSHR free of a FILL, the response slots given back
//            by operations that will not answer, and the record of the operation for S4, which
//            is registered here with the write data and the MSHR line buffer.
// Latency  : combinational in S3; the S4 record, its write data and the FWD half are registered
//            at the end of S3.
// Handshake: none; an allocation is made only with a free MSHR (decided in S2) and a FILL frees
//            its entry the cycle it writes.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_s3
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t     Cfg  = AXL_CFG_GATEWAY,
  // S2 decision and S3 to S4 records, declared by axl_bank (widths follow Cfg)
  parameter type          dec_t = logic,
  parameter type          s4_t  = logic,
  // derived
  localparam int unsigned TagW = axl_tag_store_bits(Cfg),
  localparam int unsigned EntW = TagW + AXL_STATE_W,
  localparam int unsigned WayW = axl_w(Cfg.num_ways),
  localparam int unsigned SetW = axl_w(Cfg.sets_per_bank)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // operation and decision in S3
  input  axl_bank_op_t                s3_op_i,
  input  axl_wline_t                  s3_wline_i,
  input  dec_t    s3_dec_i,
  output logic                        s3_tag_op_o,    // demand, prefetch or maintenance decided
  output logic [SetW-1:0]             s3_set_o,
  // MSHR file read port (entry rd_idx_o, target slot s3_op_i.tgt)
  output logic [AXL_MSHR_IDX_W-1:0]   rd_idx_o,
  input  axl_mshr_alloc_t             mrd_entry_i,
  input  axl_mshr_tgt_t               mrd_tgt_i,
  input  logic [AXL_LINE_W-1:0]       mrd_data_i,
  input  logic [AXL_LINE_BYTES-1:0]   mrd_merged_i,
  input  axl_resp_e                   mrd_resp_i,
  input  logic                        mrd_pend_i,     // a read target still waits
  input  logic                        mrd_met_i,      // a demand access met the entry
  // an eviction entry is left for the merged bytes of a FILL (after the operation in S4)
  input  logic                        wb_room_i,
  // FILL write of the tag and data arrays, refill error
  output logic                        fill_tag_wr_o,
  output logic                        fill_data_wr_o,
  output logic [SetW-1:0]             fill_set_o,
  output logic [WayW-1:0]             fill_way_o,
  output logic [EntW-1:0]             fill_wentry_o,
  output logic                        fill_err_o,
  // MSHR allocation of a miss and free of a FILL
  output logic                        alloc_valid_o,
  output axl_mshr_alloc_t             alloc_o,
  output axl_wline_t                  alloc_wline_o,
  output logic                        free_valid_o,
  output logic                        fill_retry_o,
  output logic                        fill_wb_o,      // FILL that writes back merged bytes
  // secondary access of entry rd_idx_o, and FWD completion
  output logic                        tgt_add_o,
  output axl_mshr_tgt_t               tgt_o,
  output logic                        merge_o,
  output logic                        met_o,
  output logic                        fwd_done_o,
  // events: a prefetch allocated an MSHR, a demand access met a prefetch's MSHR
  output logic                        pf_issued_o,
  output logic                        pf_late_o,
  // response slots given back by operations that will not answer
  output logic                        rd_give_o,
  output logic                        ack_give_o,
  // operation in S4
  output logic                        s4_valid_o,
  output s4_t     s4_o,
  output axl_wline_t                  s4_wline_o,
  output logic [AXL_LINE_W-1:0]       s4_mshr_line_o
);

  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned BeatShift = $clog2(Cfg.mem_data_w / 8);

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank_s3: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_types, ($bits(dec_t) > 1) && ($bits(s4_t) > 1),
                  "axl_bank_s3: the record type parameters must be given")


  logic                  s3_tag_op;
  logic [SetW-1:0]       s3_set;
  logic                  fill_ok;
  logic                  is_fill;
  logic                  fill_wb;       // merged bytes that only memory can keep
  logic                  fill_perf;     // FILL performed (else retried)
  logic                  mshr_rd;       // S3 reads the line buffer for a response
  logic                  fill_tag_wr;   // FILL of an allocating entry writes its tag
  logic [TagW-1:0]       fill_tag;
  axl_line_state_t       fill_st;
  logic                  s3_rd_push;
  logic                  s3_ack_push;
  s4_t                   s3_to_s4;
  s4_t                   s4_q;
  logic                  s4_valid_q;
  axl_wline_t            s4_wline_q;

  assign s3_set    = s3_op_i.req.la[BankBits+:SetW];
  assign s3_tag_op = (s3_op_i.kind == AXL_BANK_OP_REQ) || (s3_op_i.kind == AXL_BANK_OP_PF)
                  || (s3_op_i.kind == AXL_BANK_OP_MNT);

  assign s3_tag_op_o   = s3_tag_op;
  assign s3_set_o      = s3_set;
  assign alloc_valid_o = s3_tag_op && s3_dec_i.alloc;
  assign rd_idx_o      = s3_tag_op ? s3_dec_i.mshr_idx : s3_op_i.mshr;

  // ---------------------------------------------------------------------------------------------
  // Secondary accesses and FWD completion
  // ---------------------------------------------------------------------------------------------
  assign tgt_add_o   = s3_tag_op && s3_dec_i.tgt_add;
  assign merge_o     = s3_tag_op && s3_dec_i.tgt_merge;
  assign met_o       = s3_tag_op && (s3_dec_i.tgt_add || s3_dec_i.tgt_merge || s3_dec_i.mshr_rsp);
  assign fwd_done_o  = (s3_op_i.kind == AXL_BANK_OP_FWD);
  assign pf_issued_o = (s3_op_i.kind == AXL_BANK_OP_PF) && s3_dec_i.alloc;
  assign pf_late_o   = (s3_op_i.kind == AXL_BANK_OP_REQ) && s3_dec_i.evt_pf_late;
  assign mshr_rd     = (s3_op_i.kind == AXL_BANK_OP_FWD) || (s3_tag_op && s3_dec_i.mshr_rsp);

  always_comb begin : target_record
    tgt_o          = '0;
    tgt_o.kind     = AXL_TGT_READ;
    tgt_o.port     = s3_op_i.req.port;
    tgt_o.rob_slot = s3_op_i.req.rob_slot;
    tgt_o.half     = s3_op_i.req.offset[AXL_OFFSET_W-1];
  end

  // ---------------------------------------------------------------------------------------------
  // FILL: line, victim way and state come from the MSHR entry. It is performed only when no read
  // target waits (one recorded after the FILL was granted gets its FWDs first) and, if merged
  // write bytes must go to memory (refill error, or no way to keep the line), when an eviction
  // entry is left; otherwise the MSHR file offers it again.
  // ---------------------------------------------------------------------------------------------
  assign is_fill        = (s3_op_i.kind == AXL_BANK_OP_FILL);
  assign fill_ok        = !axl_resp_is_err(mrd_resp_i);
  assign fill_wb        = (|mrd_merged_i) && (!fill_ok || !mrd_entry_i.allocate);
  assign fill_perf      = is_fill && !mrd_pend_i && (!fill_wb || wb_room_i);
  assign free_valid_o   = fill_perf;
  assign fill_retry_o   = is_fill && !fill_perf;
  assign fill_wb_o      = is_fill && fill_wb;
  assign fill_tag       = TagW'(axl_tag_of(Cfg, mrd_entry_i.la));
  assign fill_tag_wr    = fill_perf && mrd_entry_i.allocate;
  assign fill_tag_wr_o  = fill_tag_wr;
  assign fill_data_wr_o = fill_tag_wr && fill_ok;
  assign fill_set_o     = mrd_entry_i.la[BankBits+:SetW];
  assign fill_way_o     = mrd_entry_i.way[WayW-1:0];
  assign fill_wentry_o  = {fill_tag, fill_st};
  assign fill_err_o     = fill_perf && !fill_ok;

  // A line that a demand access met while in flight is not marked prefetched: it was counted.
  always_comb begin : fill_state
    fill_st              = '0;
    fill_st.part         = mrd_entry_i.part;
    if (fill_ok) begin
      fill_st.valid      = 1'b1;
      fill_st.dirty      = (mrd_entry_i.tgt.kind == AXL_TGT_WRITE) || (|mrd_merged_i);
      fill_st.prefetched = mrd_entry_i.prefetch && !mrd_met_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MSHR allocation record of a miss
  // ---------------------------------------------------------------------------------------------
  always_comb begin : mshr_alloc
    alloc_o               = '0;
    alloc_o.la            = s3_op_i.req.la;
    alloc_o.way           = AXL_WAY_IDX_W'(s3_dec_i.way);
    alloc_o.allocate      = s3_dec_i.allocate;
    alloc_o.part          = s3_op_i.req.part;
    alloc_o.prefetch      = (s3_op_i.kind == AXL_BANK_OP_PF);
    alloc_o.full_line     = s3_dec_i.full_line;
    alloc_o.crit_beat     = AXL_BEAT_IDX_W'(s3_op_i.req.offset >> BeatShift);
    alloc_o.tgt.kind      = s3_dec_i.tgt;
    alloc_o.tgt.port      = s3_op_i.req.port;
    alloc_o.tgt.rob_slot  = s3_op_i.req.rob_slot;
    alloc_o.tgt.wtrk      = s3_op_i.req.wtrk;
    alloc_o.tgt.half      = s3_op_i.req.offset[AXL_OFFSET_W-1];
    alloc_wline_o.data    = s3_wline_i.data;
    alloc_wline_o.mask    = (s3_dec_i.tgt == AXL_TGT_WRITE) ? s3_wline_i.mask : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Responses pushed by S4, and reserved slots given back here when there are none
  // ---------------------------------------------------------------------------------------------
  assign s3_rd_push  = (s3_tag_op && s3_dec_i.rsp_rd) || (s3_op_i.kind == AXL_BANK_OP_FWD);
  assign s3_ack_push = s3_tag_op && s3_dec_i.rsp_ack;
  assign rd_give_o   = s3_op_i.rd_resv && !s3_rd_push;
  assign ack_give_o  = s3_op_i.ack_resv && !s3_ack_push;

  // ---------------------------------------------------------------------------------------------
  // S3 to S4 record
  // ---------------------------------------------------------------------------------------------
  always_comb begin : s3_record
    s3_to_s4            = '0;
    s3_to_s4.kind       = s3_op_i.kind;
    s3_to_s4.req        = s3_op_i.req;
    s3_to_s4.set        = s3_set;
    s3_to_s4.way        = s3_dec_i.way;
    s3_to_s4.data_rd    = s3_tag_op && s3_dec_i.data_rd;
    s3_to_s4.read_hit   = (s3_tag_op && s3_dec_i.rsp_rd && s3_dec_i.data_rd
                           && (s3_op_i.req.op == AXL_OP_READ))
                       || ((s3_op_i.kind == AXL_BANK_OP_MNT) && s3_dec_i.data_rd
                           && (s3_op_i.mnt.kind == AXL_BANK_MNT_SCRUB));
    s3_to_s4.rsp_rd     = s3_rd_push;
    s3_to_s4.rsp_both   = (s3_op_i.kind != AXL_BANK_OP_FWD);
    s3_to_s4.rsp_mshr   = mshr_rd;
    s3_to_s4.rsp_half   = (s3_op_i.kind == AXL_BANK_OP_FWD) ? s3_op_i.half
                                                            : s3_op_i.req.offset[AXL_OFFSET_W-1];
    s3_to_s4.rsp_ack    = s3_ack_push;
    s3_to_s4.resp       = s3_dec_i.resp;
    s3_to_s4.port       = s3_op_i.req.port;
    s3_to_s4.rob_slot   = s3_op_i.req.rob_slot;
    s3_to_s4.wtrk       = s3_op_i.req.wtrk;
    s3_to_s4.evict      = s3_tag_op && s3_dec_i.evict;
    s3_to_s4.victim_tag = s3_dec_i.victim_tag;
    s3_to_s4.wmb_inv    = s3_tag_op && s3_dec_i.wmb_inv;
    s3_to_s4.wb_write   = s3_tag_op && s3_dec_i.wb_write;
    s3_to_s4.wb_merge   = s3_dec_i.wb_merge;
    s3_to_s4.wb_idx     = s3_dec_i.wb_idx;
    s3_to_s4.wmb_ins    = s3_tag_op && s3_dec_i.wmb_ins;
    s3_to_s4.age        = s3_op_i.age;
    s3_to_s4.ue_chk     = s3_tag_op && s3_dec_i.ue_chk;
    s3_to_s4.ue_dirty   = s3_dec_i.ue_dirty;
    s3_to_s4.vic_poison = s3_dec_i.vic_poison;
    s3_to_s4.scrub_fix  = (s3_op_i.kind == AXL_BANK_OP_MNT) && s3_dec_i.scrub_line;
    // A write or atomic that S2 did not replay is done with its landing slot after S4 (unless
    // S4 retries it): its line is in the S4 line register from here on.
    s3_to_s4.land_rel   = (s3_op_i.kind == AXL_BANK_OP_REQ) && axl_op_has_line(s3_op_i.req.op)
                       && !s3_dec_i.replay;
    if (mshr_rd) begin
      s3_to_s4.resp = mrd_resp_i;
    end
    if (s3_op_i.kind == AXL_BANK_OP_FWD) begin
      s3_to_s4.port     = mrd_tgt_i.port;
      s3_to_s4.rob_slot = mrd_tgt_i.rob_slot;
    end
    if (fill_perf && fill_wb) begin
      // merged bytes of a line that is not kept: a partial write-back, strobes from the mask
      s3_to_s4.wb_write  = 1'b1;
      s3_to_s4.req.la    = mrd_entry_i.la;
      s3_to_s4.req.part  = mrd_entry_i.part;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S4 stage registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : s4_ctrl
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_q       <= '0;
    end else begin
      s4_valid_q <= (s3_op_i.kind != AXL_BANK_OP_NONE);
      s4_q       <= s3_to_s4;
    end
  end

  // One S4 line register: an operation that S4 answers from the MSHR line buffer (a FWD or a
  // read of a line in the buffer) has no write line, and a write, an atomic or a FILL with a
  // write-back has no line buffer response, so the two never share an S4 cycle.
  always_ff @(posedge clk_i) begin : s4_data
    if (mshr_rd) begin
      s4_wline_q <= '{data: mrd_data_i, mask: '0};
    end else if (s3_op_i.kind == AXL_BANK_OP_REQ) begin
      s4_wline_q <= s3_wline_i;
    end else if (fill_perf && fill_wb) begin
      s4_wline_q <= '{data: mrd_data_i, mask: mrd_merged_i};
    end
  end

  assign s4_valid_o     = s4_valid_q;
  assign s4_o           = s4_q;
  assign s4_wline_o     = s4_wline_q;
  assign s4_mshr_line_o = s4_wline_q.data;

  // Record fields that the tag and data arrays, the MSHR file and the status read beside S3.
  logic unused_fields;
  assign unused_fields = ^{s3_op_i.replayed, s3_op_i.ue, s3_op_i.tgt, s3_op_i.mnt, s3_dec_i,
                           mrd_entry_i.crit_beat, mrd_entry_i.full_line, mrd_entry_i.tgt,
                           mrd_tgt_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_rd_push_reserved, s3_rd_push |-> s3_op_i.rd_resv, clk_i, rst_ni)
  `AXL_ASSERT(a_ack_push_reserved, s3_ack_push |-> s3_op_i.ack_resv, clk_i, rst_ni)
  `AXL_ASSERT(a_secondary_one, s3_tag_op |-> $onehot0({s3_dec_i.alloc, s3_dec_i.tgt_add,
                                                       s3_dec_i.tgt_merge, s3_dec_i.mshr_rsp}),
              clk_i, rst_ni)

endmodule
