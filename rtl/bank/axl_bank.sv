// -----------------------------------------------------------------------------------------------
// axl_bank -- one bank of the cache: five-stage pipeline with tag and data arrays, MSHR file,
//             eviction buffer, write merge buffer, replay queue and response queues.
// Function : S0 (axl_bank_s0) arbitrates MSHR FWD/FILL, replays, merge buffer drains,
//            maintenance, demand, prefetch and scrub and reserves the response slot; S1 reads
//            the tags of all ways and the replacement state (axl_bank_arrays); S2 (axl_bank_s2)
//            checks and compares the tags, finds hazards and resources and decides (the
//            serialization point); S3 accesses the data array and writes tag state
//            (axl_bank_arrays), allocates and frees MSHRs (axl_bank_s3); S4 (axl_bank_s4)
//            corrects the data, forwards merge buffer words and writes the response, victim and
//            merge queues.
// Latency  : demand request registered into the input queue; S0 the next cycle; response queue
//            written five edges after the input queue; an unloaded read hit is presented on
//            rdata_valid_o six cycles after req_valid_i.
// Handshake: req credited (req_credit_o pulses when the input queue pops); rdata and wack
//            valid/ready from queue storage; manager links as in the MSHR file and eviction
//            buffer; pf_req and MSHR operations valid/ready with the S0 grant as ready.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t    Cfg     = AXL_CFG_GATEWAY,
  parameter int unsigned BankIdx = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  axl_reg_cfg_t                      cfg_i,
  output logic                              init_done_o,   // tag walk finished
  output logic                              valid_any_o,   // some line valid
  // demand requests from the request crossbar (credited)
  input  logic                              req_valid_i,
  input  axl_req_t                          req_i,
  output logic                              req_credit_o,
  // write-data link from the request crossbar (landing buffer) and landing slots freed
  input  logic                              wdata_valid_i,
  input  logic [AXL_LAND_IDX_W-1:0]         wdata_land_i,
  input  axl_wline_t                        wdata_i,
  output logic                              land_free_o,
  output logic [AXL_LAND_IDX_W-1:0]         land_free_idx_o,
  // responses to the response crossbar (valid/ready)
  output logic                              rdata_valid_o,
  output axl_rdata_t                        rdata_o,
  input  logic                              rdata_ready_i,
  output logic                              wack_valid_o,
  output axl_wack_t                         wack_o,
  input  logic                              wack_ready_i,
  // memory-side manager
  output logic                              mem_rd_valid_o,
  output axl_mem_rd_t                       mem_rd_o,
  input  logic                              mem_rd_ready_i,
  input  logic                              fill_valid_i,
  input  axl_fill_hdr_t                     fill_hdr_i,
  input  logic [Cfg.mem_data_w-1:0]         fill_data_i,
  output logic                              mem_wr_valid_o,
  output axl_mem_wr_t                       mem_wr_o,
  input  logic                              mem_wr_ready_i,
  input  logic [AXL_WB_TRK_IDX_W-1:0]       wb_rd_idx_i,
  input  logic [AXL_BEAT_IDX_W-1:0]         wb_rd_beat_i,
  input  logic                              wb_rd_last_i,
  output logic [Cfg.mem_data_w-1:0]         wb_rd_data_o,
  output logic [Cfg.mem_data_w/8-1:0]       wb_rd_strb_o,
  output logic                              wb_rd_poison_o,
  input  logic                              wb_resp_valid_i,
  input  axl_wb_resp_t                      wb_resp_i,
  // prefetcher
  input  logic                              pf_req_valid_i,
  input  axl_pf_req_t                       pf_req_i,
  output logic                              pf_req_ready_o,
  output logic                              pf_evt_valid_o,
  output axl_pf_evt_t                       pf_evt_o,
  output logic                              pf_pause_o,
  // maintenance engine and partition control
  input  logic                              mnt_valid_i,
  input  axl_mnt_op_t                       mnt_op_i,
  output logic                              mnt_ready_o,
  output logic                              mnt_done_o,
  output logic [AXL_MAX_WB_TRK-1:0]         wb_trk_valid_o,  // eviction tracker entries to B
  output logic [AXL_MAX_WB_TRK-1:0]         wb_trk_free_o,   // pulse: the entry's B arrived
  // scrubber
  input  logic                              scrub_valid_i,
  input  axl_scrub_req_t                    scrub_i,
  output logic                              scrub_ready_o,
  // errors and event counters
  output logic [AXL_ERR_SRCS-1:0]           err_valid_o,   // one link per axl_err_src_e
  output axl_err_evt_t [AXL_ERR_SRCS-1:0]   err_o,
  output logic                              evt_hit_o,
  output logic                              evt_miss_o,
  output logic                              evt_evict_o,
  output logic                              evt_pf_issued_o,  // a prefetch allocated an MSHR
  output logic                              evt_pf_useful_o,  // first demand hit, prefetched
  output logic                              evt_pf_late_o,    // demand met a prefetch's MSHR
  output logic                              evt_pf_err_o,     // prefetch refill failed, dropped
  // error injection (cfg_i.inj_*): pulse when the armed flip was applied
  output logic                              inj_tag_done_o,
  output logic                              inj_data_done_o
);

  // ---------------------------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Sets = Cfg.sets_per_bank;
  localparam int unsigned TagW = axl_tag_bits(Cfg);
  localparam int unsigned EntW = TagW + AXL_STATE_W;
  localparam int unsigned CwW = EntW + axl_secded_check_w(EntW);
  localparam int unsigned WayW = axl_w(Ways);
  localparam int unsigned SetW = axl_w(Sets);
  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned KeyW = SetW + WayW;  // data array location {set, way}
  // Replay queue: parked replays plus room for the demand operations in S1 and S2 (see the
  // bank chapter for the depth and the argument that no replay waits forever).
  localparam int unsigned RqDepth = (Cfg.num_mshr >= 8) ? 10 : 6;
  localparam int unsigned RdqDepth = 8;  // read data queue, lines
  localparam int unsigned AckDepth = 8;  // ack queue
  localparam int unsigned WmbDepth = 4;  // write merge buffer entries
  localparam int unsigned WmbCntW = $clog2(WmbDepth + 1);

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_bank, BankIdx < Cfg.num_banks, "axl_bank: BankIdx out of range")
  `AXL_ELAB_CHECK(g_chk_sets, SetBits == SetW, "axl_bank: sets per bank below two")

  // ---------------------------------------------------------------------------------------------
  // Pipeline records whose widths follow the configuration, passed to axl_bank_s2 and
  // axl_bank_s3 as type parameters
  // ---------------------------------------------------------------------------------------------
  // S2 decision, registered into S3 (fields as in axl_bank_tag_check)
  typedef struct packed {
    logic                      replay;
    axl_bank_wait_e            wait_ev;
    logic [WayW-1:0]           way;
    logic                      data_rd;
    logic                      data_wr;
    logic [AXL_WORDS-1:0]      wword;
    logic [Ways-1:0]           tag_we;
    logic [Ways-1:0][EntW-1:0] tag_wentry;
    logic                      alloc;
    logic                      allocate;
    logic                      full_line;
    axl_tgt_kind_e             tgt;
    logic                      evict;
    logic [TagW-1:0]           victim_tag;
    logic                      wmb_inv;
    logic                      wb_write;
    logic                      wb_merge;
    logic [AXL_WB_TRK_IDX_W-1:0] wb_idx;
    logic                      wmb_ins;
    logic                      tgt_add;
    logic                      tgt_merge;
    logic                      mshr_rsp;
    logic [AXL_MSHR_IDX_W-1:0] mshr_idx;
    logic                      rsp_rd;
    logic                      rsp_ack;
    axl_resp_e                 resp;
    logic                      plru_upd;
    logic                      tag_ue;
    logic                      tag_lost;
    logic                      tag_ce;
    logic [WayW-1:0]           err_way;
    logic [AXL_SYND_W-1:0]     err_synd;
    logic                      evt_hit;
    logic                      evt_miss;
    logic                      evt_pf_hit;
    logic                      evt_pf_late;
    logic                      at_op;       // atomic performed on the line (S3 to S5 locked)
    logic                      ue_chk;      // read or atomic hit that S4 retries on a UE word
    logic                      ue_dirty;    // ... and its line was dirty
    logic                      vic_poison;  // the line read (hit or victim) is poisoned
    logic                      scrub_line;  // scrub of a valid cached way (follow-up on a UE)
  } dec_t;

  // S3 to S4 record
  typedef struct packed {
    axl_bank_op_e              kind;
    axl_req_t                  req;
    logic [SetW-1:0]           set;
    logic [WayW-1:0]           way;
    logic                      data_rd;     // the data array was read in S3
    logic                      read_hit;    // demand read hit (in-place correction allowed)
    logic                      rsp_rd;
    logic                      rsp_both;
    logic                      rsp_half;    // half sent first
    logic                      rsp_mshr;    // data from the MSHR line buffer
    logic                      rsp_ack;
    axl_resp_e                 resp;
    logic [AXL_PORT_IDX_W-1:0] port;
    logic [AXL_ROB_IDX_W-1:0]  rob_slot;
    logic [AXL_WTRK_IDX_W-1:0] wtrk;
    logic                      evict;
    logic [TagW-1:0]           victim_tag;
    logic                      wmb_inv;
    logic                      wb_write;
    logic                      wb_merge;
    logic [AXL_WB_TRK_IDX_W-1:0] wb_idx;
    logic                      wmb_ins;
    logic [AXL_BANK_AGE_W-1:0] age;         // demand age stamp (a retry from S4 keeps it)
    logic                      ue_chk;      // retried if the line read has an uncorrectable word
    logic                      ue_dirty;
    logic                      vic_poison;  // the line read is poisoned (no error reported)
    logic                      scrub_fix;   // scrub of a valid cached way: a UE arms the follow-up
    logic                      land_rel;    // frees its landing slot unless S4 retries it
  } s4_t;

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------

  // initialization
  logic                       init_we;
  logic [SetW-1:0]            init_set;
  logic                       init_done;
  // S0
  logic                       rq_match;
  logic                       rq_push;
  axl_bank_wait_e             rq_wait;
  axl_bank_ue_t               rq_ue;
  axl_bank_ue_t               rq_retry_ue;      // flags of a retry from S4
  logic                       rq_retry;         // S4 retries its read or atomic (UE word)
  logic [1:0]                 rq_late;          // operations in S3 and S4 that may retry
  logic [1:0]                 fl_at;            // replayed atomics in S1 (0) and S2 (1)
  logic                       evt_slot;
  logic                       lock_release;     // atomic unit: a locked line was released
  logic [AXL_LA_W-1:0]        lock_release_la;
  logic                       rd_slot;
  logic                       ack_slot;
  logic                       gnt_mshr;
  logic                       gnt_mnt;
  logic                       gnt_scrub;
  // maintenance source and its replay queue
  logic                       mnt_src_valid;
  axl_mnt_op_t                mnt_src_op;
  logic [AXL_LA_W-1:0]        mnt_src_la;
  logic                       mnt_push;
  logic                       mnt_wb_wait;
  logic                       fix_arm;        // scrub follow-up: armed by S4
  logic                       fix_s2;         // ... in S2
  logic                       fix_rearm;      // ... replayed in S2
  logic                       fix_ok;         // ... its line unchanged since the scrub
  logic                       scrub_room;     // a follow-up entry is left for a new scrub step
  logic                       line_wr;        // demand write or atomic of the S2 line decided
  axl_bank_wait_e             mnt_wait;
  axl_bank_op_t               s0_op;
  // S1, S2
  axl_bank_op_t               s1_op_q;
  axl_bank_op_t               s2_op_q;
  logic [AXL_LINE_BYTES-1:0]  s2_wmask;     // byte mask of the S2 write (landing buffer)
  logic [Ways-1:0][CwW-1:0]   tag_rcode;
  logic [Ways-1:0]            allowed;
  logic [WayW-1:0]            plru_victim;
  // S3
  axl_bank_op_t               s3_op_q;
  axl_wline_t                 s3_wline_q;   // line of the S3 write (landing buffer)
  dec_t                       s3_dec_q;
  logic [SetW-1:0]            s3_set;
  logic                       s3_tagw;
  logic [SetW-1:0]            s3_tset;
  logic                       s3_tag_op;    // demand, prefetch or maintenance with a decision
  logic                       s3_set_valid; // its set holds a valid line after its tag writes
  logic                       fill_tag_wr;  // FILL of an allocating entry writes its tag
  logic                       fill_data_wr; // and, without a downstream error, its line
  logic [SetW-1:0]            fill_set;
  logic [WayW-1:0]            fill_way;
  logic [EntW-1:0]            fill_wentry;
  logic                       fill_err;
  logic                       rd_give;
  logic                       ack_give;
  logic [AXL_WORDS-1:0][AXL_CW_W-1:0] da_rcode;
  // S4
  s4_t                        s4_q;
  logic                       s4_valid_q;
  axl_wline_t                 s4_wline_q;
  logic [AXL_LINE_W-1:0]      s4_mshr_line_q;
  logic                       s4_data_ue;
  logic                       s4_data_ce;
  logic [AXL_WORD_IDX_W-1:0]  s4_err_word;
  logic [AXL_SYND_W-1:0]      s4_err_synd;
  logic [AXL_LA_W-1:0]        s4_err_la;
  // atomic unit
  logic                       at_set_lock;   // an atomic of the S2 operation's set is in S3
  logic                       at_line_lock;  // S2 writes the line of an atomic in S4
  logic [1:0]                 at_pend;       // atomics in S4 and S5 (merge buffer inserts)
  // Line unlocked: one-cycle pulse with the line address in the cycle after the last cycle of
  // an atomic's lock (S5, its result is written into the merge buffer at the end of it). Every
  // write replayed on the line lock was pushed into the replay queue before this cycle and may
  // be granted by S0 from this cycle on. The set lock is a one-cycle set hazard.
  logic                       lock_rel_valid;
  logic [AXL_LA_W-1:0]        lock_rel_la;
  // write merge buffer
  logic                       wmb_drain_valid;
  logic [KeyW-1:0]            wmb_drain_key;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] wmb_drain_data;
  logic [AXL_WORDS-1:0]       wmb_drain_wmask;
  logic [AXL_WORDS-1:0]       wmb_drain_poison;
  logic                       wmb_drain;
  logic [WmbCntW-1:0]         wmb_free;
  logic                       wmb_full;
  // miss handling (MSHR file, eviction buffer)
  logic                       byp_valid;    // fill bypass to the read data queue
  axl_rdata_t                 byp;
  logic                       byp_ready;
  logic [AXL_LINE_W-1:0]      fill_data;
  logic [AXL_LA_W-1:0]        fill_la;
  axl_resp_e                  fill_resp;
  logic [AXL_MSHR_IDX_W:0]    mshr_free_cnt;
  logic [AXL_MSHR_IDX_W-1:0]  alloc_idx;
  logic                       mop_valid;
  axl_mshr_op_t               mop;
  logic                       mshr_free;
  logic                       fill_wb;
  axl_mshr_stat_t [AXL_MAX_MSHR-1:0] mshr_stat;
  logic                       fwd_done;
  logic                       pf_issued;
  logic                       pf_hold;      // S0 holds the prefetch request (see below)
  logic                       pf_late;
  logic                       pf_fill_err;    // refill error of a prefetch no demand met
  logic                       fill_pf_unmet;  // the refilling MSHR: a prefetch no demand met
  logic [AXL_WB_IDX_W:0]      wb_free_cnt;
  logic [AXL_MAX_WB_TRK-1:0]  wb_valid;
  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la;
  logic [AXL_MAX_WB_TRK-1:0]  wb_issued_vec;
  logic                       wb_release;
  logic                       wb_wr;
  logic                       wb_wr_merge;
  logic [AXL_WB_TRK_IDX_W-1:0] wb_wr_idx;
  logic [AXL_LA_W-1:0]        wb_wr_la;
  logic [AXL_PART_W-1:0]      wb_wr_part;
  logic [AXL_LINE_W-1:0]      wb_wr_data;
  logic [AXL_LINE_BYTES-1:0]  wb_wr_mask;
  logic [AXL_WORDS-1:0]       wb_wr_poison;
  logic                       wb_err_valid;
  logic [AXL_LA_W-1:0]        wb_err_la;

  // verilator lint_off UNUSEDSIGNAL
  // Reason: the function selects the set field of a line address; the other bits are not used.
  function automatic logic [SetW-1:0] set_of(logic [AXL_LA_W-1:0] la);
    return la[BankBits+:SetW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------------------------
  // Initialization walk
  // ---------------------------------------------------------------------------------------------
  axl_bank_init #(
    .Sets(Sets)
  ) u_init (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .we_o  (init_we),
    .set_o (init_set),
    .done_o(init_done)
  );
  assign init_done_o = init_done;

  // ---------------------------------------------------------------------------------------------
  // S0: input queue, replay queue, arbitration
  // ---------------------------------------------------------------------------------------------
  axl_bank_s0 #(
    .RqDepth(RqDepth),
    .SetLsb (BankBits),
    .SetW   (SetW)
  ) u_s0 (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done),
    .req_valid_i    (req_valid_i),
    .req_i          (req_i),
    .req_credit_o   (req_credit_o),
    .rq_push_i      (rq_push),
    .rq_push_req_i  (s2_op_q.req),
    .rq_push_age_i  (s2_op_q.age),
    .rq_push_wait_i (rq_wait),
    .rq_push_ue_i   (rq_ue),
    .rq_retry_i     (rq_retry),
    .rq_retry_req_i (s4_q.req),
    .rq_retry_age_i (s4_q.age),
    .rq_retry_ue_i  (rq_retry_ue),
    .rq_match_la_i  (s2_op_q.req.la),
    .rq_match_age_i (s2_op_q.age),
    .rq_match_o     (rq_match),
    .evt_mshr_i     (mshr_free),
    .evt_slot_i     (evt_slot),
    .evt_fill_i     (mshr_free),
    .evt_fill_la_i  (fill_la),
    .evt_fill_err_i (fill_err),
    .evt_fill_resp_i(fill_resp),
    .evt_wb_i       (wb_release),
    .evt_wmb_i      (wmb_drain),
    .evt_unlock_i   (lock_release),
    .evt_unlock_la_i(lock_release_la),
    .s1_kind_i      (s1_op_q.kind),
    .s2_kind_i      (s2_op_q.kind),
    .rq_late_i      (rq_late),
    .fl_at_i        (fl_at),
    .fl_la_i        ({s2_op_q.req.la, s1_op_q.req.la}),
    .fl_age_i       ({s2_op_q.age, s1_op_q.age}),
    .rd_slot_i      (rd_slot),
    .ack_slot_i     (ack_slot),
    .mop_valid_i    (mop_valid),
    .mop_i          (mop),
    .gnt_mshr_o     (gnt_mshr),
    .wmb_full_i     (wmb_full),
    .mnt_valid_i    (mnt_src_valid),
    .mnt_op_i       (mnt_src_op),
    .mnt_la_i       (mnt_src_la),
    .gnt_mnt_o      (gnt_mnt),
    .scrub_valid_i  (scrub_valid_i && scrub_room),
    .scrub_i        (scrub_i),
    .gnt_scrub_o    (gnt_scrub),
    .pf_req_valid_i (pf_req_valid_i),
    .pf_req_i       (pf_req_i),
    .pf_req_ready_o (pf_req_ready_o),
    .pf_hold_i      (pf_hold),
    .s0_op_o        (s0_op)
  );

  // A FWD in S3 may complete a read target slot; the slot count is visible the next cycle.
  assign evt_slot = fwd_done;

  // Line lock release of the atomic unit: wakes replays that wait for an unlocked line.
  assign lock_release    = lock_rel_valid;
  assign lock_release_la = lock_rel_la;

  // Demand operations in S3 and S4 that S4 may still retry on an uncorrectable word: S0 keeps
  // replay queue room for them.
  assign rq_late = 2'(s3_tag_op && s3_dec_q.ue_chk) + 2'(s4_valid_q && s4_q.ue_chk);

  // A retry from S4 hit its line, so it carries no refill error.
  assign rq_retry_ue = '{
      retry: 1'b1,
      dirty: s4_q.ue_dirty,
      fill_err: 1'b0,
      fill_resp: AXL_RESP_OKAY
  };

  // A replayed atomic in S1 or S2 may replay again (set lock): the replay queue holds back the
  // younger entries of its line until it has passed S2, so that they take no S0 slot only to
  // meet it (same-address atomics then follow each other at the pace of the pipeline).
  assign fl_at[0] = (s1_op_q.kind == AXL_BANK_OP_REQ) && s1_op_q.replayed
                 && (s1_op_q.req.op == AXL_OP_ATOMIC);
  assign fl_at[1] = (s2_op_q.kind == AXL_BANK_OP_REQ) && s2_op_q.replayed
                 && (s2_op_q.req.op == AXL_OP_ATOMIC);

  // A scrub is taken at its S0 grant; it never replays (a scrub that meets a hazard is dropped).
  assign scrub_ready_o = gnt_scrub;

  // ---------------------------------------------------------------------------------------------
  // Maintenance: the link from the engine, the maintenance replay queue, the done pulse, and
  // the eviction tracker status the engine's completion waits on
  // ---------------------------------------------------------------------------------------------
  axl_bank_mnt #(
    .Cfg  (Cfg),
    .Depth(4)
  ) u_mnt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .mnt_valid_i(mnt_valid_i),
    .mnt_op_i   (mnt_op_i),
    .mnt_ready_o(mnt_ready_o),
    .mnt_done_o (mnt_done_o),
    .wb_wait_o  (mnt_wb_wait),
    .src_valid_o(mnt_src_valid),
    .src_op_o   (mnt_src_op),
    .src_la_o   (mnt_src_la),
    .gnt_i      (gnt_mnt),
    .s1_mnt_i   (s1_op_q.kind == AXL_BANK_OP_MNT),
    .s2_mnt_i   (s2_op_q.kind == AXL_BANK_OP_MNT),
    .push_i     (mnt_push),
    .push_op_i  (s2_op_q.mnt),
    .push_wait_i(mnt_wait),
    .s3_last_i  ((s3_op_q.kind == AXL_BANK_OP_MNT) && !s3_dec_q.replay
                 && (s3_op_q.mnt.kind != AXL_BANK_MNT_SCRUB)),
    .evt_mshr_i (mshr_free),
    .evt_wb_i   (wb_release),
    .fix_arm_i     (fix_arm),
    .fix_arm_la_i  (s4_err_la),
    .fix_arm_way_i (AXL_WAY_IDX_W'(s4_q.way)),
    .fix_s2_i      (fix_s2),
    .fix_rearm_i   (fix_rearm),
    .line_wr_i     (line_wr),
    .line_wr_la_i  (s2_op_q.req.la),
    .fill_i        (mshr_free),
    .fill_la_i     (fill_la),
    .fix_ok_o      (fix_ok),
    .scrub_gnt_i   (gnt_scrub),
    .scrub_room_o  (scrub_room)
  );

  // An uncorrectable word found by the scrub of a valid cached way arms its line's follow-up.
  assign fix_arm = s4_valid_q && s4_q.scrub_fix && s4_data_ue;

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
    .s0_op_i        (s0_op),
    .s1_op_o        (s1_op_q),
    .s2_op_o        (s2_op_q),
    .s2_wmask_i     (s2_wmask),
    .tag_rcode_i    (tag_rcode),
    .allowed_o      (allowed),
    .plru_victim_i  (plru_victim),
    .rq_push_o      (rq_push),
    .rq_wait_o      (rq_wait),
    .rq_ue_o        (rq_ue),
    .rq_match_i     (rq_match),
    .mnt_push_o     (mnt_push),
    .mnt_wait_o     (mnt_wait),
    .mnt_wb_wait_i  (mnt_wb_wait),
    .fix_s2_o       (fix_s2),
    .fix_rearm_o    (fix_rearm),
    .fix_ok_i       (fix_ok),
    .line_wr_o      (line_wr),
    .s3_tagw_i      (s3_tagw),
    .s3_tset_i      (s3_tset),
    .s4_valid_i     (s4_valid_q),
    .s4_i           (s4_q),
    .mshr_free_cnt_i(mshr_free_cnt),
    .alloc_idx_i    (alloc_idx),
    .mshr_stat_i    (mshr_stat),
    .s3_free_i      (mshr_free),
    .s3_fill_err_i  (fill_err),
    .s3_fill_la_i   (fill_la),
    .s3_fill_wb_i   (fill_wb),
    .wb_free_cnt_i  (wb_free_cnt),
    .wb_valid_i     (wb_valid),
    .wb_la_i        (wb_la),
    .wb_issued_i    (wb_issued_vec),
    .wmb_free_i     (wmb_free),
    .at_set_lock_i  (at_set_lock),
    .at_line_lock_i (at_line_lock),
    .at_pend_i      (at_pend),
    .s3_op_o        (s3_op_q),
    .s3_dec_o       (s3_dec_q),
    .s3_set_valid_o (s3_set_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // Landing buffer: lines of demand writes and atomics, read by slot in S2 (mask) and S3 (line)
  // ---------------------------------------------------------------------------------------------
  logic s2_has_line;
  logic s3_has_line;
  logic land_free;

  assign s2_has_line = (s2_op_q.kind == AXL_BANK_OP_REQ) && axl_op_has_line(s2_op_q.req.op);
  assign s3_has_line = (s3_op_q.kind == AXL_BANK_OP_REQ) && axl_op_has_line(s3_op_q.req.op);
  // The slot is freed when the operation leaves S4 without a retry: a replayed or retried one
  // reads its line again on its next pass.
  assign land_free   = s4_valid_q && s4_q.land_rel && !rq_retry;

  axl_bank_land u_land (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_valid_i     (wdata_valid_i),
    .wr_slot_i      (wdata_land_i),
    .wr_line_i      (wdata_i),
    .s2_valid_i     (s2_has_line),
    .s2_slot_i      (s2_op_q.req.land),
    .s2_mask_o      (s2_wmask),
    .s3_valid_i     (s3_has_line),
    .s3_slot_i      (s3_op_q.req.land),
    .s3_line_o      (s3_wline_q),
    .free_i         (land_free),
    .free_slot_i    (s4_q.req.land),
    .land_free_o    (land_free_o),
    .land_free_idx_o(land_free_idx_o)
  );

  // ---------------------------------------------------------------------------------------------
  // S3 and miss handling: FILL write, MSHR allocation and free, response slots given back, S4
  // record; MSHR file and eviction buffer
  // ---------------------------------------------------------------------------------------------
  axl_bank_miss #(
    .Cfg  (Cfg),
    .dec_t(dec_t),
    .s4_t (s4_t)
  ) u_miss (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pf_reserve_i   (cfg_i.pf_mshr_reserve),
    .s2_kind_i      (s2_op_q.kind),
    .s2_mshr_i      (s2_op_q.mshr),
    .s2_la_i        (s2_op_q.req.la),
    .s3_op_i        (s3_op_q),
    .s3_wline_i     (s3_wline_q),
    .s3_dec_i       (s3_dec_q),
    .s3_tag_op_o    (s3_tag_op),
    .s3_set_o       (s3_set),
    .fill_tag_wr_o  (fill_tag_wr),
    .fill_data_wr_o (fill_data_wr),
    .fill_set_o     (fill_set),
    .fill_way_o     (fill_way),
    .fill_wentry_o  (fill_wentry),
    .fill_data_o    (fill_data),
    .fill_err_o     (fill_err),
    .fill_la_o      (fill_la),
    .fill_pf_unmet_o(fill_pf_unmet),
    .fill_resp_o    (fill_resp),
    .mshr_free_cnt_o(mshr_free_cnt),
    .alloc_idx_o    (alloc_idx),
    .mshr_stat_o    (mshr_stat),
    .mshr_free_o    (mshr_free),
    .fill_wb_o      (fill_wb),
    .fwd_done_o     (fwd_done),
    .pf_issued_o    (pf_issued),
    .pf_late_o      (pf_late),
    .pf_pause_o     (pf_pause_o),
    .rd_give_o      (rd_give),
    .ack_give_o     (ack_give),
    .s4_valid_o     (s4_valid_q),
    .s4_o           (s4_q),
    .s4_wline_o     (s4_wline_q),
    .s4_mshr_line_o (s4_mshr_line_q),
    .byp_valid_o    (byp_valid),
    .byp_o          (byp),
    .byp_ready_i    (byp_ready),
    .mop_valid_o    (mop_valid),
    .mop_o          (mop),
    .mop_ready_i    (gnt_mshr),
    .wb_free_cnt_o  (wb_free_cnt),
    .wb_valid_o     (wb_valid),
    .wb_la_o        (wb_la),
    .wb_issued_o    (wb_issued_vec),
    .wb_release_o   (wb_release),
    .wb_wr_i        (wb_wr),
    .wb_wr_merge_i  (wb_wr_merge),
    .wb_wr_idx_i    (wb_wr_idx),
    .wb_wr_la_i     (wb_wr_la),
    .wb_wr_part_i   (wb_wr_part),
    .wb_wr_data_i   (wb_wr_data),
    .wb_wr_mask_i   (wb_wr_mask),
    .wb_wr_poison_i (wb_wr_poison),
    .wb_err_valid_o (wb_err_valid),
    .wb_err_la_o    (wb_err_la),
    .wb_trk_free_o  (wb_trk_free_o),
    .mem_rd_valid_o (mem_rd_valid_o),
    .mem_rd_o       (mem_rd_o),
    .mem_rd_ready_i (mem_rd_ready_i),
    .fill_valid_i   (fill_valid_i),
    .fill_hdr_i     (fill_hdr_i),
    .fill_data_i    (fill_data_i),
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
    .wb_resp_i      (wb_resp_i)
  );

  assign wb_trk_valid_o = wb_valid;

  // Tag array (read in S0 and S1), data array and replacement state with their S3 ports.
  axl_bank_arrays #(
    .Cfg(Cfg)
  ) u_arrays (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tag_re_i       ((s0_op.kind == AXL_BANK_OP_REQ) || (s0_op.kind == AXL_BANK_OP_PF)
                     || (s0_op.kind == AXL_BANK_OP_MNT)),
    .tag_rset_i     (set_of(s0_op.req.la)),
    .tag_rcode_o    (tag_rcode),
    .plru_rd_en_i   ((s1_op_q.kind == AXL_BANK_OP_REQ) || (s1_op_q.kind == AXL_BANK_OP_PF)),
    .plru_rd_set_i  (set_of(s1_op_q.req.la)),
    .plru_allowed_i (allowed),
    .plru_victim_o  (plru_victim),
    .init_we_i      (init_we),
    .init_set_i     (init_set),
    .s3_tag_op_i    (s3_tag_op),
    .s3_set_i       (s3_set),
    .s3_way_i       (s3_dec_q.way),
    .s3_tag_we_i    (s3_dec_q.tag_we),
    .s3_tag_wentry_i(s3_dec_q.tag_wentry),
    .s3_data_rd_i   (s3_dec_q.data_rd),
    .s3_data_wr_i   (s3_dec_q.data_wr),
    .s3_wword_i     (s3_dec_q.wword),
    // a maintenance zero writes zero words (their check bits are encoded by the array)
    .s3_wdata_i     ((s3_op_q.kind == AXL_BANK_OP_MNT) ? '0 : s3_wline_q.data),
    .s3_plru_upd_i  (s3_dec_q.plru_upd),
    .fill_tag_wr_i  (fill_tag_wr),
    .fill_data_wr_i (fill_data_wr),
    .fill_set_i     (fill_set),
    .fill_way_i     (fill_way),
    .fill_wentry_i  (fill_wentry),
    .fill_data_i    (fill_data),
    .drain_valid_i  (wmb_drain_valid),
    .drain_key_i    (wmb_drain_key),
    .drain_data_i   (wmb_drain_data),
    .drain_wmask_i  (wmb_drain_wmask),
    .drain_poison_i (wmb_drain_poison),
    .drain_o        (wmb_drain),
    .da_rcode_o     (da_rcode),
    .s3_tagw_o      (s3_tagw),
    .s3_tset_o      (s3_tset),
    .inj_sel_i      (cfg_i.inj_bank == AXL_BANK_IDX_W'(BankIdx)),
    .inj_tag_bits_i (cfg_i.inj_tag_bits),
    .inj_data_bits_i(cfg_i.inj_data_bits),
    .inj_tag_done_o (inj_tag_done_o),
    .inj_data_done_o(inj_data_done_o)
  );


  // ---------------------------------------------------------------------------------------------
  // S4: correction, merge buffer forwarding, responses, victims, merge buffer inserts
  // ---------------------------------------------------------------------------------------------
  axl_bank_s4 #(
    .Cfg     (Cfg),
    .BankIdx (BankIdx),
    .RdqDepth(RdqDepth),
    .AckDepth(AckDepth),
    .WmbDepth(WmbDepth)
  ) u_s4 (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hash_mask_i    (cfg_i.hash_mask),
    .s4_valid_i     (s4_valid_q),
    .s4_la_i        (s4_q.req.la),
    .s4_part_i      (s4_q.req.part),
    .s4_set_i       (s4_q.set),
    .s4_way_i       (s4_q.way),
    .s4_data_rd_i   (s4_q.data_rd),
    .s4_read_hit_i  (s4_q.read_hit),
    .s4_rsp_rd_i    (s4_q.rsp_rd),
    .s4_rsp_both_i  (s4_q.rsp_both),
    .s4_rsp_half_i  (s4_q.rsp_half),
    .s4_rsp_ack_i   (s4_q.rsp_ack),
    .s4_resp_i      (s4_q.resp),
    .s4_port_i      (s4_q.port),
    .s4_rob_slot_i  (s4_q.rob_slot),
    .s4_wtrk_i      (s4_q.wtrk),
    .s4_evict_i     (s4_q.evict),
    .s4_vic_poison_i(s4_q.vic_poison),
    .s4_ue_chk_i    (s4_q.ue_chk),
    .ue_retry_o     (rq_retry),
    .s4_mnt_i       (s4_q.kind == AXL_BANK_OP_MNT),
    .s4_victim_tag_i(s4_q.victim_tag),
    .s4_wmb_inv_i   (s4_q.wmb_inv),
    .s4_wmb_ins_i   (s4_q.wmb_ins),
    .s4_wb_write_i  (s4_q.wb_write),
    .s4_wb_merge_i  (s4_q.wb_merge),
    .s4_wb_idx_i    (s4_q.wb_idx),
    .s4_wline_i     (s4_wline_q),
    .s4_req_i       (s4_q.req),
    .s2_la_i        (s2_op_q.req.la),
    .s2_wr_i        ((s2_op_q.kind == AXL_BANK_OP_REQ) && (s2_op_q.req.op == AXL_OP_WRITE)),
    .at_set_lock_o  (at_set_lock),
    .at_line_lock_o (at_line_lock),
    .s3_at_i        (s3_tag_op && s3_dec_q.at_op),
    .s3_la_i        (s3_op_q.req.la),
    .at_pend_o      (at_pend),
    .unlock_valid_o (lock_rel_valid),
    .unlock_la_o    (lock_rel_la),
    .s4_rsp_mshr_i  (s4_q.rsp_mshr),
    .s4_mshr_line_i (s4_mshr_line_q),
    .da_rcode_i     (da_rcode),
    .s3_wmb_ins_i   (s3_tag_op && (s3_dec_q.wmb_ins || s3_dec_q.at_op)),
    .s2_write_i     ((s2_op_q.kind == AXL_BANK_OP_REQ)
                     && ((s2_op_q.req.op == AXL_OP_WRITE) || (s2_op_q.req.op == AXL_OP_ATOMIC))),
    .s3_clr_i       (s3_tag_op && s3_dec_q.data_wr),
    .s3_clr_key_i   ({s3_set, s3_dec_q.way}),
    .s3_clr_wmask_i (s3_dec_q.wword),
    .drain_valid_o  (wmb_drain_valid),
    .drain_key_o    (wmb_drain_key),
    .drain_data_o   (wmb_drain_data),
    .drain_wmask_o  (wmb_drain_wmask),
    .drain_poison_o (wmb_drain_poison),
    .drain_i        (wmb_drain),
    .wmb_free_o     (wmb_free),
    .wmb_full_o     (wmb_full),
    .rd_take_i      (s0_op.rd_resv),
    .rd_give_i      (rd_give),
    .rd_slot_o      (rd_slot),
    .byp_valid_i    (byp_valid),
    .byp_i          (byp),
    .byp_ready_o    (byp_ready),
    .ack_take_i     (s0_op.ack_resv),
    .ack_give_i     (ack_give),
    .ack_slot_o     (ack_slot),
    .rdata_valid_o  (rdata_valid_o),
    .rdata_o        (rdata_o),
    .rdata_ready_i  (rdata_ready_i),
    .wack_valid_o   (wack_valid_o),
    .wack_o         (wack_o),
    .wack_ready_i   (wack_ready_i),
    .wb_valid_i     (wb_valid),
    .wb_la_i        (wb_la),
    .wb_issued_i    (wb_issued_vec),
    .wb_wr_o        (wb_wr),
    .wb_wr_merge_o  (wb_wr_merge),
    .wb_wr_idx_o    (wb_wr_idx),
    .wb_wr_la_o     (wb_wr_la),
    .wb_wr_part_o   (wb_wr_part),
    .wb_wr_data_o   (wb_wr_data),
    .wb_wr_mask_o   (wb_wr_mask),
    .wb_wr_poison_o (wb_wr_poison),
    .data_ue_o      (s4_data_ue),
    .data_ce_o      (s4_data_ce),
    .err_word_o     (s4_err_word),
    .err_synd_o     (s4_err_synd),
    .err_la_o       (s4_err_la)
  );

  // Prefetch hold: S2 drops a prefetch that meets a set hazard, and the prefetcher does not issue
  // that line again. So S0 holds the prefetch while an older operation could give it one by
  // the time it reaches S2: an operation in S1 or S2 that may write the tags of its set (a
  // demand or prefetch of the same set; a FILL, whose line is not known before S3), or a tag
  // write of the same set in S3. The S3 term is S3's own tag write, not its kind: holding on
  // every FILL in S3 as well was measured to lower the prefetch hit rate. (A prefetch that
  // finds no MSHR above the reserve is still dropped at S2: holding it was measured to lower
  // the prefetch hit rate at the reset reserve too.)
  function automatic logic pf_set_busy(axl_bank_op_e kind, logic [AXL_LA_W-1:0] la,
                                       logic [SetW-1:0] set);
    return (((kind == AXL_BANK_OP_REQ) || (kind == AXL_BANK_OP_PF)) && (set_of(la) == set)) ||
      (kind == AXL_BANK_OP_FILL);
  endfunction

  logic [SetW-1:0] pf_set;

  assign pf_set  = set_of(pf_req_i.la);
  assign pf_hold = pf_set_busy(s1_op_q.kind, s1_op_q.req.la, pf_set)
                   || pf_set_busy(s2_op_q.kind, s2_op_q.req.la, pf_set)
                   || (s3_tagw && (s3_tset == pf_set));

  // ---------------------------------------------------------------------------------------------
  // Status: sets holding a valid line, error events, prefetcher and counter events
  // ---------------------------------------------------------------------------------------------
  axl_bank_status #(
    .Cfg    (Cfg),
    .BankIdx(BankIdx)
  ) u_status (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fill_valid_i   (fill_data_wr),
    .fill_set_i     (fill_set),
    .set_wr_i       (s3_tag_op && (|s3_dec_q.tag_we)),
    .set_valid_i    (s3_set_valid),
    .valid_any_o    (valid_any_o),
    .tag_ue_i       (s3_tag_op && s3_dec_q.tag_ue),
    .tag_lost_i     (s3_dec_q.tag_lost),
    .tag_ce_i       (s3_tag_op && s3_dec_q.tag_ce),
    .tag_set_i      (s3_set),
    .tag_way_i      (s3_dec_q.err_way),
    .tag_la_i       (s3_op_q.req.la),
    .tag_synd_i     (s3_dec_q.err_synd),
    .data_ue_i      (s4_data_ue),
    .data_ce_i      (s4_data_ce),
    .data_set_i     (s4_q.set),
    .data_way_i     (s4_q.way),
    .data_word_i    (s4_err_word),
    .data_la_i      (s4_err_la),
    .data_synd_i    (s4_err_synd),
    .wb_err_i       (wb_err_valid),
    .wb_err_la_i    (wb_err_la),
    .fill_err_i     (fill_err && !pf_fill_err),
    .fill_err_la_i  (fill_la),
    .err_valid_o    (err_valid_o),
    .err_o          (err_o),
    .dem_i          (s3_op_q.kind == AXL_BANK_OP_REQ),
    .dem_hit_i      (s3_dec_q.evt_hit),
    .dem_miss_i     (s3_dec_q.evt_miss),
    .dem_pf_hit_i   (s3_dec_q.evt_pf_hit),
    .dem_pf_late_i  (pf_late),
    .dem_req_i      (s3_op_q.req),
    .pf_issued_i    (pf_issued),
    .evict_i        (s4_valid_q && s4_q.evict),
    .pf_evt_valid_o (pf_evt_valid_o),
    .pf_evt_o       (pf_evt_o),
    .evt_hit_o      (evt_hit_o),
    .evt_miss_o     (evt_miss_o),
    .evt_evict_o    (evt_evict_o),
    .evt_pf_issued_o(evt_pf_issued_o),
    .evt_pf_useful_o(evt_pf_useful_o),
    .evt_pf_late_o  (evt_pf_late_o)
  );

  // A refill error of a prefetch that no demand access met is dropped silently: no requester
  // waits for the line, so it is not logged; it is only counted (PF_ERR_COUNT).
  logic pf_err_q;

  assign pf_fill_err = fill_err && fill_pf_unmet;

  always_ff @(posedge clk_i or negedge rst_ni) begin : pf_err_reg
    if (!rst_ni) begin
      pf_err_q <= 1'b0;
    end else begin
      pf_err_q <= pf_fill_err;
    end
  end

  assign evt_pf_err_o = pf_err_q;

  // Record fields that a later stage carries, or that this level passes on, but does not read.
  logic unused_fields;
  assign unused_fields = ^{s1_op_q, s2_op_q, s4_q.kind};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_tag_write_after_init, s3_tagw |-> init_done, clk_i, rst_ni)

endmodule
