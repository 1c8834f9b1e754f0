// -----------------------------------------------------------------------------------------------
// axl_bank -- one bank of the cache: five-stage pipeline with tag and data arrays, MSHR file,
//             eviction buffer, write merge buffer, replay queue and response queues.
// Function : S0 arbitrates (MSHR FWD/FILL, replays, merge buffer drain, maintenance, demand,
//            prefetch, scrub) and reserves the response slot; S1 reads the tags of all ways
//            and the replacement state; S2 checks and compares the tags, finds hazards and
//            resources and decides (the serialization point); S3 accesses the data array,
//            writes tag state, allocates MSHRs, reads dirty victims; S4 corrects the data,
//            forwards merge buffer words and writes the response, victim and merge queues.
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
  input  axl_wline_t                        req_wline_i,
  output logic                              req_credit_o,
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
  input  logic [AXL_WB_IDX_W-1:0]           wb_rd_idx_i,
  input  logic [AXL_BEAT_IDX_W-1:0]         wb_rd_beat_i,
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
  // scrubber
  input  logic                              scrub_valid_i,
  input  axl_scrub_req_t                    scrub_i,
  output logic                              scrub_ready_o,
  // errors and event counters
  output logic                              err_valid_o,
  output axl_err_evt_t                      err_o,
  output logic                              evt_hit_o,
  output logic                              evt_miss_o,
  output logic                              evt_evict_o
);

  // ---------------------------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned Ways      = Cfg.num_ways;
  localparam int unsigned Sets      = Cfg.sets_per_bank;
  localparam int unsigned TagW      = axl_tag_bits(Cfg);
  localparam int unsigned EntW      = TagW + AXL_STATE_W;
  localparam int unsigned CwW       = EntW + axl_secded_check_w(EntW);
  localparam int unsigned WayW      = axl_w(Ways);
  localparam int unsigned SetW      = axl_w(Sets);
  localparam int unsigned SetBits   = axl_set_bits(Cfg);
  localparam int unsigned BankBits  = axl_bank_bits(Cfg);
  localparam int unsigned KeyW      = SetW + WayW;          // data array location {set, way}
  localparam int unsigned RqDepth   = 4;                    // replay queue
  localparam int unsigned RdqDepth  = 8;                    // read data queue, lines
  localparam int unsigned AckDepth  = 8;                    // ack queue
  localparam int unsigned WmbDepth  = 4;                    // write merge buffer entries
  localparam int unsigned RqCntW    = $clog2(RqDepth + 1);
  localparam int unsigned WmbCntW   = $clog2(WmbDepth + 1);
  localparam int unsigned BeatShift = $clog2(Cfg.mem_data_w / 8);
  localparam int unsigned AgeW      = 8;                    // age stamp of demand requests

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank: illegal configuration")
  `AXL_ELAB_CHECK(g_chk_bank, BankIdx < Cfg.num_banks, "axl_bank: BankIdx out of range")
  `AXL_ELAB_CHECK(g_chk_sets, SetBits == SetW, "axl_bank: sets per bank below two")

  // ---------------------------------------------------------------------------------------------
  // Pipeline operation records
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OpNone  = 3'd0,
    OpReq   = 3'd1,  // demand request (from the input queue or the replay queue)
    OpPf    = 3'd2,  // prefetch: a read with no target
    OpFwd   = 3'd3,  // MSHR forward of one half to the read target
    OpFill  = 3'd4,  // MSHR fill: write the line and its state, answer a write target, free
    OpDrain = 3'd5   // empty slot that lets the full write merge buffer drain
  } op_kind_e;

  typedef struct packed {
    op_kind_e                  kind;
    logic                      replayed;
    logic [AgeW-1:0]           age;       // demand order: stamped when leaving the input queue
    logic                      rd_resv;   // holds a read data queue reservation
    logic                      ack_resv;  // holds an ack queue reservation
    axl_req_t                  req;
    logic [AXL_MSHR_IDX_W-1:0] mshr;
    logic                      half;
  } op_t;

  typedef struct packed {
    axl_req_t   req;
    axl_wline_t wline;
  } iq_entry_t;

  // S2 decision, registered into S3 (fields as in axl_bank_tag_check)
  typedef struct packed {
    logic                      replay;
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
    logic [AXL_WB_IDX_W-1:0]   wb_idx;
    logic                      wmb_ins;
    logic                      rsp_rd;
    logic                      rsp_ack;
    axl_resp_e                 resp;
    logic                      plru_upd;
    logic [WayW:0]             valid_dec;
    logic                      tag_ue;
    logic                      tag_ce;
    logic [WayW-1:0]           err_way;
    logic [AXL_SYND_W-1:0]     err_synd;
    logic                      evt_hit;
    logic                      evt_miss;
    logic                      evt_pf_hit;
  } dec_t;

  // S3 to S4 record
  typedef struct packed {
    op_kind_e                  kind;
    axl_req_t                  req;
    logic [SetW-1:0]           set;
    logic [WayW-1:0]           way;
    logic                      data_rd;     // the data array was read in S3
    logic                      read_hit;    // demand read hit (in-place correction allowed)
    logic                      rsp_rd;
    logic                      rsp_both;
    logic                      rsp_half;    // half sent first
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
    logic [AXL_WB_IDX_W-1:0]   wb_idx;
    logic                      wmb_ins;
  } s4_t;

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // initialization
  logic                       init_we;
  logic [SetW-1:0]            init_set;
  logic                       init_done;
  // S0
  iq_entry_t                  iq_in;
  iq_entry_t                  iq_head;
  logic                       iq_empty;
  logic                       iq_full;
  logic [$clog2(AXL_BANK_IQ_DEPTH+1)-1:0] iq_count;
  logic                       credit_q;
  axl_req_t                   rq_head_req;
  axl_wline_t                 rq_head_wline;
  logic                       rq_valid;
  logic [RqCntW-1:0]          rq_count;
  logic                       rq_match;
  logic                       rq_push;
  logic [AgeW-1:0]            rq_head_age;
  logic [AgeW-1:0]            age_q;
  logic [AgeW-1:0]            s1_age_diff;
  logic                       s1_older_replay;
  logic                       replay_room;
  logic                       rd_slot;
  logic                       ack_slot;
  logic                       gnt_mshr;
  logic                       gnt_rq;
  logic                       gnt_drain;
  logic                       gnt_mnt;
  logic                       gnt_dem;
  logic                       gnt_pf;
  logic                       gnt_scrub;
  axl_req_t                   pf_as_req;
  op_t                        s0_op;
  axl_wline_t                 s0_wline;
  // S1, S2
  op_t                        s1_op_q;
  axl_wline_t                 s1_wline_q;
  op_t                        s2_op_q;
  axl_wline_t                 s2_wline_q;
  logic [Ways-1:0][CwW-1:0]   tag_rcode;
  logic [Ways-1:0][CwW-1:0]   s2_tag_q;
  logic [Ways-1:0]            allowed;
  logic [WayW-1:0]            plru_victim;
  logic [SetW-1:0]            s2_set;
  dec_t                       s2_dec;
  logic                       set_hazard;
  logic                       line_hazard;
  logic                       mshr_match;
  logic                       wb_match;
  logic                       wb_issued;
  logic [AXL_WB_IDX_W-1:0]    wb_idx;
  logic                       mshr_ok;
  logic                       excl_ok;
  logic                       excl_fail;
  logic                       s2_done;
  logic                       pf_mshr_ok;
  logic                       wb_ok;
  logic                       wmb_ok;
  // S3
  op_t                        s3_op_q;
  axl_wline_t                 s3_wline_q;
  dec_t                       s3_dec_q;
  logic [SetW-1:0]            s3_set;
  logic                       s3_tagw;
  logic [SetW-1:0]            s3_tset;
  logic                       s3_tag_op;    // demand or prefetch with a decision
  logic                       s3_alloc;
  logic                       s3_array_busy;
  logic                       fill_ok;
  logic [SetW-1:0]            fill_set;
  logic [TagW-1:0]            fill_tag;
  axl_line_state_t            fill_st;
  logic                       s3_rd_push;
  logic                       s3_ack_push;
  s4_t                        s3_to_s4;
  // arrays
  logic                       tag_we;
  logic [Ways-1:0]            tag_wway;
  logic [SetW-1:0]            tag_wset;
  logic [Ways-1:0][EntW-1:0]  tag_wentry;
  logic                       da_en;
  logic                       da_we;
  logic [AXL_WORDS-1:0]       da_wword;
  logic [KeyW-1:0]            da_addr;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] da_wdata;
  logic [AXL_WORDS-1:0][AXL_CW_W-1:0]   da_rcode;
  logic                       plru_upd;
  logic [SetW-1:0]            plru_upd_set;
  logic [WayW-1:0]            plru_upd_way;
  // S4, S5
  s4_t                        s4_q;
  logic                       s4_valid_q;
  axl_wline_t                 s4_wline_q;
  logic [AXL_HALF_W-1:0]      s4_fwd_data_q;
  logic                       s4_tagw_q;
  logic [SetW-1:0]            s4_tset_q;
  logic                       s5_tagw_q;
  logic [SetW-1:0]            s5_tset_q;
  logic [AXL_LINE_W-1:0]      s4_line;
  logic [AXL_LINE_W-1:0]      s4_merged;
  logic [AXL_WORDS-1:0]       s4_ce;
  logic [AXL_WORDS-1:0]       s4_ue;
  logic [AXL_WORD_IDX_W-1:0]  s4_err_word;
  logic [AXL_SYND_W-1:0]      s4_err_synd;
  logic [AXL_WORDS-1:0]       s4_wr_words;
  logic                       s4_ce_fix;
  logic [AXL_LA_W-1:0]        victim_la;
  axl_resp_e                  s4_rd_resp;
  axl_wack_t                  s4_ack;
  // write merge buffer
  logic                       wmb_hit;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] wmb_data;
  logic [AXL_WORDS-1:0]       wmb_wmask;
  logic                       wmb_ins;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] wmb_ins_data;
  logic [AXL_WORDS-1:0]       wmb_ins_wmask;
  logic                       wmb_drain_valid;
  logic [KeyW-1:0]            wmb_drain_key;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] wmb_drain_data;
  logic [AXL_WORDS-1:0]       wmb_drain_wmask;
  logic                       wmb_drain;
  logic [WmbCntW-1:0]         wmb_free;
  logic                       wmb_full;
  // MSHR file
  logic [AXL_MSHR_IDX_W:0]    mshr_free_cnt;
  axl_mshr_alloc_t            alloc;
  axl_wline_t                 alloc_wline;
  logic [AXL_MSHR_IDX_W-1:0]  alloc_idx;
  logic                       mop_valid;
  axl_mshr_op_t               mop;
  axl_mshr_alloc_t            mrd_entry;
  logic [AXL_LINE_W-1:0]      mrd_data;
  logic [AXL_LINE_BYTES-1:0]  mrd_merged;
  axl_resp_e                  mrd_resp;
  logic                       mshr_free;
  // eviction buffer
  logic [AXL_WB_IDX_W:0]      wb_free_cnt;
  logic [AXL_MAX_WB-1:0]      wb_valid;
  logic [AXL_MAX_WB-1:0][AXL_LA_W-1:0] wb_la;
  logic [AXL_MAX_WB-1:0]      wb_issued_vec;
  logic                       wb_wr;
  logic                       wb_wr_merge;
  logic [AXL_LA_W-1:0]        wb_wr_la;
  logic [AXL_LINE_W-1:0]      wb_wr_data;
  logic [AXL_LINE_BYTES-1:0]  wb_wr_mask;
  logic [AXL_WORDS-1:0]       wb_wr_poison;
  logic                       wb_err_valid;
  logic [AXL_LA_W-1:0]        wb_err_la;
  // status

  // verilator lint_off UNUSEDSIGNAL
  // Reason: the function selects the set field of a line address; the other bits are not used.
  function automatic logic [SetW-1:0] set_of(logic [AXL_LA_W-1:0] la);
    return la[BankBits +: SetW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Reads and returning atomics answer on the read data link, writes and atomics on the ack link.
  function automatic logic need_rd(axl_req_op_e op, logic [1:0] atop_kind);
    return (op == AXL_OP_READ) || ((op == AXL_OP_ATOMIC) && (atop_kind != AXL_ATOP_STORE));
  endfunction

  function automatic logic need_ack(axl_req_op_e op);
    return (op == AXL_OP_WRITE) || (op == AXL_OP_ATOMIC);
  endfunction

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
  assign iq_in = '{req: req_i, wline: req_wline_i};

  axl_fifo #(
    .T    (iq_entry_t),
    .Depth(AXL_BANK_IQ_DEPTH)
  ) u_iq (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (req_valid_i),
    .data_i (iq_in),
    .full_o (iq_full),
    .pop_i  (gnt_dem),
    .data_o (iq_head),
    .empty_o(iq_empty),
    .count_o(iq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : credit_reg
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= gnt_dem;
    end
  end
  assign req_credit_o = credit_q;

  // Age stamp of demand requests, in the order they leave the input queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin : age_reg
    if (!rst_ni) begin
      age_q <= '0;
    end else if (gnt_dem) begin
      age_q <= age_q + 1'b1;
    end
  end

  axl_replay_q #(
    .Depth(RqDepth)
  ) u_rq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (rq_push),
    .push_req_i  (s2_op_q.req),
    .push_wline_i(s2_wline_q),
    .push_age_i  (s2_op_q.age),
    .pop_i       (gnt_rq),
    .valid_o     (rq_valid),
    .head_req_o  (rq_head_req),
    .head_wline_o(rq_head_wline),
    .head_age_o  (rq_head_age),
    .count_o     (rq_count),
    .match_la_i  (s2_op_q.req.la),
    .match_age_i (s2_op_q.age),
    .match_o     (rq_match)
  );

  // A new demand request may replay at S2: the queue must hold every demand op in S1 and S2.
  assign replay_room = (int'(rq_count) + int'(s1_op_q.kind == OpReq)
                        + int'(s2_op_q.kind == OpReq)) < int'(RqDepth);

  axl_bank_s0_arb u_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_i   (init_done),
    .rd_slot_i     (rd_slot),
    .ack_slot_i    (ack_slot),
    .replay_room_i (replay_room),
    .mshr_valid_i  (mop_valid),
    .mshr_fill_i   (mop.kind == AXL_MOP_FILL),
    .rq_valid_i    (rq_valid),
    .rq_need_rd_i  (need_rd(rq_head_req.op, rq_head_req.atop[5:4])),
    .rq_need_ack_i (need_ack(rq_head_req.op)),
    .drain_valid_i (wmb_full && (s1_op_q.kind != OpDrain) && (s2_op_q.kind != OpDrain)),
    .mnt_valid_i   (1'b0),
    .dem_valid_i   (!iq_empty),
    .dem_need_rd_i (need_rd(iq_head.req.op, iq_head.req.atop[5:4])),
    .dem_need_ack_i(need_ack(iq_head.req.op)),
    .pf_valid_i    (pf_req_valid_i),
    .scrub_valid_i (1'b0),
    .gnt_mshr_o    (gnt_mshr),
    .gnt_rq_o      (gnt_rq),
    .gnt_drain_o   (gnt_drain),
    .gnt_mnt_o     (gnt_mnt),
    .gnt_dem_o     (gnt_dem),
    .gnt_pf_o      (gnt_pf),
    .gnt_scrub_o   (gnt_scrub)
  );

  assign pf_req_ready_o = gnt_pf;
  assign mnt_ready_o    = 1'b0;
  assign mnt_done_o     = 1'b0;
  assign scrub_ready_o  = 1'b0;

  always_comb begin : pf_request
    pf_as_req       = '0;
    pf_as_req.op    = AXL_OP_READ;
    pf_as_req.la    = pf_req_i.la;
    pf_as_req.part  = pf_req_i.part;
    pf_as_req.hint  = AXL_HINT_DEFAULT;
    pf_as_req.alloc = 1'b1;
  end

  always_comb begin : s0_select
    s0_op    = '0;
    s0_wline = '0;
    if (gnt_mshr) begin
      s0_op.kind     = (mop.kind == AXL_MOP_FILL) ? OpFill : OpFwd;
      s0_op.mshr     = mop.mshr;
      s0_op.half     = mop.half;
      s0_op.rd_resv  = (mop.kind == AXL_MOP_FWD);
      s0_op.ack_resv = (mop.kind == AXL_MOP_FILL);
    end else if (gnt_rq) begin
      s0_op.kind     = OpReq;
      s0_op.replayed = 1'b1;
      s0_op.age      = rq_head_age;
      s0_op.req      = rq_head_req;
      s0_op.rd_resv  = need_rd(rq_head_req.op, rq_head_req.atop[5:4]);
      s0_op.ack_resv = need_ack(rq_head_req.op);
      s0_wline       = rq_head_wline;
    end else if (gnt_dem) begin
      s0_op.kind     = OpReq;
      s0_op.req      = iq_head.req;
      s0_op.age      = age_q;
      s0_op.rd_resv  = need_rd(iq_head.req.op, iq_head.req.atop[5:4]);
      s0_op.ack_resv = need_ack(iq_head.req.op);
      s0_wline       = iq_head.wline;
    end else if (gnt_pf) begin
      s0_op.kind = OpPf;
      s0_op.req  = pf_as_req;
    end else if (gnt_drain) begin
      s0_op.kind = OpDrain;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S1: tag read of all ways, replacement state
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : s1_ctrl
    if (!rst_ni) begin
      s1_op_q <= '0;
      s2_op_q <= '0;
    end else begin
      s1_op_q <= s0_op;
      s2_op_q <= s1_op_q;
    end
  end

  always_ff @(posedge clk_i) begin : s12_data
    if (s0_op.kind == OpReq) begin
      s1_wline_q <= s0_wline;
    end
    if (s1_op_q.kind == OpReq) begin
      s2_wline_q <= s1_wline_q;
    end
    if ((s1_op_q.kind == OpReq) || (s1_op_q.kind == OpPf)) begin
      s2_tag_q <= tag_rcode;
    end
  end

  axl_tag_array #(
    .Ways(Ways),
    .Sets(Sets),
    .EntW(EntW),
    .CwW (CwW)
  ) u_tags (
    .clk_i   (clk_i),
    .re_i    ((s0_op.kind == OpReq) || (s0_op.kind == OpPf)),
    .raddr_i (set_of(s0_op.req.la)),
    .rcode_o (tag_rcode),
    .we_i    (tag_we),
    .wway_i  (tag_wway),
    .waddr_i (tag_wset),
    .wentry_i(tag_wentry)
  );

  axl_plru #(
    .Ways(Ways),
    .Sets(Sets)
  ) u_plru (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  ((s1_op_q.kind == OpReq) || (s1_op_q.kind == OpPf)),
    .rd_set_i (set_of(s1_op_q.req.la)),
    .allowed_i(allowed),
    .victim_o (plru_victim),
    .upd_en_i (plru_upd),
    .upd_set_i(plru_upd_set),
    .upd_way_i(plru_upd_way)
  );

  // ---------------------------------------------------------------------------------------------
  // S2: check, compare, hazards, decision
  // ---------------------------------------------------------------------------------------------
  assign s2_set = set_of(s2_op_q.req.la);

  // A replayed operation in S1 holds back the S2 operation only if it is the older one.
  assign s1_age_diff     = s2_op_q.age - s1_op_q.age;
  assign s1_older_replay = (s1_op_q.kind == OpReq) && s1_op_q.replayed
                        && (s1_age_diff != '0) && !s1_age_diff[AgeW-1];

  axl_bank_hazard #(
    .NumMshr(Cfg.num_mshr),
    .NumWb  (Cfg.num_wb),
    .SetW   (SetW)
  ) u_hazard (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .s2_la_i      (s2_op_q.req.la),
    .s2_set_i     (s2_set),
    .s3_tagw_i    (s3_tagw),
    .s3_set_i     (s3_tset),
    .s4_tagw_i    (s4_tagw_q),
    .s4_set_i     (s4_tset_q),
    .s5_tagw_i    (s5_tagw_q),
    .s5_set_i     (s5_tset_q),
    .s3_bufw_i    (s3_tag_op && (s3_dec_q.wmb_ins || s3_dec_q.wb_write)),
    .s3_la_i      (s3_op_q.req.la),
    .s4_bufw_i    (s4_valid_q && (s4_q.wmb_ins || s4_q.wb_write)),
    .s4_la_i      (s4_q.req.la),
    .rq_match_i   (rq_match),
    .s1_replay_i  (s1_older_replay),
    .s1_la_i      (s1_op_q.req.la),
    .alloc_i      (s3_alloc),
    .alloc_la_i   (s3_op_q.req.la),
    .alloc_idx_i  (alloc_idx),
    .free_i       (mshr_free),
    .free_idx_i   (s3_op_q.mshr),
    .wb_valid_i   (wb_valid),
    .wb_la_i      (wb_la),
    .wb_issued_i  (wb_issued_vec),
    .set_hazard_o (set_hazard),
    .line_hazard_o(line_hazard),
    .mshr_match_o (mshr_match),
    .wb_match_o   (wb_match),
    .wb_issued_o  (wb_issued),
    .wb_idx_o     (wb_idx)
  );

  // Resources left after the allocations of the older operations in S3 and S4.
  assign mshr_ok    = int'(mshr_free_cnt) > int'(s3_alloc);
  assign pf_mshr_ok = (int'(mshr_free_cnt) - int'(s3_alloc)) > int'(cfg_i.pf_mshr_reserve);
  assign wb_ok      = (int'(wb_free_cnt)
                       - int'(s3_tag_op && (s3_dec_q.evict || s3_dec_q.wb_write))
                       - int'(s4_valid_q && (s4_q.evict || s4_q.wb_write))) >= 1;
  assign wmb_ok     = (int'(wmb_free) - int'(s3_tag_op && s3_dec_q.wmb_ins)
                       - int'(s4_valid_q && s4_q.wmb_ins)) >= 1;

  axl_bank_tag_check #(
    .Cfg(Cfg)
  ) u_check (
    .cfg_i            (cfg_i),
    .op_req_i         (s2_op_q.kind == OpReq),
    .op_pf_i          (s2_op_q.kind == OpPf),
    .req_i            (s2_op_q.req),
    .wmask_i          ((s2_op_q.req.op == AXL_OP_WRITE) ? s2_wline_q.mask : '0),
    .tag_cw_i         (s2_tag_q),
    .allowed_o        (allowed),
    .plru_victim_i    (plru_victim),
    .set_hazard_i     (set_hazard),
    .line_hazard_i    (line_hazard),
    .wb_match_i       (wb_match),
    .wb_issued_i      (wb_issued),
    .excl_ok_i        (excl_ok),
    .mshr_ok_i        (mshr_ok),
    .pf_mshr_ok_i     (pf_mshr_ok),
    .wb_ok_i          (wb_ok),
    .wmb_ok_i         (wmb_ok),
    .replay_o         (s2_dec.replay),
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
    .rsp_rd_o         (s2_dec.rsp_rd),
    .rsp_ack_o        (s2_dec.rsp_ack),
    .resp_o           (s2_dec.resp),
    .plru_upd_o       (s2_dec.plru_upd),
    .valid_dec_o      (s2_dec.valid_dec),
    .tag_ue_o         (s2_dec.tag_ue),
    .tag_ce_o         (s2_dec.tag_ce),
    .err_way_o        (s2_dec.err_way),
    .err_synd_o       (s2_dec.err_synd),
    .evt_hit_o        (s2_dec.evt_hit),
    .evt_miss_o       (s2_dec.evt_miss),
    .evt_pf_hit_o     (s2_dec.evt_pf_hit)
  );
  assign s2_dec.wb_idx = wb_idx;

  assign rq_push = (s2_op_q.kind == OpReq) && s2_dec.replay;

  // Exclusive reservations, updated by the demand operation performed in S2.
  assign s2_done = (s2_op_q.kind == OpReq) && !s2_dec.replay;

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
    .clr_i (s2_done && (s2_op_q.req.op == AXL_OP_WRITE) && !excl_fail)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : s3_ctrl
    if (!rst_ni) begin
      s3_op_q  <= '0;
      s3_dec_q <= '0;
    end else begin
      s3_op_q  <= s2_op_q;
      s3_dec_q <= s2_dec;
    end
  end

  always_ff @(posedge clk_i) begin : s3_data
    if (s2_op_q.kind == OpReq) begin
      s3_wline_q <= s2_wline_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S3: MSHR file read port, tag writes, data array access, MSHR allocation and free
  // ---------------------------------------------------------------------------------------------
  assign s3_set    = set_of(s3_op_q.req.la);
  assign s3_tag_op = (s3_op_q.kind == OpReq) || (s3_op_q.kind == OpPf);
  assign s3_alloc  = s3_tag_op && s3_dec_q.alloc;
  assign mshr_free = (s3_op_q.kind == OpFill);

  // FILL: line, victim way and state come from the MSHR entry.
  assign fill_ok  = !mrd_resp[1];
  assign fill_set = set_of(mrd_entry.la);
  assign fill_tag = mrd_entry.la[BankBits+SetBits +: TagW];

  always_comb begin : fill_state
    fill_st              = '0;
    fill_st.part         = mrd_entry.part;
    if (fill_ok) begin
      fill_st.valid      = 1'b1;
      fill_st.dirty      = (mrd_entry.tgt.kind == AXL_TGT_WRITE) || (|mrd_merged);
      fill_st.prefetched = mrd_entry.prefetch;
    end
  end

  // Tag write port: the initialization walk, then S3.
  always_comb begin : tag_write
    tag_we     = 1'b0;
    tag_wway   = '0;
    tag_wset   = s3_set;
    tag_wentry = s3_dec_q.tag_wentry;
    if (init_we) begin
      tag_we     = 1'b1;
      tag_wway   = '1;
      tag_wset   = init_set;
      tag_wentry = '0;
    end else if ((s3_op_q.kind == OpFill) && mrd_entry.allocate) begin
      tag_we     = 1'b1;
      tag_wway[mrd_entry.way[WayW-1:0]] = 1'b1;
      tag_wset   = fill_set;
      for (int w = 0; w < int'(Ways); w++) begin
        tag_wentry[w] = {fill_tag, fill_st};
      end
    end else if (s3_tag_op && (|s3_dec_q.tag_we)) begin
      tag_we   = 1'b1;
      tag_wway = s3_dec_q.tag_we;
    end
  end
  assign s3_tagw = tag_we && !init_we;
  assign s3_tset = tag_wset;

  // Data array: the S3 operation first; a merge buffer entry drains when the array is idle.
  always_comb begin : data_access
    da_en         = 1'b0;
    da_we         = 1'b0;
    da_wword      = '0;
    da_addr       = {s3_set, s3_dec_q.way};
    da_wdata      = s3_wline_q.data;
    s3_array_busy = 1'b1;
    wmb_drain     = 1'b0;
    if ((s3_op_q.kind == OpFill) && mrd_entry.allocate && fill_ok) begin
      da_en    = 1'b1;
      da_we    = 1'b1;
      da_wword = '1;
      da_addr  = {fill_set, mrd_entry.way[WayW-1:0]};
      da_wdata = mrd_data;
    end else if (s3_tag_op && s3_dec_q.data_rd) begin
      da_en = 1'b1;
    end else if (s3_tag_op && s3_dec_q.data_wr) begin
      da_en    = 1'b1;
      da_we    = 1'b1;
      da_wword = s3_dec_q.wword;
    end else begin
      s3_array_busy = 1'b0;
      if (wmb_drain_valid) begin
        da_en     = 1'b1;
        da_we     = 1'b1;
        da_wword  = wmb_drain_wmask;
        da_addr   = wmb_drain_key;
        da_wdata  = wmb_drain_data;
        wmb_drain = 1'b1;
      end
    end
  end

  axl_data_array #(
    .Depth(Sets * Ways)
  ) u_data (
    .clk_i  (clk_i),
    .en_i   (da_en),
    .we_i   (da_we),
    .wword_i(da_wword),
    .addr_i (da_addr),
    .wdata_i(da_wdata),
    .rcode_o(da_rcode)
  );

  // Replacement state: hits in S3, fills when they write the line.
  always_comb begin : plru_update
    plru_upd     = s3_tag_op && s3_dec_q.plru_upd;
    plru_upd_set = s3_set;
    plru_upd_way = s3_dec_q.way;
    if ((s3_op_q.kind == OpFill) && mrd_entry.allocate && fill_ok) begin
      plru_upd     = 1'b1;
      plru_upd_set = fill_set;
      plru_upd_way = mrd_entry.way[WayW-1:0];
    end
  end

  // MSHR allocation record of a miss.
  always_comb begin : mshr_alloc
    alloc               = '0;
    alloc.la            = s3_op_q.req.la;
    alloc.way           = AXL_WAY_IDX_W'(s3_dec_q.way);
    alloc.allocate      = s3_dec_q.allocate;
    alloc.part          = s3_op_q.req.part;
    alloc.prefetch      = (s3_op_q.kind == OpPf);
    alloc.full_line     = s3_dec_q.full_line;
    alloc.crit_beat     = AXL_BEAT_IDX_W'(s3_op_q.req.offset >> BeatShift);
    alloc.tgt.kind      = s3_dec_q.tgt;
    alloc.tgt.port      = s3_op_q.req.port;
    alloc.tgt.rob_slot  = s3_op_q.req.rob_slot;
    alloc.tgt.wtrk      = s3_op_q.req.wtrk;
    alloc.tgt.half      = s3_op_q.req.offset[AXL_OFFSET_W-1];
    alloc_wline.data    = s3_wline_q.data;
    alloc_wline.mask    = (s3_dec_q.tgt == AXL_TGT_WRITE) ? s3_wline_q.mask : '0;
  end

  // Responses pushed by S4, and reserved slots given back here when there are none.
  assign s3_rd_push  = (s3_tag_op && s3_dec_q.rsp_rd) || (s3_op_q.kind == OpFwd);
  assign s3_ack_push = (s3_tag_op && s3_dec_q.rsp_ack)
                    || ((s3_op_q.kind == OpFill) && (mrd_entry.tgt.kind == AXL_TGT_WRITE));

  always_comb begin : s3_record
    s3_to_s4            = '0;
    s3_to_s4.kind       = s3_op_q.kind;
    s3_to_s4.req        = s3_op_q.req;
    s3_to_s4.set        = s3_set;
    s3_to_s4.way        = s3_dec_q.way;
    s3_to_s4.data_rd    = s3_tag_op && s3_dec_q.data_rd;
    s3_to_s4.read_hit   = s3_tag_op && s3_dec_q.rsp_rd && s3_dec_q.data_rd
                       && (s3_op_q.req.op == AXL_OP_READ);
    s3_to_s4.rsp_rd     = s3_rd_push;
    s3_to_s4.rsp_both   = (s3_op_q.kind != OpFwd);
    s3_to_s4.rsp_half   = (s3_op_q.kind == OpFwd) ? s3_op_q.half
                                                  : s3_op_q.req.offset[AXL_OFFSET_W-1];
    s3_to_s4.rsp_ack    = s3_ack_push;
    s3_to_s4.resp       = s3_dec_q.resp;
    s3_to_s4.port       = s3_op_q.req.port;
    s3_to_s4.rob_slot   = s3_op_q.req.rob_slot;
    s3_to_s4.wtrk       = s3_op_q.req.wtrk;
    s3_to_s4.evict      = s3_tag_op && s3_dec_q.evict;
    s3_to_s4.victim_tag = s3_dec_q.victim_tag;
    s3_to_s4.wmb_inv    = s3_tag_op && s3_dec_q.wmb_inv;
    s3_to_s4.wb_write   = s3_tag_op && s3_dec_q.wb_write;
    s3_to_s4.wb_merge   = s3_dec_q.wb_merge;
    s3_to_s4.wb_idx     = s3_dec_q.wb_idx;
    s3_to_s4.wmb_ins    = s3_tag_op && s3_dec_q.wmb_ins;
    if ((s3_op_q.kind == OpFwd) || (s3_op_q.kind == OpFill)) begin
      s3_to_s4.resp     = mrd_resp;
      s3_to_s4.port     = mrd_entry.tgt.port;
      s3_to_s4.rob_slot = mrd_entry.tgt.rob_slot;
      s3_to_s4.wtrk     = mrd_entry.tgt.wtrk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : s4_ctrl
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_q       <= '0;
      s4_tagw_q  <= 1'b0;
      s4_tset_q  <= '0;
      s5_tagw_q  <= 1'b0;
      s5_tset_q  <= '0;
    end else begin
      s4_valid_q <= (s3_op_q.kind != OpNone);
      s4_q       <= s3_to_s4;
      s4_tagw_q  <= s3_tagw;
      s4_tset_q  <= s3_tset;
      s5_tagw_q  <= s4_tagw_q;
      s5_tset_q  <= s4_tset_q;
    end
  end

  always_ff @(posedge clk_i) begin : s4_data
    if (s3_op_q.kind == OpReq) begin
      s4_wline_q <= s3_wline_q;
    end
    if (s3_op_q.kind == OpFwd) begin
      s4_fwd_data_q <= mrd_data[AXL_HALF_W*s3_op_q.half +: AXL_HALF_W];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S4: correction, merge buffer forwarding, responses, victims, merge buffer inserts
  // ---------------------------------------------------------------------------------------------
  axl_bank_merge u_merge (
    .rcode_i    (da_rcode),
    .fwd_hit_i  (wmb_hit),
    .fwd_data_i (wmb_data),
    .fwd_wmask_i(wmb_wmask),
    .wr_data_i  (s4_wline_q.data),
    .wr_mask_i  (s4_wline_q.mask),
    .line_o     (s4_line),
    .merged_o   (s4_merged),
    .ce_o       (s4_ce),
    .ue_o       (s4_ue),
    .err_word_o (s4_err_word),
    .err_synd_o (s4_err_synd)
  );

  always_comb begin : write_words
    for (int w = 0; w < int'(AXL_WORDS); w++) begin
      s4_wr_words[w] = |s4_wline_q.mask[8*w +: 8];
    end
  end

  // An in-place correction of a read hit goes through the merge buffer when it has room that
  // no younger write in S2 or S3 may still need.
  assign s4_ce_fix = s4_valid_q && s4_q.read_hit && (|s4_ce) && !(|s4_ue)
                  && ((int'(wmb_free) - int'(s3_tag_op && s3_dec_q.wmb_ins)
                       - int'((s2_op_q.kind == OpReq) && (s2_op_q.req.op == AXL_OP_WRITE)))
                      >= 1);

  always_comb begin : wmb_insert
    wmb_ins       = s4_valid_q && (s4_q.wmb_ins || s4_ce_fix);
    wmb_ins_data  = s4_q.wmb_ins ? s4_merged : s4_line;
    wmb_ins_wmask = s4_q.wmb_ins ? s4_wr_words : s4_ce;
  end

  axl_wmb #(
    .Entries(WmbDepth),
    .KeyW   (KeyW)
  ) u_wmb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lk_key_i     ({s4_q.set, s4_q.way}),
    .lk_hit_o     (wmb_hit),
    .lk_data_o    (wmb_data),
    .lk_wmask_o   (wmb_wmask),
    .ins_i        (wmb_ins),
    .ins_key_i    ({s4_q.set, s4_q.way}),
    .ins_data_i   (wmb_ins_data),
    .ins_wmask_i  (wmb_ins_wmask),
    .inv_i        (s4_valid_q && s4_q.wmb_inv),
    .inv_key_i    ({s4_q.set, s4_q.way}),
    .clr_i        (s3_tag_op && s3_dec_q.data_wr),
    .clr_key_i    ({s3_set, s3_dec_q.way}),
    .clr_wmask_i  (s3_dec_q.wword),
    .drain_valid_o(wmb_drain_valid),
    .drain_key_o  (wmb_drain_key),
    .drain_data_o (wmb_drain_data),
    .drain_wmask_o(wmb_drain_wmask),
    .drain_i      (wmb_drain),
    .free_cnt_o   (wmb_free),
    .full_o       (wmb_full)
  );

  // Read data: a whole line (critical half first) or one forwarded half; an uncorrectable
  // word in the line read makes the response an error.
  always_comb begin : read_response
    s4_rd_resp = s4_q.resp;
    if (s4_q.data_rd && (|s4_ue)) begin
      s4_rd_resp = AXL_RESP_SLVERR;
    end
  end

  assign s4_ack = '{port: s4_q.port, wtrk: s4_q.wtrk, resp: s4_q.resp};

  axl_bank_rspq #(
    .RdDepth (RdqDepth),
    .AckDepth(AckDepth)
  ) u_rspq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_take_i      (s0_op.rd_resv),
    .rd_give_i      (s3_op_q.rd_resv && !s3_rd_push),
    .rd_slot_o      (rd_slot),
    .ack_take_i     (s0_op.ack_resv),
    .ack_give_i     (s3_op_q.ack_resv && !s3_ack_push),
    .ack_slot_o     (ack_slot),
    .rd_push_i      (s4_valid_q && s4_q.rsp_rd),
    .rd_port_i      (s4_q.port),
    .rd_rob_slot_i  (s4_q.rob_slot),
    .rd_resp_i      (s4_rd_resp),
    .rd_first_half_i(s4_q.rsp_half),
    .rd_both_i      (s4_q.rsp_both),
    .rd_data_i      (s4_q.rsp_both ? s4_line : {s4_fwd_data_q, s4_fwd_data_q}),
    .ack_push_i     (s4_valid_q && s4_q.rsp_ack),
    .ack_i          (s4_ack),
    .rdata_valid_o  (rdata_valid_o),
    .rdata_o        (rdata_o),
    .rdata_ready_i  (rdata_ready_i),
    .wack_valid_o   (wack_valid_o),
    .wack_o         (wack_o),
    .wack_ready_i   (wack_ready_i)
  );

  // Victims and non-allocating write-backs into the eviction buffer.
  axl_line_addr #(
    .Cfg(Cfg)
  ) u_victim_la (
    .tag_i      (AXL_MAX_TAG_W'(s4_q.victim_tag)),
    .set_i      (AXL_SET_IDX_W'(s4_q.set)),
    .bank_i     (AXL_BANK_IDX_W'(BankIdx)),
    .hash_mask_i(cfg_i.hash_mask),
    .la_o       (victim_la)
  );

  always_comb begin : evict_write
    wb_wr        = s4_valid_q && (s4_q.evict || s4_q.wb_write);
    wb_wr_merge  = 1'b0;
    wb_wr_la     = victim_la;
    wb_wr_data   = s4_line;
    wb_wr_mask   = '1;
    wb_wr_poison = s4_ue;
    if (s4_q.wb_write) begin
      // merge only into an entry still holding this line and not issued; else a new entry
      wb_wr_merge  = s4_q.wb_merge && wb_valid[s4_q.wb_idx] && !wb_issued_vec[s4_q.wb_idx]
                  && (wb_la[s4_q.wb_idx] == s4_q.req.la);
      wb_wr_la     = s4_q.req.la;
      wb_wr_data   = s4_wline_q.data;
      wb_wr_mask   = s4_wline_q.mask;
      wb_wr_poison = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MSHR file and eviction buffer
  // ---------------------------------------------------------------------------------------------
  axl_mshr_file #(
    .Cfg(Cfg)
  ) u_mshr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .free_cnt_o    (mshr_free_cnt),
    .alloc_valid_i (s3_alloc),
    .alloc_i       (alloc),
    .alloc_wline_i (alloc_wline),
    .alloc_idx_o   (alloc_idx),
    .wb_valid_i    (wb_valid),
    .wb_la_i       (wb_la),
    .mem_rd_valid_o(mem_rd_valid_o),
    .mem_rd_o      (mem_rd_o),
    .mem_rd_ready_i(mem_rd_ready_i),
    .fill_valid_i  (fill_valid_i),
    .fill_hdr_i    (fill_hdr_i),
    .fill_data_i   (fill_data_i),
    .op_valid_o    (mop_valid),
    .op_o          (mop),
    .op_ready_i    (gnt_mshr),
    .rd_idx_i      (s3_op_q.mshr),
    .rd_entry_o    (mrd_entry),
    .rd_data_o     (mrd_data),
    .rd_merged_o   (mrd_merged),
    .rd_resp_o     (mrd_resp),
    .free_valid_i  (mshr_free),
    .free_idx_i    (s3_op_q.mshr)
  );

  axl_evict_buf #(
    .Cfg(Cfg)
  ) u_evict (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .free_cnt_o    (wb_free_cnt),
    .valid_o       (wb_valid),
    .la_o          (wb_la),
    .issued_o      (wb_issued_vec),
    .wr_valid_i    (wb_wr),
    .wr_merge_i    (wb_wr_merge),
    .wr_merge_idx_i(s4_q.wb_idx),
    .wr_la_i       (wb_wr_la),
    .wr_part_i     (s4_q.req.part),
    .wr_data_i     (wb_wr_data),
    .wr_mask_i     (wb_wr_mask),
    .wr_poison_i   (wb_wr_poison),
    .mem_wr_valid_o(mem_wr_valid_o),
    .mem_wr_o      (mem_wr_o),
    .mem_wr_ready_i(mem_wr_ready_i),
    .wb_rd_idx_i   (wb_rd_idx_i),
    .wb_rd_beat_i  (wb_rd_beat_i),
    .wb_rd_data_o  (wb_rd_data_o),
    .wb_rd_strb_o  (wb_rd_strb_o),
    .wb_rd_poison_o(wb_rd_poison_o),
    .wb_resp_valid_i(wb_resp_valid_i),
    .wb_resp_i     (wb_resp_i),
    .wb_err_valid_o(wb_err_valid),
    .wb_err_la_o   (wb_err_la)
  );

  assign pf_pause_o = int'(mshr_free_cnt) <= int'(cfg_i.pf_mshr_reserve);

  // ---------------------------------------------------------------------------------------------
  // Status: valid line count, error events, prefetcher and counter events
  // ---------------------------------------------------------------------------------------------
  axl_bank_status #(
    .Cfg    (Cfg),
    .BankIdx(BankIdx)
  ) u_status (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_inc_i    ((s3_op_q.kind == OpFill) && mrd_entry.allocate && fill_ok),
    .valid_dec_i    (s3_tag_op ? s3_dec_q.valid_dec : '0),
    .valid_any_o    (valid_any_o),
    .tag_ue_i       (s3_tag_op && s3_dec_q.tag_ue),
    .tag_ce_i       (s3_tag_op && s3_dec_q.tag_ce),
    .tag_set_i      (s3_set),
    .tag_way_i      (s3_dec_q.err_way),
    .tag_la_i       (s3_op_q.req.la),
    .tag_synd_i     (s3_dec_q.err_synd),
    .data_ue_i      (s4_valid_q && s4_q.data_rd && (|s4_ue)),
    .data_ce_i      (s4_valid_q && s4_q.data_rd && (|s4_ce)),
    .data_set_i     (s4_q.set),
    .data_way_i     (s4_q.way),
    .data_word_i    (s4_err_word),
    .data_la_i      (s4_q.evict ? victim_la : s4_q.req.la),
    .data_synd_i    (s4_err_synd),
    .wb_err_i       (wb_err_valid),
    .wb_err_la_i    (wb_err_la),
    .err_valid_o    (err_valid_o),
    .err_o          (err_o),
    .dem_i          (s3_op_q.kind == OpReq),
    .dem_hit_i      (s3_dec_q.evt_hit),
    .dem_miss_i     (s3_dec_q.evt_miss),
    .dem_pf_hit_i   (s3_dec_q.evt_pf_hit),
    .dem_req_i      (s3_op_q.req),
    .evict_i        (s4_valid_q && s4_q.evict),
    .pf_evt_valid_o (pf_evt_valid_o),
    .pf_evt_o       (pf_evt_o),
    .evt_hit_o      (evt_hit_o),
    .evt_miss_o     (evt_miss_o),
    .evt_evict_o    (evt_evict_o)
  );

  // Maintenance and scrub operations are not served yet (their ready outputs stay low).
  logic unused_inputs;
  assign unused_inputs = ^{mnt_valid_i, mnt_op_i, scrub_valid_i, scrub_i, gnt_mnt, gnt_scrub};
  // Record fields that a later stage carries but does not read.
  logic unused_fields;
  assign unused_fields = ^{iq_count, mshr_match, s3_array_busy, s3_op_q.replayed, s3_op_q.age,
                           s3_dec_q.replay, s4_q.kind, mrd_entry.crit_beat,
                           mrd_entry.full_line};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_iq_no_overflow, req_valid_i |-> !iq_full, clk_i, rst_ni)
  `AXL_ASSERT(a_rq_no_overflow, rq_push |-> (int'(rq_count) < int'(RqDepth)) || gnt_rq,
              clk_i, rst_ni)
  `AXL_ASSERT(a_mshr_alloc_free, s3_alloc |-> mshr_free_cnt != '0, clk_i, rst_ni)
  `AXL_ASSERT(a_wb_alloc_free, wb_wr && !wb_wr_merge |-> wb_free_cnt != '0, clk_i, rst_ni)
  `AXL_ASSERT(a_tag_write_after_init, s3_tagw |-> init_done, clk_i, rst_ni)
  `AXL_ASSERT(a_no_issue_before_init, !init_done |-> (s0_op.kind == OpNone), clk_i, rst_ni)
  `AXL_ASSERT(a_rd_push_reserved, s3_rd_push |-> s3_op_q.rd_resv, clk_i, rst_ni)
  `AXL_ASSERT(a_ack_push_reserved, s3_ack_push |-> s3_op_q.ack_resv, clk_i, rst_ni)
  `AXL_ASSERT(a_fill_frees_used, mshr_free |-> mshr_free_cnt != (AXL_MSHR_IDX_W + 1)'(Cfg.num_mshr),
              clk_i, rst_ni)
  `AXL_ASSERT(a_mshr_op_stable, mop_valid && !gnt_mshr |=> mop_valid, clk_i, rst_ni)
  `AXL_ASSERT(a_wmb_ins_room, wmb_ins |-> (wmb_free != '0) || wmb_hit, clk_i, rst_ni)

endmodule
