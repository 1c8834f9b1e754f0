// -----------------------------------------------------------------------------------------------
// axl_bank_s4 -- stage S4 of the bank pipeline: correction, merge, responses and write-backs.
// Function : corrects the eight words read in S3 (axl_bank_merge), forwards newer write merge
//            buffer words of the location, merges the bytes of a partial write, and writes the
//            result to the read data queue (a whole line, or one half or the whole of an MSHR
//            line buffer; the MSHR file's fill bypass takes a cycle without a push), the ack queue,
//            the write merge buffer (partial writes, in-place corrections of read hits) or the
//            eviction buffer (dirty victims with the line address rebuilt from tag, set and
//            bank; non-allocating write-backs). A read or atomic hit (ue_chk) whose line has an
//            uncorrectable word answers nothing and is retried (ue_retry_o, to the replay
//            queue). Holds the write merge buffer, the atomic unit (line lock and the ALU stage
//            after S4, whose result goes into the merge buffer) and the response queues with
//            their reservation counts.
// Latency  : the S4 operation writes the queues and buffers at the end of S4; queue heads are
//            presented from queue storage; a merge into an eviction entry is re-checked in S4.
// Handshake: rdata and wack valid/ready from queue storage; S0 takes a response slot with
//            rd_take_i / ack_take_i only when rd_slot_o / ack_slot_o; S3 gives unused ones back.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_s4
  import axl_pkg::*;
#(
  parameter axl_cfg_t    Cfg      = AXL_CFG_GATEWAY,
  parameter int unsigned BankIdx  = 0,
  parameter int unsigned RdqDepth = 8,  // read data queue, lines
  parameter int unsigned AckDepth = 8,  // ack queue
  parameter int unsigned WmbDepth = 4,  // write merge buffer entries
  // derived
  localparam int unsigned TagW     = axl_tag_bits(Cfg),
  localparam int unsigned WayW     = axl_w(Cfg.num_ways),
  localparam int unsigned SetW     = axl_w(Cfg.sets_per_bank),
  localparam int unsigned KeyW     = SetW + WayW,
  localparam int unsigned WmbCntW  = $clog2(WmbDepth + 1)
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  // operation in S4 (registered S3 record)
  input  logic                                       s4_valid_i,
  input  logic [AXL_LA_W-1:0]                        s4_la_i,
  input  logic [AXL_PART_W-1:0]                      s4_part_i,
  input  logic [SetW-1:0]                            s4_set_i,
  input  logic [WayW-1:0]                            s4_way_i,
  input  logic                                       s4_data_rd_i,   // the line was read in S3
  input  logic                                       s4_read_hit_i,  // in-place fix allowed
  input  logic                                       s4_rsp_rd_i,
  input  logic                                       s4_rsp_both_i,  // whole line, else a half
  input  logic                                       s4_rsp_half_i,  // half sent first
  input  logic                                       s4_rsp_ack_i,
  input  axl_resp_e                                  s4_resp_i,
  input  logic [AXL_PORT_IDX_W-1:0]                  s4_port_i,
  input  logic [AXL_ROB_IDX_W-1:0]                   s4_rob_slot_i,
  input  logic [AXL_WTRK_IDX_W-1:0]                  s4_wtrk_i,
  input  logic                                       s4_evict_i,     // dirty victim
  input  logic                                       s4_vic_poison_i, // the line is poisoned
  input  logic                                       s4_ue_chk_i,    // retry on a UE word
  output logic                                       ue_retry_o,     // retried: no answer
  input  logic                                       s4_mnt_i,       // maintenance or scrub
  input  logic [TagW-1:0]                            s4_victim_tag_i,
  input  logic                                       s4_wmb_inv_i,   // drop the victim's entry
  input  logic                                       s4_wmb_ins_i,   // partial write
  input  logic                                       s4_wb_write_i,  // non-allocating write
  input  logic                                       s4_wb_merge_i,  // S2 found an entry
  input  logic [AXL_WB_TRK_IDX_W-1:0]                s4_wb_idx_i,
  input  axl_wline_t                                 s4_wline_i,
  input  axl_req_t                                   s4_req_i,       // atomic operand fields
  // atomic unit: locks of the S2 operation, performed atomic in S3
  input  logic [AXL_LA_W-1:0]                        s2_la_i,
  input  logic                                       s2_wr_i,        // S2 holds a write
  output logic                                       at_set_lock_o,
  output logic                                       at_line_lock_o,
  input  logic                                       s3_at_i,
  input  logic [AXL_LA_W-1:0]                        s3_la_i,
  output logic [1:0]                                 at_pend_o,      // atomics in S4 and S5
  output logic                                       unlock_valid_o, // a line lock ends
  output logic [AXL_LA_W-1:0]                        unlock_la_o,
  input  logic                                       s4_rsp_mshr_i,  // data from the MSHR
  input  logic [AXL_LINE_W-1:0]                      s4_mshr_line_i, // MSHR line buffer (S3)
  // data array codewords read in S3
  input  logic [AXL_WORDS-1:0][AXL_CW_W-1:0]         da_rcode_i,
  // younger operations: merge buffer entries they may need, whole-word writes in S3
  input  logic                                       s3_wmb_ins_i,
  input  logic                                       s2_write_i,
  input  logic                                       s3_clr_i,
  input  logic [KeyW-1:0]                            s3_clr_key_i,
  input  logic [AXL_WORDS-1:0]                       s3_clr_wmask_i,
  // write merge buffer drain into the data array, and its free entries
  output logic                                       drain_valid_o,
  output logic [KeyW-1:0]                            drain_key_o,
  output logic [AXL_WORDS-1:0][AXL_WORD_W-1:0]       drain_data_o,
  output logic [AXL_WORDS-1:0]                       drain_wmask_o,
  output logic [AXL_WORDS-1:0]                       drain_poison_o,
  input  logic                                       drain_i,
  output logic [WmbCntW-1:0]                         wmb_free_o,
  output logic                                       wmb_full_o,
  // way power gating: ways with a merge buffer entry, or an insert of S4 or S5 due
  output logic [Cfg.num_ways-1:0]                    wmb_ways_o,
  // response slot reservation
  input  logic                                       rd_take_i,
  input  logic                                       rd_give_i,
  output logic                                       rd_slot_o,
  // fill bypass from the MSHR file: one half of a read line, beside S4's pushes (valid/ready)
  input  logic                                       byp_valid_i,
  input  axl_rdata_t                                 byp_i,
  output logic                                       byp_ready_o,
  input  logic                                       ack_take_i,
  input  logic                                       ack_give_i,
  output logic                                       ack_slot_o,
  // responses to the response crossbar (valid/ready)
  output logic                                       rdata_valid_o,
  output axl_rdata_t                                 rdata_o,
  input  logic                                       rdata_ready_i,
  output logic                                       wack_valid_o,
  output axl_wack_t                                  wack_o,
  input  logic                                       wack_ready_i,
  // eviction buffer: state for the merge re-check, and the write
  input  logic [AXL_MAX_WB_TRK-1:0]                  wb_valid_i,
  input  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0]    wb_la_i,
  input  logic [AXL_MAX_WB_TRK-1:0]                  wb_issued_i,
  output logic                                       wb_wr_o,
  output logic                                       wb_wr_merge_o,
  output logic [AXL_WB_TRK_IDX_W-1:0]                wb_wr_idx_o,
  output logic [AXL_LA_W-1:0]                        wb_wr_la_o,
  output logic [AXL_PART_W-1:0]                      wb_wr_part_o,
  output logic [AXL_LINE_W-1:0]                      wb_wr_data_o,
  output logic [AXL_LINE_BYTES-1:0]                  wb_wr_mask_o,
  output logic [AXL_WORDS-1:0]                       wb_wr_poison_o,
  // data error of the line read (to the error report)
  output logic                                       data_ue_o,
  output logic                                       data_ce_o,
  output logic [AXL_WORD_IDX_W-1:0]                  err_word_o,
  output logic [AXL_SYND_W-1:0]                      err_synd_o,
  output logic [AXL_LA_W-1:0]                        err_la_o
);

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank_s4: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_bank, BankIdx < Cfg.num_banks, "axl_bank_s4: BankIdx out of range")
  `AXL_ELAB_CHECK(g_chk_depths, (RdqDepth >= 1) && (AckDepth >= 1) && (WmbDepth >= 1),
                  "axl_bank_s4: queue and merge buffer depths out of range")

  logic [AXL_LINE_W-1:0]                s4_line;
  logic [AXL_LINE_W-1:0]                s4_merged;
  logic [AXL_WORDS-1:0]                 s4_ce;
  logic [AXL_WORDS-1:0]                 s4_ue;
  logic [AXL_WORDS-1:0]                 s4_wr_words;
  logic [AXL_WORDS-1:0]                 s4_ce_words;
  logic                                 s4_ce_fix;
  logic [AXL_LA_W-1:0]                  victim_la;
  axl_resp_e                            s4_rd_resp;
  axl_wack_t                            s4_ack;
  logic                                 wmb_hit;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] wmb_data;
  logic [AXL_WORDS-1:0]                 wmb_wmask;
  logic [AXL_WORDS-1:0]                 wmb_poison;
  logic [AXL_WORDS-1:0]                 wmb_ins_poison;
  logic                                 wmb_ins;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] wmb_ins_data;
  logic [AXL_WORDS-1:0]                 wmb_ins_wmask;
  logic [KeyW-1:0]                      s4_key;
  logic [WmbDepth-1:0]                  wmb_ent_valid;
  logic [WmbDepth-1:0][KeyW-1:0]        wmb_ent_key;
  logic                                 s4_at;
  logic                                 at_ins;
  logic [KeyW-1:0]                      at_ins_key;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] at_ins_data;
  logic [AXL_WORDS-1:0]                 at_ins_wmask;
  logic                                 ue_retry;

  assign s4_key = {s4_set_i, s4_way_i};

  // ---------------------------------------------------------------------------------------------
  // Correction, merge buffer forwarding, byte merge of a partial write
  // ---------------------------------------------------------------------------------------------
  axl_bank_merge u_merge (
    .rcode_i    (da_rcode_i),
    .fwd_hit_i  (wmb_hit),
    .fwd_data_i (wmb_data),
    .fwd_wmask_i(wmb_wmask),
    .fwd_poison_i(wmb_poison),
    .wr_data_i  (s4_wline_i.data),
    .wr_mask_i  (s4_wline_i.mask),
    .line_o     (s4_line),
    .merged_o   (s4_merged),
    .ce_o       (s4_ce),
    .ue_o       (s4_ue),
    .err_word_o (err_word_o),
    .err_synd_o (err_synd_o)
  );

  always_comb begin : write_words
    for (int w = 0; w < int'(AXL_WORDS); w++) begin
      s4_wr_words[w] = |s4_wline_i.mask[8*w+:8];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write merge buffer
  // ---------------------------------------------------------------------------------------------
  // An in-place correction of a read hit goes through the merge buffer when it has room that
  // no younger write or atomic in S2 or S3 may still need, beside an atomic result written in
  // the same cycle. Words that a younger whole-word write in S3
  // puts into the array at this location in this cycle are left out: their corrected old
  // values would otherwise drain over the new data later.
  assign s4_ce_words = s4_ce & ~((s3_clr_i && (s3_clr_key_i == s4_key)) ? s3_clr_wmask_i : '0);
  assign s4_ce_fix   = s4_valid_i && s4_read_hit_i && (|s4_ce_words) && !(|s4_ue)
                    && !s4_vic_poison_i
                    && ((int'(wmb_free_o) - int'(s3_wmb_ins_i) - int'(s2_write_i)
                         - int'(at_ins)) >= 1);

  always_comb begin : wmb_insert
    wmb_ins       = s4_valid_i && (s4_wmb_ins_i || s4_ce_fix);
    wmb_ins_data  = s4_wmb_ins_i ? s4_merged : s4_line;
    wmb_ins_wmask = s4_wmb_ins_i ? s4_wr_words : s4_ce_words;
    // A partial write merged over an uncorrectable word keeps that word poisoned.
    wmb_ins_poison = s4_wmb_ins_i ? (s4_wr_words & s4_ue) : '0;
  end

  axl_wmb #(
    .Entries(WmbDepth),
    .KeyW   (KeyW)
  ) u_wmb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lk_key_i     (s4_key),
    .lk_hit_o     (wmb_hit),
    .lk_data_o    (wmb_data),
    .lk_wmask_o   (wmb_wmask),
    .lk_poison_o  (wmb_poison),
    .ins_i        (wmb_ins),
    .ins_key_i    (s4_key),
    .ins_data_i   (wmb_ins_data),
    .ins_wmask_i  (wmb_ins_wmask),
    .ins_poison_i (wmb_ins_poison),
    .at_ins_i     (at_ins),
    .at_ins_key_i (at_ins_key),
    .at_ins_data_i(at_ins_data),
    .at_ins_wmask_i(at_ins_wmask),
    .inv_i        (s4_valid_i && s4_wmb_inv_i),
    .inv_key_i    (s4_key),
    .clr_i        (s3_clr_i),
    .clr_key_i    (s3_clr_key_i),
    .clr_wmask_i  (s3_clr_wmask_i),
    .drain_valid_o(drain_valid_o),
    .drain_key_o  (drain_key_o),
    .drain_data_o (drain_data_o),
    .drain_wmask_o(drain_wmask_o),
    .drain_poison_o(drain_poison_o),
    .drain_i      (drain_i),
    .free_cnt_o   (wmb_free_o),
    .full_o       (wmb_full_o),
    .ent_valid_o  (wmb_ent_valid),
    .ent_key_o    (wmb_ent_key)
  );

  // Way power gating: the ways that the merge buffer will still write (its entries, the S4
  // operation's location, an atomic result of S5), keys {set, way}.
  always_comb begin : wmb_ways
    wmb_ways_o = '0;
    for (int e = 0; e < int'(WmbDepth); e++) begin
      if (wmb_ent_valid[e]) begin
        wmb_ways_o[wmb_ent_key[e][WayW-1:0]] = 1'b1;
      end
    end
    if (s4_valid_i) begin
      wmb_ways_o[s4_key[WayW-1:0]] = 1'b1;
    end
    if (at_ins) begin
      wmb_ways_o[at_ins_key[WayW-1:0]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Atomic unit: the original line of an atomic is its read response (below); the result word
  // is written into the merge buffer one stage later.
  // ---------------------------------------------------------------------------------------------
  axl_atomic_unit #(
    .KeyW  (KeyW),
    .SetLsb(axl_bank_bits(Cfg)),
    .SetW  (SetW)
  ) u_atomic (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s2_la_i       (s2_la_i),
    .s2_write_i    (s2_wr_i),
    .set_lock_o    (at_set_lock_o),
    .line_lock_o   (at_line_lock_o),
    .s3_at_i       (s3_at_i),
    .s3_la_i       (s3_la_i),
    .s4_at_o       (s4_at),
    .s4_req_i      (s4_req_i),
    .s4_key_i      (s4_key),
    .s4_line_i     (s4_line),
    .s4_ue_i       (|s4_ue),
    .s4_wdata_i    (s4_wline_i.data),
    .ins_o         (at_ins),
    .ins_key_o     (at_ins_key),
    .ins_data_o    (at_ins_data),
    .ins_wmask_o   (at_ins_wmask),
    .pend_o        (at_pend_o),
    .unlock_valid_o(unlock_valid_o),
    .unlock_la_o   (unlock_la_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------
  // A read or atomic hit of a cached line that is not poisoned is not answered when the line
  // has an uncorrectable word: it goes back to the replay queue (the bank chapter, ECC
  // handling), and its response slots are given back here. The atomic unit writes no result.
  assign ue_retry   = s4_valid_i && s4_ue_chk_i && (|s4_ue);
  assign ue_retry_o = ue_retry;

  // Read data: a whole line (critical half first) or one forwarded half; an uncorrectable
  // word in the line read makes the response an error.
  always_comb begin : read_response
    s4_rd_resp = s4_resp_i;
    if (s4_data_rd_i && (|s4_ue)) begin
      s4_rd_resp = AXL_RESP_SLVERR;
    end
  end

  // An atomic whose line has an uncorrectable word writes nothing and answers SLVERR.
  assign s4_ack = '{
      port: s4_port_i,
      wtrk: s4_wtrk_i,
      resp: (s4_at && (|s4_ue)) ? AXL_RESP_SLVERR : s4_resp_i
    };

  axl_bank_rspq #(
    .RdDepth (RdqDepth),
    .AckDepth(AckDepth)
  ) u_rspq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_take_i      (rd_take_i),
    .rd_give_i      (rd_give_i),
    .rd_give2_i     (ue_retry && s4_rsp_rd_i),
    .rd_slot_o      (rd_slot_o),
    .byp_valid_i    (byp_valid_i),
    .byp_i          (byp_i),
    .byp_ready_o    (byp_ready_o),
    .ack_take_i     (ack_take_i),
    .ack_give_i     (ack_give_i),
    .ack_give2_i    (ue_retry && s4_rsp_ack_i),
    .ack_slot_o     (ack_slot_o),
    .rd_push_i      (s4_valid_i && s4_rsp_rd_i && !ue_retry),
    .rd_busy_i      (s4_valid_i && s4_rsp_rd_i),
    .rd_port_i      (s4_port_i),
    .rd_rob_slot_i  (s4_rob_slot_i),
    .rd_resp_i      (s4_rd_resp),
    .rd_first_half_i(s4_rsp_half_i),
    .rd_both_i      (s4_rsp_both_i),
    // a response without a line read (an atomic answered with its refill's error, an
    // uncorrectable tag) carries zero data
    .rd_data_i      (s4_rsp_mshr_i ? s4_mshr_line_i : (s4_data_rd_i ? s4_line : '0)),
    .ack_push_i     (s4_valid_i && s4_rsp_ack_i && !ue_retry),
    .ack_i          (s4_ack),
    .rdata_valid_o  (rdata_valid_o),
    .rdata_o        (rdata_o),
    .rdata_ready_i  (rdata_ready_i),
    .wack_valid_o   (wack_valid_o),
    .wack_o         (wack_o),
    .wack_ready_i   (wack_ready_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Victims and non-allocating write-backs into the eviction buffer
  // ---------------------------------------------------------------------------------------------
  axl_line_addr #(
    .Cfg(Cfg)
  ) u_victim_la (
    .tag_i      (AXL_MAX_TAG_W'(s4_victim_tag_i)),
    .set_i      (AXL_SET_IDX_W'(s4_set_i)),
    .bank_i     (AXL_BANK_IDX_W'(BankIdx)),
    .hash_mask_i(hash_mask_i),
    .la_o       (victim_la)
  );

  // A write-back merges only into an entry that still holds its line and is not issued in this
  // cycle; an entry issued since S2 makes it take the entry reserved for it at S2 instead.
  always_comb begin : evict_write
    wb_wr_o        = s4_valid_i && (s4_evict_i || s4_wb_write_i);
    wb_wr_merge_o  = 1'b0;
    wb_wr_la_o     = victim_la;
    wb_wr_data_o   = s4_line;
    wb_wr_mask_o   = '1;
    // uncorrectable words of the victim; every word of a poisoned line
    wb_wr_poison_o = s4_ue | (s4_vic_poison_i ? '1 : '0);
    if (s4_wb_write_i) begin
      wb_wr_merge_o  = s4_wb_merge_i && wb_valid_i[s4_wb_idx_i] && !wb_issued_i[s4_wb_idx_i]
                    && (wb_la_i[s4_wb_idx_i] == s4_la_i);
      wb_wr_la_o     = s4_la_i;
      wb_wr_data_o   = s4_wline_i.data;
      wb_wr_mask_o   = s4_wline_i.mask;
      wb_wr_poison_o = '0;
    end
  end
  assign wb_wr_idx_o  = s4_wb_idx_i;
  assign wb_wr_part_o = s4_part_i;

  // ---------------------------------------------------------------------------------------------
  // Data errors of the line read in S3
  // ---------------------------------------------------------------------------------------------
  // The words of a poisoned line are not checked again: its error was counted when the line was
  // poisoned, and every later read of it answers SLVERR whatever its words hold.
  assign data_ue_o = s4_valid_i && s4_data_rd_i && (|s4_ue) && !s4_vic_poison_i;
  assign data_ce_o = s4_valid_i && s4_data_rd_i && (|s4_ce) && !s4_vic_poison_i;
  // a maintenance or scrub read names its line by the way's tag, as a victim does
  assign err_la_o  = (s4_evict_i || s4_mnt_i) ? victim_la : s4_la_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_wmb_ins_room, wmb_ins |-> (wmb_free_o != '0) || wmb_hit, clk_i, rst_ni)
  `AXL_ASSERT(a_merge_unissued, wb_wr_o && wb_wr_merge_o |-> !wb_issued_i[s4_wb_idx_i], clk_i,
              rst_ni)
  `AXL_ASSERT(a_one_buffer_write, s4_valid_i |-> !(s4_evict_i && s4_wb_write_i), clk_i, rst_ni)
  `AXL_ASSERT(a_atomic_reads_line, s4_at |-> s4_valid_i && s4_data_rd_i && s4_rsp_ack_i, clk_i,
              rst_ni)
  `AXL_ASSERT(a_atomic_no_partial, s4_at |-> !s4_wmb_ins_i && !s4_evict_i && !s4_wb_write_i, clk_i,
              rst_ni)
  `AXL_ASSERT(
    a_retry_hit,
    ue_retry |-> s4_data_rd_i && !s4_rsp_mshr_i && !s4_evict_i && !s4_wmb_ins_i && !s4_wb_write_i,
    clk_i, rst_ni)
  `AXL_ASSERT(a_rsp_link_known, s4_valid_i |-> !$isunknown({s4_rsp_rd_i, s4_rsp_ack_i}), clk_i,
              rst_ni)

endmodule
