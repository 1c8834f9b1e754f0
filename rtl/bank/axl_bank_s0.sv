// -----------------------------------------------------------------------------------------------
// axl_bank_s0 -- stage S0 of the bank pipeline: operation sources and arbitration.
// Function : the demand input queue (credited, AXL_BANK_IQ_DEPTH entries) with its credit
//            return, the age stamp of demand requests, the replay queue fed by S2 with its
//            wake-up events, and the fixed-priority arbiter (axl_bank_s0_arb) over MSHR
//            operations, woken replays, merge buffer drain slots, demand requests and
//            prefetches. Builds the operation record that enters S1 and reserves its response
//            slot. A new demand request issues only when the replay queue could take it, every
//            demand operation in S1 and S2 and every one in S3 and S4 that may be retried from
//            S4 on uncorrectable data, and while no queued age stamp nears ambiguity.
// Latency  : input queue written at the edge after req_valid_i; the operation record and the
//            grants are combinational from queue heads; req_credit_o pulses from a register
//            the cycle after the input queue pops.
// Handshake: req credited; MSHR operations valid/ready with the grant as ready (gnt_mshr_o); the
//            prefetch offer is granted by gnt_pf_o; replay pushes only with room (checked).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_s0
  import axl_pkg::*;
  import axl_bank_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter int unsigned RqDepth = 8,
  parameter int unsigned SetLsb  = 2,  // set field of a line address
  parameter int unsigned SetW    = 8
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        init_done_i,
  // demand requests from the request crossbar (credited)
  input  logic                        req_valid_i,
  input  axl_req_t                    req_i,         // a write's line: landing slot req_i.land
  output logic                        req_credit_o,
  // replays from S2, and the line match of the S2 operation against older replays
  input  logic                        rq_push_i,
  input  axl_req_t                    rq_push_req_i,
  input  logic [AXL_BANK_AGE_W-1:0]   rq_push_age_i,
  input  axl_bank_wait_e              rq_push_wait_i,
  input  axl_bank_ue_t                rq_push_ue_i,
  // retry from S4 of a read or atomic that met uncorrectable data
  input  logic                        rq_retry_i,
  input  axl_req_t                    rq_retry_req_i,
  input  logic [AXL_BANK_AGE_W-1:0]   rq_retry_age_i,
  input  axl_bank_ue_t                rq_retry_ue_i,
  input  logic [AXL_LA_W-1:0]         rq_match_la_i,
  input  logic [AXL_BANK_AGE_W-1:0]   rq_match_age_i,
  output logic                        rq_match_o,
  // wake-up events of parked replays
  input  logic                        evt_mshr_i,
  input  logic                        evt_slot_i,
  input  logic                        evt_fill_i,
  input  logic [AXL_LA_W-1:0]         evt_fill_la_i,
  input  logic                        evt_fill_err_i,   // that FILL's refill failed
  input  axl_resp_e                   evt_fill_resp_i,
  input  logic                        evt_wb_i,
  input  logic                        evt_wmb_i,
  input  logic                        evt_unlock_i,
  input  logic [AXL_LA_W-1:0]         evt_unlock_la_i,
  input  logic [AXL_MAX_PARTS-1:0]    evt_quota_i,     // an MSHR of the partition was freed
  input  logic                        evt_pwr_i,       // a way returned to ON (way power)
  // bandwidth regulation: state, partitions at their MSHR quota in this bank, and the stop of
  // held or at-quota partitions toward the request crossbar (a register)
  input  axl_bw_state_t               bw_state_i,
  input  logic [AXL_MAX_PARTS-1:0]    at_quota_i,
  output logic [AXL_MAX_PARTS-1:0]    bw_stop_o,
  // replays parked for an eviction entry (the share of the eviction entries at S2): any, those
  // older than the S2 operation, and the replay granted now was one of them
  output logic                        rq_wb_wait_o,
  output logic [AXL_WB_TRK_IDX_W:0]   rq_wb_older_o,
  output logic                        rq_pop_wb_o,
  // operations in S1 and S2 (replay room, drain slots)
  input  axl_bank_op_e                s1_kind_i,
  input  axl_bank_op_e                s2_kind_i,
  input  logic [1:0]                  rq_late_i,   // operations in S3 and S4 that may retry
  // replayed atomics in S1 and S2: queued entries of their line are not offered meanwhile
  input  logic [1:0]                  fl_at_i,
  input  logic [1:0][AXL_LA_W-1:0]    fl_la_i,
  input  logic [1:0][AXL_BANK_AGE_W-1:0] fl_age_i,
  // response slots that can be reserved
  input  logic                        rd_slot_i,
  input  logic                        ack_slot_i,
  // MSHR operations (valid/ready)
  input  logic                        mop_valid_i,
  input  axl_mshr_op_t                mop_i,
  output logic                        gnt_mshr_o,
  // write merge buffer full: drain slots
  input  logic                        wmb_full_i,
  // maintenance and scrub sources (their slots)
  input  logic                        mnt_valid_i,
  input  axl_mnt_op_t                 mnt_op_i,
  input  logic [AXL_LA_W-1:0]         mnt_la_i,     // its tag read line address (set field)
  output logic                        gnt_mnt_o,
  input  logic                        scrub_valid_i,
  input  axl_scrub_req_t              scrub_i,
  output logic                        gnt_scrub_o,
  // prefetch offer of the admission (axl_bank_pf_adm; it may fall without a grant)
  input  logic                        pf_offer_i,
  input  axl_pf_req_t                 pf_offer_req_i,
  output logic                        gnt_pf_o,
  // operation into S1
  output axl_bank_op_t                s0_op_o
);

  // The replay queue holds the demand depth and the room of partition waits beside it.
  localparam int unsigned RqPhys = RqDepth + AXL_BW_HOLD_ROOM;
  localparam int unsigned RqCntW = $clog2(RqPhys + 1);
  localparam int unsigned AgeW = AXL_BANK_AGE_W;

  // A write's line is in the landing buffer before the write can reach S2 (it follows its
  // command by a fixed two cycles), so the queue holds the command only and S0 never waits for
  // write data.
  typedef struct packed {axl_req_t req;} iq_entry_t;

  // Tag read line address of a scrub: its set in the set field.
  // verilator lint_off UNUSEDSIGNAL
  // Reason: set indices above the configuration's sets are zero.
  function automatic logic [AXL_LA_W-1:0] scrub_la(logic [AXL_SET_IDX_W-1:0] set);
    logic [AXL_LA_W-1:0] la;
    la = '0;
    la[SetLsb+:SetW] = set[SetW-1:0];
    return la;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Reads and returning atomics answer on the read data link, writes and atomics on the ack link.
  function automatic logic need_rd(axl_req_op_e op, logic [AXL_ATOP_TYPE_W-1:0] atop_kind);
    return (op == AXL_OP_READ) || ((op == AXL_OP_ATOMIC) && (atop_kind != AXL_ATOP_STORE));
  endfunction

  function automatic logic need_ack(axl_req_op_e op);
    return (op == AXL_OP_WRITE) || (op == AXL_OP_ATOMIC);
  endfunction

  iq_entry_t                              iq_in;
  iq_entry_t                              iq_head;
  logic                                   iq_empty;
  logic                                   iq_full;
  logic [$clog2(AXL_BANK_IQ_DEPTH+1)-1:0] iq_count;
  logic                                   credit_q;
  axl_req_t                               rq_head_req;
  logic                                   rq_valid;
  logic [RqCntW-1:0]                      rq_count;
  logic [RqCntW-1:0]                      rq_wb_older;
  logic [AgeW-1:0]                        rq_head_age;
  axl_bank_ue_t                           rq_head_ue;
  logic [AgeW-1:0]                        age_q;
  logic                                   replay_room;
  int                                     pw_room;      // partition waits in their own room
  logic [RqCntW-1:0]                      pw_count;
  logic [RqCntW-1:0]                      pw_next;
  logic [AXL_MAX_PARTS-1:0]               stop_q;
  axl_bw_class_e                          rq_head_class;
  axl_bw_class_e                          dem_class;
  logic                                   dem_first;    // demand head of a higher class
  logic                                   rq_old;
  logic                                   gnt_rq;
  logic                                   gnt_drain;
  logic                                   gnt_dem;
  logic                                   gnt_pf;
  axl_req_t                               pf_as_req;

  // ---------------------------------------------------------------------------------------------
  // Demand input queue and its credit return
  // ---------------------------------------------------------------------------------------------
  assign iq_in = '{req: req_i};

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

  // ---------------------------------------------------------------------------------------------
  // Replay queue
  // ---------------------------------------------------------------------------------------------
  axl_replay_q #(
    .Depth(RqPhys),
    .AgeW (AgeW)
  ) u_rq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (rq_push_i),
    .push_req_i  (rq_push_req_i),
    .push_age_i  (rq_push_age_i),
    .push_wait_i (rq_push_wait_i),
    .push_ue_i   (rq_push_ue_i),
    .push2_i     (rq_retry_i),
    .push2_req_i (rq_retry_req_i),
    .push2_age_i (rq_retry_age_i),
    .push2_ue_i  (rq_retry_ue_i),
    .pop_i       (gnt_rq),
    .valid_o     (rq_valid),
    .head_req_o  (rq_head_req),
    .head_age_o  (rq_head_age),
    .head_ue_o   (rq_head_ue),
    .count_o     (rq_count),
    .cur_age_i   (age_q),
    .old_o       (rq_old),
    .match_la_i  (rq_match_la_i),
    .match_age_i (rq_match_age_i),
    .match_o     (rq_match_o),
    .evt_mshr_i     (evt_mshr_i),
    .evt_slot_i     (evt_slot_i),
    .evt_fill_i     (evt_fill_i),
    .evt_fill_la_i  (evt_fill_la_i),
    .evt_fill_err_i (evt_fill_err_i),
    .evt_fill_resp_i(evt_fill_resp_i),
    .evt_wb_i       (evt_wb_i),
    .evt_wmb_i      (evt_wmb_i),
    .evt_unlock_i   (evt_unlock_i),
    .evt_unlock_la_i(evt_unlock_la_i),
    .evt_quota_i    (evt_quota_i),
    .evt_pwr_i      (evt_pwr_i),
    .bw_state_i     (bw_state_i),
    .head_class_o   (rq_head_class),
    .pw_count_o     (pw_count),
    .pw_next_o      (pw_next),
    .wb_wait_o      (rq_wb_wait_o),
    .wb_older_o     (rq_wb_older),
    .pop_wb_o       (rq_pop_wb_o),
    .fl_at_i        (fl_at_i),
    .fl_la_i        (fl_la_i),
    .fl_age_i       (fl_age_i)
  );

  // The count of older replays parked for an eviction entry is compared with the entries left
  // (at most the tracker depth), on the width of a tracker count.
  `AXL_ELAB_CHECK(g_chk_wb_older_w, RqCntW <= AXL_WB_TRK_IDX_W + 1,
                  "axl_bank_s0: replay queue too deep for the eviction entry count")
  assign rq_wb_older_o = (AXL_WB_TRK_IDX_W + 1)'(rq_wb_older);

  // A new demand request may replay at S2 or be retried from S4: the queue must hold every
  // demand op in S1 and S2 and every one in S3 and S4 that may still be retried. Up to
  // AXL_BW_HOLD_ROOM entries parked on partition waits use the room kept for them, so they
  // leave the demand depth to the other partitions; more of them take demand room. Either way
  // every entry counts against the physical depth, so a push always finds an entry.
  assign pw_room     = (int'(pw_count) < int'(AXL_BW_HOLD_ROOM)) ? int'(pw_count)
                                                                  : int'(AXL_BW_HOLD_ROOM);
  assign replay_room = ((int'(rq_count) + int'(s1_kind_i == AXL_BANK_OP_REQ)
                        + int'(s2_kind_i == AXL_BANK_OP_REQ) + int'(rq_late_i))
                        < (int'(RqDepth) + pw_room)) && !rq_old;

  // Stop toward the request crossbar: while AXL_BW_STOP_AT partition waits are parked here (a
  // push of this cycle counted), a held or at-quota partition gets no further request granted
  // to this bank. At most the two input queue credits and the operations in S0 and S1 are then
  // still on their way, so the waits stay within the room kept for them.
  always_ff @(posedge clk_i or negedge rst_ni) begin : stop_reg
    if (!rst_ni) begin
      stop_q <= '0;
    end else begin
      stop_q <= (int'(pw_next) >= int'(AXL_BW_STOP_AT)) ? (bw_state_i.hold | at_quota_i) : '0;
    end
  end
  assign bw_stop_o = stop_q;

  // Priority among demand: the input queue head goes ahead of the offered replay only when its
  // partition's regulation class is higher (boosted over normal over demoted).
  assign dem_class = axl_bw_class(bw_state_i.boost, bw_state_i.demote, iq_head.req.part);
  assign dem_first = !iq_empty && (dem_class > rq_head_class);

  // ---------------------------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------------------------
  axl_bank_s0_arb u_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_i   (init_done_i),
    .rd_slot_i     (rd_slot_i),
    .ack_slot_i    (ack_slot_i),
    .replay_room_i (replay_room),
    .dem_first_i   (dem_first),
    .mshr_valid_i  (mop_valid_i),
    .mshr_fill_i   (mop_i.kind == AXL_MOP_FILL),
    .rq_valid_i    (rq_valid),
    .rq_need_rd_i  (need_rd(rq_head_req.op, axl_atop_type(rq_head_req.atop))),
    .rq_need_ack_i (need_ack(rq_head_req.op)),
    .drain_valid_i (wmb_full_i && (s1_kind_i != AXL_BANK_OP_DRAIN)
                    && (s2_kind_i != AXL_BANK_OP_DRAIN)),
    .mnt_valid_i   (mnt_valid_i),
    .dem_valid_i   (!iq_empty),
    .dem_need_rd_i (need_rd(iq_head.req.op, axl_atop_type(iq_head.req.atop))),
    .dem_need_ack_i(need_ack(iq_head.req.op)),
    .pf_valid_i    (pf_offer_i),
    .scrub_valid_i (scrub_valid_i),
    .gnt_mshr_o    (gnt_mshr_o),
    .gnt_rq_o      (gnt_rq),
    .gnt_drain_o   (gnt_drain),
    .gnt_mnt_o     (gnt_mnt_o),
    .gnt_dem_o     (gnt_dem),
    .gnt_pf_o      (gnt_pf),
    .gnt_scrub_o   (gnt_scrub_o)
  );

  assign gnt_pf_o = gnt_pf;

  always_comb begin : pf_request
    pf_as_req       = '0;
    pf_as_req.op    = AXL_OP_READ;
    pf_as_req.la    = pf_offer_req_i.la;
    pf_as_req.part  = pf_offer_req_i.part;
    pf_as_req.hint  = AXL_HINT_DEFAULT;
    pf_as_req.alloc = 1'b1;
  end

  // Operation record of the granted source, with the response slot it reserves.
  always_comb begin : s0_select
    s0_op_o = '0;
    if (gnt_mshr_o) begin
      s0_op_o.kind     = (mop_i.kind == AXL_MOP_FILL) ? AXL_BANK_OP_FILL : AXL_BANK_OP_FWD;
      s0_op_o.mshr     = mop_i.mshr;
      s0_op_o.tgt      = mop_i.tgt;
      s0_op_o.half     = mop_i.half;
      s0_op_o.rd_resv  = (mop_i.kind == AXL_MOP_FWD);
    end else if (gnt_rq) begin
      s0_op_o.kind     = AXL_BANK_OP_REQ;
      s0_op_o.replayed = 1'b1;
      s0_op_o.ue       = rq_head_ue;
      s0_op_o.age      = rq_head_age;
      s0_op_o.req      = rq_head_req;
      s0_op_o.rd_resv  = need_rd(rq_head_req.op, axl_atop_type(rq_head_req.atop));
      s0_op_o.ack_resv = need_ack(rq_head_req.op);
    end else if (gnt_dem) begin
      s0_op_o.kind     = AXL_BANK_OP_REQ;
      s0_op_o.req      = iq_head.req;
      s0_op_o.age      = age_q;
      s0_op_o.rd_resv  = need_rd(iq_head.req.op, axl_atop_type(iq_head.req.atop));
      s0_op_o.ack_resv = need_ack(iq_head.req.op);
    end else if (gnt_pf) begin
      s0_op_o.kind = AXL_BANK_OP_PF;
      s0_op_o.req  = pf_as_req;
    end else if (gnt_drain) begin
      s0_op_o.kind = AXL_BANK_OP_DRAIN;
    end else if (gnt_mnt_o) begin
      s0_op_o.kind   = AXL_BANK_OP_MNT;
      s0_op_o.mnt    = mnt_op_i;
      s0_op_o.req.la = mnt_la_i;
      // the partition of the operation's write-backs (AWUSER)
      s0_op_o.req.part = mnt_op_i.part;
    end else if (gnt_scrub_o) begin
      // a scrub is a maintenance operation of the scrub kind on its set and way
      s0_op_o.kind     = AXL_BANK_OP_MNT;
      s0_op_o.mnt.kind = AXL_BANK_MNT_SCRUB;
      s0_op_o.mnt.sel  = AXL_MNT_BY_WAY;
      s0_op_o.mnt.set  = scrub_i.set;
      s0_op_o.mnt.way  = scrub_i.way;
      s0_op_o.req.la   = scrub_la(scrub_i.set);
    end
  end

  // The queue fill level is not needed: credits bound it.
  logic unused_iq_count;
  assign unused_iq_count = ^iq_count;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_iq_no_overflow, req_valid_i |-> !iq_full, clk_i, rst_ni)
  `AXL_ASSERT(a_rq_no_overflow,
              (int'(rq_count) + int'(rq_push_i) + int'(rq_retry_i) - int'(gnt_rq)) <= int'(RqPhys),
              clk_i, rst_ni)
  // a stop only for partitions that are held or at their quota
  `AXL_ASSERT(a_stop_reason, (bw_stop_o & ~($past(bw_state_i.hold) | $past(at_quota_i))) == '0,
              clk_i, rst_ni)
  `AXL_ASSERT(a_no_issue_before_init, !init_done_i |-> (s0_op_o.kind == AXL_BANK_OP_NONE), clk_i,
              rst_ni)
  `AXL_ASSERT_ONEHOT0(a_one_grant, {gnt_mshr_o, gnt_rq, gnt_drain, gnt_mnt_o, gnt_dem, gnt_pf,
                                    gnt_scrub_o}, clk_i, rst_ni)
  `AXL_ASSERT(a_dem_from_queue, gnt_dem |-> !iq_empty, clk_i, rst_ni)
  `AXL_ASSERT(a_rq_from_queue, gnt_rq |-> rq_valid, clk_i, rst_ni)
  // Valid/ready sources hold valid and payload until their grant (the prefetch input's rule is
  // checked in its admission).
  `AXL_ASSERT(a_mop_hold, mop_valid_i && !gnt_mshr_o |=> mop_valid_i && $stable(mop_i), clk_i,
              rst_ni)

endmodule
