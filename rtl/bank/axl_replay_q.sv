// -----------------------------------------------------------------------------------------------
// axl_replay_q -- replay queue of the bank pipeline, with wake-up.
// Function : Depth entries of demand requests (command, age stamp, flags) that met a hazard or a
//            resource shortage in S2, each parked until its event (MSHR or target slot freed,
//            FILL of its line, eviction entry released, merge buffer drain, line unlocked,
//            partition no longer held or window start, MSHR of its partition freed, or none)
//            and until every older entry of its line has left; ready ones are offered
//            round-robin, highest regulation class first; partition waits are counted for S0.
//            Entries older than the S2 operation are matched with its line; those parked for an
//            eviction entry older than the S1 operation are counted (wb_older_o, registered).
//            old_o stops S0 stamping near stamp ambiguity. A second push port takes retries from
//            S4 (next-cycle event). An entry is not offered while an older replayed atomic of its
//            line is in S1 or S2 (a registered hold). A failed FILL flags its line's atomics.
// Latency  : a push is offered the cycle after at the earliest; an event wakes its entries for
//            the next cycle (an event in the push cycle counts); the match is combinational.
// Handshake: push only into a free entry (S0 keeps room for each demand operation in S1 and S2
//            and each in S3 and S4 that may be retried) and only of the matched S2 operation;
//            pop only the offered entry (head_* valid while valid_o).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_replay_q
  import axl_pkg::*;
  import axl_bank_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter int unsigned Depth = 8,
  parameter int unsigned AgeW  = 12
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // push from S2
  input  logic                         push_i,
  input  axl_req_t                     push_req_i,
  input  logic [AgeW-1:0]              push_age_i,
  input  axl_bank_wait_e               push_wait_i,
  input  axl_bank_ue_t                 push_ue_i,
  // push from S4: a read or atomic retried on uncorrectable data (waits for nothing)
  input  logic                         push2_i,
  input  axl_req_t                     push2_req_i,
  input  logic [AgeW-1:0]              push2_age_i,
  input  axl_bank_ue_t                 push2_ue_i,
  // offered entry to S0
  input  logic                         pop_i,
  output logic                         valid_o,
  output axl_req_t                     head_req_o,
  output logic [AgeW-1:0]              head_age_o,
  output axl_bank_ue_t                 head_ue_o,
  output logic [$clog2(Depth+1)-1:0]   count_o,
  // age stamp counter of S0, and the stamp-range guard
  input  logic [AgeW-1:0]              cur_age_i,
  output logic                         old_o,
  // line match against the operation in S2
  input  logic [AXL_LA_W-1:0]          match_la_i,
  input  logic [AgeW-1:0]              match_age_i,
  output logic                         match_o,
  // wake-up events (one-cycle pulses)
  input  logic                         evt_mshr_i,     // an MSHR was freed
  input  logic                         evt_slot_i,     // a read target slot was freed
  input  logic                         evt_fill_i,     // a FILL wrote line evt_fill_la_i
  input  logic [AXL_LA_W-1:0]          evt_fill_la_i,
  input  logic                         evt_fill_err_i, // that FILL's refill failed downstream
  input  axl_resp_e                    evt_fill_resp_i,
  input  logic                         evt_wb_i,       // an eviction data slot or tracker freed
  input  logic                         evt_wmb_i,      // a merge buffer entry drained
  input  logic                         evt_unlock_i,   // line evt_unlock_la_i was unlocked
  input  logic [AXL_LA_W-1:0]          evt_unlock_la_i,
  input  logic [AXL_MAX_PARTS-1:0]     evt_quota_i,    // an MSHR of the partition was freed
  input  logic                         evt_pwr_i,      // a way returned to ON (way power)
  // regulation state: holds and the window start (partition waits), priority classes
  input  axl_bw_state_t                bw_state_i,
  output axl_bw_class_e                head_class_o,   // class of the offered entry
  output logic [$clog2(Depth+1)-1:0]   pw_count_o,     // entries parked on partition waits
  output logic [$clog2(Depth+1)-1:0]   pw_next_o,      // ... at the next edge
  output logic                         wb_wait_o,      // an entry waits for an eviction entry
  output logic [$clog2(Depth+1)-1:0]   wb_older_o,     // ... older than S1's (registered)
  output logic                         pop_wb_o,       // the popped entry waited for one
  // replayed atomics in S1 and S2 (index 0 and 1; S2's only checks the registered hold)
  input  logic [1:0]                   fl_at_i,
  input  logic [1:0][AXL_LA_W-1:0]     fl_la_i,
  input  logic [1:0][AgeW-1:0]         fl_age_i
);

  localparam int unsigned IdxW = axl_w(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam logic [AgeW-1:0] AgeLimit = AgeW'((1 << (AgeW - 1)) - 64);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 3, "axl_replay_q: Depth must cover S0 to S2")
  `AXL_ELAB_CHECK(g_chk_age, AgeW >= 8, "axl_replay_q: age stamp too narrow")

  typedef logic [Depth-1:0] rq_vec_t;

  // Control (reset)
  rq_vec_t                 valid_q;
  rq_vec_t                 valid_d;
  rq_vec_t                 ready_q;     // its event has happened
  rq_vec_t                 ready_d;
  rq_vec_t [Depth-1:0]     pred_q;      // older entries of the same line still queued
  rq_vec_t [Depth-1:0]     pred_d;
  logic [CntW-1:0]         count_q;
  // Datapath (written at push). A write's line stays in its landing slot (req.land), which
  // stays held while the entry waits.
  axl_req_t                req_q   [Depth];
  logic [AgeW-1:0]         age_q   [Depth];
  axl_bank_wait_e          wait_q  [Depth];
  axl_bank_ue_t            ue_q    [Depth];

  rq_vec_t                 la_hit;
  rq_vec_t                 la_hit2;     // older entries of the line of the S4 push
  rq_vec_t                 la_yng2;     // younger entries of that line: they wait for it
  rq_vec_t                 la_yng;      // younger entries of the line of the S2 operation
  rq_vec_t                 wb_old;      // entries parked for an eviction entry, older than
                                        // the operation in S1
  logic [CntW-1:0]         wb_old_cnt;
  logic [CntW-1:0]         wb_older_q;
  rq_vec_t                 fl_hold;     // an older atomic of the entry's line is in S1 or S2
  rq_vec_t                 push2_oh;
  logic [IdxW-1:0]         free2_idx;
  logic                    free2_any;
  logic                    push2_first; // the S4 push is older than the S2 push, same line
  rq_vec_t                 wake;
  rq_vec_t                 elig;
  rq_vec_t                 gnt;
  rq_vec_t                 push_oh;
  rq_vec_t                 pop_oh;
  rq_vec_t                 old_vec;
  logic [IdxW-1:0]         gnt_idx;
  logic                    gnt_valid;
  logic [IdxW-1:0]         free_idx;
  logic                    free_any;
  logic                    push_wake;
  rq_vec_t                 fill_mark;   // a queued atomic whose line's refill failed
  logic                    push_mark;   // the S2 push is such an atomic
  axl_bank_ue_t            push_ue;

  // Distance of each entry's stamp behind the counter (the demotion age and the range guard)
  logic [AgeW-1:0] age_behind[Depth];
  always_comb begin : age_distance
    for (int e = 0; e < int'(Depth); e++) begin
      age_behind[e] = cur_age_i - age_q[e];
    end
  end

  // Event of a wait kind for a line. A partition wait ends when its partition is no longer held
  // (or a window starts) or when an MSHR of its partition is freed (quota).
  function automatic logic woken(axl_bank_wait_e w, logic [AXL_LA_W-1:0] la, logic mshr, logic slot,
                                 logic fill, logic [AXL_LA_W-1:0] fill_la, logic wb, logic wmb,
                                 logic unlock, logic [AXL_LA_W-1:0] unlock_la,
                                 logic [AXL_PART_W-1:0] part, logic [AXL_MAX_PARTS-1:0] hold,
                                 logic win_start, logic [AXL_MAX_PARTS-1:0] quota, logic pwr);
    case (w)
      AXL_WAIT_MSHR:  return mshr;
      AXL_WAIT_SLOT:  return slot || mshr;
      AXL_WAIT_FILL:  return fill && (fill_la == la);
      AXL_WAIT_WB:    return wb;
      AXL_WAIT_WMB:   return wmb;
      AXL_WAIT_LOCK:  return unlock && (unlock_la == la);
      AXL_WAIT_WIN:   return win_start || !hold[part];
      AXL_WAIT_QUOTA: return quota[part];
      AXL_WAIT_PWR:   return pwr;
      default:        return 1'b1;  // NONE, ORDER
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Line match of the S2 operation: valid entries of its line with an older age stamp
  // ---------------------------------------------------------------------------------------------
  // The S2 push is the operation of the line match (asserted), so one compare per entry gives
  // both its older entries (the match) and its younger ones (they wait for it when it is pushed).
  always_comb begin : line_match
    for (int e = 0; e < int'(Depth); e++) begin
      logic [AgeW-1:0] diff;
      logic            same;
      diff      = match_age_i - age_q[e];
      same      = valid_q[e] && (req_q[e].la == match_la_i);
      la_hit[e] = same && (diff != '0) && !diff[AgeW-1];
      la_yng[e] = same && diff[AgeW-1];
    end
  end
  assign match_o = |la_hit;

  // Entries parked for an eviction entry with an age stamp older than the operation in S1,
  // counted and registered: in the next cycle that operation is in S2 and leaves them the
  // entries they wait for (axl_bank_wb_share), so a younger demand operation never takes the
  // entry an older one waits for. The count then includes the entry popped in this cycle (in S1
  // next cycle) and not the S2 push of this cycle (S2 adds it, registered beside this count).
  always_comb begin : wb_older_match
    for (int e = 0; e < int'(Depth); e++) begin
      logic [AgeW-1:0] diff;
      diff      = fl_age_i[0] - age_q[e];
      wb_old[e] = valid_q[e] && (wait_q[e] == AXL_WAIT_WB) && (diff != '0) && !diff[AgeW-1];
    end
  end

  axl_popcount #(
    .N(Depth)
  ) u_wb_old_cnt (
    .vec_i  (wb_old),
    .count_o(wb_old_cnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : wb_older_reg
    if (!rst_ni) begin
      wb_older_q <= '0;
    end else begin
      wb_older_q <= wb_old_cnt;
    end
  end
  assign wb_older_o = wb_older_q;

  always_comb begin : line_match2
    for (int e = 0; e < int'(Depth); e++) begin
      logic [AgeW-1:0] diff;
      diff       = push2_age_i - age_q[e];
      la_hit2[e] = valid_q[e] && (req_q[e].la == push2_req_i.la) && (diff != '0) && !diff[AgeW-1];
      la_yng2[e] = valid_q[e] && (req_q[e].la == push2_req_i.la) && diff[AgeW-1];
    end
  end

  // Older replayed atomics of an entry's line in S1 and S2, registered: every replayed operation
  // comes from this queue, so the one entering S1 is the entry popped now, and an entry's older
  // entries of its line are its predecessor bits (or, for an entry pushed now, the line match of
  // its push). The operation in S1 moves to S2 at the next edge; an entry pushed now compares
  // its line with the operation in S1 (registers on both sides). Compared with S1 and S2 in the
  // offer cycle, the hold sat on the path from the S2 record through the offer and the S0 grant
  // into the response reservations and the scrubber.
  rq_vec_t fl1_q;        // an older replayed atomic of the entry's line is in S1
  rq_vec_t fl1_d;
  rq_vec_t fl2_q;        // ... in S2
  rq_vec_t fl2_d;
  rq_vec_t at_pop;       // the popped entry, if it is an atomic (it enters S1 next)
  logic    s1_push_at;   // the operation in S1 is an older replayed atomic of the S2 push's line
  logic    s1_push2_at;  // ... of the S4 push's line

  always_comb begin : atomic_pop
    for (int e = 0; e < int'(Depth); e++) begin
      at_pop[e] = pop_oh[e] && (req_q[e].op == AXL_OP_ATOMIC);
    end
  end

  always_comb begin : s1_push_order
    logic [AgeW-1:0] diff;
    logic [AgeW-1:0] diff2;
    diff        = push_age_i - fl_age_i[0];
    diff2       = push2_age_i - fl_age_i[0];
    s1_push_at  = fl_at_i[0] && (fl_la_i[0] == push_req_i.la) && (diff != '0) && !diff[AgeW-1];
    s1_push2_at = fl_at_i[0] && (fl_la_i[0] == push2_req_i.la) && (diff2 != '0)
               && !diff2[AgeW-1];
  end

  always_comb begin : in_flight_next
    for (int e = 0; e < int'(Depth); e++) begin
      fl1_d[e] = (pred_q[e] & at_pop) != '0;
      fl2_d[e] = fl1_q[e];
      if (push2_oh[e]) begin
        fl1_d[e] = (la_hit2 & at_pop) != '0;
        fl2_d[e] = s1_push2_at;
      end
      if (push_oh[e]) begin
        fl1_d[e] = (la_hit & at_pop) != '0;
        fl2_d[e] = s1_push_at;
      end
    end
  end

  assign fl_hold = fl1_q | fl2_q;

  always_comb begin : push_pair_order
    logic [AgeW-1:0] diff;
    diff        = push_age_i - push2_age_i;
    push2_first = push2_i && (push2_req_i.la == push_req_i.la) && (diff != '0) && !diff[AgeW-1];
  end

  // ---------------------------------------------------------------------------------------------
  // Wake-up, eligibility and the offered entry
  // ---------------------------------------------------------------------------------------------
  always_comb begin : wake_vec
    for (int e = 0; e < int'(Depth); e++) begin
      wake[e] = woken(wait_q[e], req_q[e].la, evt_mshr_i, evt_slot_i, evt_fill_i, evt_fill_la_i,
                      evt_wb_i, evt_wmb_i, evt_unlock_i, evt_unlock_la_i, req_q[e].part,
                      bw_state_i.hold, bw_state_i.win_start, evt_quota_i, evt_pwr_i);
      elig[e] = valid_q[e] && ready_q[e] && (pred_q[e] == '0) && !fl_hold[e];
    end
  end

  assign push_wake = woken(
    push_wait_i,
    push_req_i.la,
    evt_mshr_i,
    evt_slot_i,
    evt_fill_i,
    evt_fill_la_i,
    evt_wb_i,
    evt_wmb_i,
    evt_unlock_i,
    evt_unlock_la_i,
    push_req_i.part,
    bw_state_i.hold,
    bw_state_i.win_start,
    evt_quota_i,
    evt_pwr_i
  );

  // A failed FILL of a line flags the atomics of that line: the line is not allocated, so each
  // of them would otherwise miss and fetch it again for as long as memory fails the refill.
  always_comb begin : fill_error_mark
    for (int e = 0; e < int'(Depth); e++) begin
      fill_mark[e] = evt_fill_i && evt_fill_err_i && valid_q[e]
                  && (req_q[e].op == AXL_OP_ATOMIC) && (req_q[e].la == evt_fill_la_i);
    end
  end

  assign push_mark = evt_fill_i && evt_fill_err_i && (push_req_i.op == AXL_OP_ATOMIC)
                  && (push_req_i.la == evt_fill_la_i);

  always_comb begin : push_flags
    push_ue = push_ue_i;
    if (push_mark) begin
      push_ue.fill_err  = 1'b1;
      push_ue.fill_resp = evt_fill_resp_i;
    end
  end

  // Regulation priority among the woken entries: the highest class present is offered first.
  // The class of an entry is registered from the state and its partition (a cycle behind the
  // state, a priority hint only), so that the offer path does not grow. A demoted entry that
  // AXL_BW_DEMOTE_AGE younger demand requests have passed (age stamps) is offered as a normal
  // one: a soft limit lowers priority and never starves a miss waiting for an MSHR.
  rq_vec_t cls_boost_q;
  rq_vec_t cls_normal_q;  // not demoted, or demoted and passed by enough younger requests
  rq_vec_t elig_cls;
  rq_vec_t passed;

  always_comb begin : demote_age
    for (int e = 0; e < int'(Depth); e++) begin
      passed[e] = age_behind[e] >= AgeW'(AXL_BW_DEMOTE_AGE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : class_regs
    if (!rst_ni) begin
      cls_boost_q  <= '0;
      cls_normal_q <= '1;
    end else begin
      for (int e = 0; e < int'(Depth); e++) begin
        cls_boost_q[e]  <= valid_q[e] && bw_state_i.boost[req_q[e].part];
        cls_normal_q[e] <= !valid_q[e] || !bw_state_i.demote[req_q[e].part] || passed[e];
      end
    end
  end

  always_comb begin : class_mask
    if ((elig & cls_boost_q) != '0) begin
      elig_cls = elig & cls_boost_q;
    end else if ((elig & cls_normal_q) != '0) begin
      elig_cls = elig & cls_normal_q;
    end else begin
      elig_cls = elig;
    end
  end

  always_comb begin : head_class
    if (cls_boost_q[gnt_idx]) begin
      head_class_o = AXL_BW_CLASS_BOOSTED;
    end else if (cls_normal_q[gnt_idx]) begin
      head_class_o = AXL_BW_CLASS_NORMAL;
    end else begin
      head_class_o = AXL_BW_CLASS_DEMOTED;
    end
  end

  axl_rr_arb #(
    .N(Depth)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (elig_cls),
    .advance_i(pop_i),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (gnt_valid)
  );

  assign valid_o      = gnt_valid;
  assign head_req_o   = req_q[gnt_idx];
  assign head_age_o   = age_q[gnt_idx];
  assign head_ue_o    = ue_q[gnt_idx];
  assign count_o      = count_q;

  // The S2 push takes the lowest free entry and the S4 push the highest, so that neither index
  // waits for the other push (S0 keeps room for both, so they differ when both push).
  rq_vec_t          free_rev;
  logic [IdxW-1:0]  free2_rev_idx;

  axl_prio_enc #(
    .N(Depth)
  ) u_free_enc (
    .req_i  (~valid_q),
    .idx_o  (free_idx),
    .valid_o(free_any)
  );

  always_comb begin : free_reverse
    for (int e = 0; e < int'(Depth); e++) begin
      free_rev[e] = !valid_q[Depth-1-e];
    end
  end

  axl_prio_enc #(
    .N(Depth)
  ) u_free2_enc (
    .req_i  (free_rev),
    .idx_o  (free2_rev_idx),
    .valid_o(free2_any)
  );

  assign free2_idx = IdxW'(Depth - 1) - free2_rev_idx;

  always_comb begin : decode2
    for (int e = 0; e < int'(Depth); e++) begin
      push2_oh[e] = push2_i && (free2_idx == IdxW'(e));
    end
  end

  always_comb begin : decode
    for (int e = 0; e < int'(Depth); e++) begin
      push_oh[e] = push_i && (free_idx == IdxW'(e));
      pop_oh[e]  = pop_i && gnt[e];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : state_next
    for (int e = 0; e < int'(Depth); e++) begin
      valid_d[e] = valid_q[e] && !pop_oh[e];
      ready_d[e] = ready_q[e] || wake[e];
      pred_d[e]  = (pred_q[e] & ~pop_oh) | (la_yng2[e] ? push2_oh : '0)
                 | (la_yng[e] ? push_oh : '0);
      if (push2_oh[e]) begin
        valid_d[e] = 1'b1;
        ready_d[e] = 1'b1;
        pred_d[e]  = la_hit2 & ~pop_oh;
      end
      if (push_oh[e]) begin
        valid_d[e] = 1'b1;
        ready_d[e] = push_wake;
        pred_d[e]  = (la_hit & ~pop_oh) | (push2_first ? push2_oh : '0);
      end
    end
  end

  // Entries parked on a partition wait (held partition, MSHR quota), counted apart: their room
  // is kept beside the demand depth (axl_bank_s0).
  logic [CntW-1:0] pw_cnt_q;
  logic [CntW-1:0] pw_cnt_d;
  logic            pw_push;
  logic            pw_pop;

  assign pw_push  = push_i && axl_bank_part_wait(push_wait_i);
  assign pw_pop   = pop_i && axl_bank_part_wait(wait_q[gnt_idx]);
  assign pw_cnt_d = pw_cnt_q + CntW'(pw_push) - CntW'(pw_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q  <= '0;
      ready_q  <= '0;
      pred_q   <= '0;
      count_q  <= '0;
      pw_cnt_q <= '0;
      fl1_q    <= '0;
      fl2_q    <= '0;
    end else begin
      valid_q  <= valid_d;
      ready_q  <= ready_d;
      pred_q   <= pred_d;
      fl1_q    <= fl1_d;
      fl2_q    <= fl2_d;
      count_q  <= count_q + CntW'(push_i) + CntW'(push2_i) - CntW'(pop_i);
      pw_cnt_q <= pw_cnt_d;
    end
  end

  assign pw_count_o = pw_cnt_q;
  assign pw_next_o  = pw_cnt_d;

  // Entries parked for an eviction entry (woken or not): the demand class's claim on the last
  // free one (axl_bank_wb_share).
  rq_vec_t wb_vec;
  always_comb begin : wb_wait_vec
    for (int e = 0; e < int'(Depth); e++) begin
      wb_vec[e] = valid_q[e] && (wait_q[e] == AXL_WAIT_WB);
    end
  end
  assign wb_wait_o = |wb_vec;
  assign pop_wb_o  = pop_i && wb_vec[gnt_idx];

  always_ff @(posedge clk_i) begin : data_regs
    for (int e = 0; e < int'(Depth); e++) begin
      if (push_oh[e]) begin
        req_q[e]   <= push_req_i;
        age_q[e]   <= push_age_i;
        wait_q[e]  <= push_wait_i;
        ue_q[e]    <= push_ue;
      end else if (push2_oh[e]) begin
        req_q[e]   <= push2_req_i;
        age_q[e]   <= push2_age_i;
        wait_q[e]  <= AXL_WAIT_NONE;
        ue_q[e]    <= push2_ue_i;
      end else if (fill_mark[e]) begin
        ue_q[e].fill_err  <= 1'b1;
        ue_q[e].fill_resp <= evt_fill_resp_i;
      end
    end
  end

  // Age stamps of waiting entries stay within half the stamp range of the counter.
  always_comb begin : age_guard
    for (int e = 0; e < int'(Depth); e++) begin
      old_vec[e] = valid_q[e] && (age_behind[e] >= AgeLimit);
    end
  end
  assign old_o = |old_vec;

  // The quotas act at the S2 decision.
  logic unused_bw_state;
  assign unused_bw_state = ^bw_state_i.mshr_quota;

  `AXL_ASSERT(a_push_is_matched,
              push_i |-> (push_req_i.la == match_la_i) && (push_age_i == match_age_i), clk_i,
              rst_ni)
  `AXL_ASSERT(a_no_push_full, push_i |-> free_any, clk_i, rst_ni)
  `AXL_ASSERT(a_no_push2_full, push2_i |-> free2_any, clk_i, rst_ni)
  `AXL_ASSERT(a_two_pushes_apart, push_i && push2_i |-> free_idx != free2_idx, clk_i, rst_ni)
  `AXL_ASSERT(a_push2_retried, push2_i |-> push2_ue_i.retry && !push2_ue_i.fill_err, clk_i, rst_ni)
  // a failed refill carries an error response
  logic fill_resp_err;
  assign fill_resp_err = (evt_fill_resp_i == AXL_RESP_SLVERR)
                      || (evt_fill_resp_i == AXL_RESP_DECERR);
  `AXL_ASSERT(a_fill_err_resp, evt_fill_i && evt_fill_err_i |-> fill_resp_err, clk_i, rst_ni)
  `AXL_ASSERT(a_no_pop_empty, pop_i |-> valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_count_range, count_q <= CntW'(Depth), clk_i, rst_ni)
  `AXL_ASSERT(a_count_matches, $countones(valid_q) == int'(count_q), clk_i, rst_ni)
  // the partition-wait count is that of the valid entries parked on a partition wait
  rq_vec_t pw_vec;
  always_comb begin : pw_vector
    for (int e = 0; e < int'(Depth); e++) begin
      pw_vec[e] = valid_q[e] && axl_bank_part_wait(wait_q[e]);
    end
  end
  `AXL_ASSERT(a_pw_count_matches, $countones(pw_vec) == int'(pw_cnt_q), clk_i, rst_ni)
  `AXL_ASSERT(a_pw_within, pw_cnt_q <= count_q, clk_i, rst_ni)
  // The registered hold is the compare of every waiting entry with the replayed atomics in S1
  // and S2 (an older one of its line).
  rq_vec_t fl_now;
  always_comb begin : in_flight_compare
    for (int e = 0; e < int'(Depth); e++) begin
      fl_now[e] = 1'b0;
      for (int f = 0; f < 2; f++) begin
        logic [AgeW-1:0] diff;
        diff = age_q[e] - fl_age_i[f];
        if (fl_at_i[f] && (fl_la_i[f] == req_q[e].la) && (diff != '0) && !diff[AgeW-1]) begin
          fl_now[e] = 1'b1;
        end
      end
    end
  end
  `AXL_ASSERT(a_fl_hold_matches, (fl_now & valid_q) == (fl_hold & valid_q), clk_i, rst_ni)
  // The registered count of older entries parked for an eviction entry, as S2 completes it with
  // its own push of the last cycle, is the count against the S2 operation now, with the entry
  // popped in the last cycle (now in S1): the compare made a cycle early loses no entry.
`ifndef SYNTHESIS
  function automatic logic older_than(logic [AgeW-1:0] a, logic [AgeW-1:0] b);
    logic [AgeW-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[AgeW-1];
  endfunction
  logic            chk_push_wb_q;
  logic            chk_pop_wb_q;
  logic [AgeW-1:0] chk_push_age_q;
  logic [AgeW-1:0] chk_pop_age_q;
  rq_vec_t         wb_old_now;
  always_ff @(posedge clk_i or negedge rst_ni) begin : wb_older_chk_regs
    if (!rst_ni) begin
      chk_push_wb_q <= 1'b0;
      chk_pop_wb_q  <= 1'b0;
    end else begin
      chk_push_wb_q <= push_i && (push_wait_i == AXL_WAIT_WB);
      chk_pop_wb_q  <= pop_wb_o;
    end
  end
  always_ff @(posedge clk_i) begin : wb_older_chk_data
    chk_push_age_q <= push_age_i;
    chk_pop_age_q  <= age_q[gnt_idx];
  end
  always_comb begin : wb_older_now
    for (int e = 0; e < int'(Depth); e++) begin
      wb_old_now[e] = valid_q[e] && (wait_q[e] == AXL_WAIT_WB) && older_than(age_q[e], match_age_i);
    end
  end
  `AXL_ASSERT(a_wb_older_exact, int'(wb_older_q) + int'(chk_push_wb_q && older_than(
              chk_push_age_q, match_age_i)) == $countones(wb_old_now)
              + int'(chk_pop_wb_q && older_than(chk_pop_age_q, match_age_i)), clk_i, rst_ni)
`endif
  `AXL_ASSERT(a_offer_class, valid_o |-> elig_cls[gnt_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_offer_ready, valid_o |-> elig[gnt_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_age_in_range, valid_q[0] |-> ((cur_age_i - age_q[0]) < AgeW'(1 << (AgeW - 1))),
              clk_i, rst_ni)

endmodule
