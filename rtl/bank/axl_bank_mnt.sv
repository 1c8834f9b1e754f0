// -----------------------------------------------------------------------------------------------
// axl_bank_mnt -- maintenance source of a bank's S0: link, maintenance replay queue, done pulse.
// Function : offers S0 one maintenance operation: a woken entry of the maintenance replay queue
//            (lowest index first), else the operation on the link from the engine, the latter
//            only while the queue has room for it and for every maintenance operation in S1 and
//            S2 (so that a push from S2 always finds an entry). Parks the operations that S2
//            replays with the event they wait for (next cycle, an MSHR freed, an eviction slot
//            or tracker entry released); an event in the push cycle counts. Gives the tag read
//            address of the offered operation: the set of la (BY_LINE) or of set. Pulses
//            mnt_done_o the cycle after S4 of an operation's last pass. Queues the scrub
//            follow-ups (lines with an uncorrectable word found by a scrub, FixDepth entries),
//            offered first, one at a time from S0 to S2; a write or FILL of its line drops an
//            entry (fix_ok_o low in its S2). S0 takes a patrol scrub step only while a free
//            follow-up entry is left for it and for every scrub step in S1 to S4 (scrub_room_o),
//            so every uncorrectable line a scrub finds gets its follow-up.
// Latency  : an entry pushed is offered the cycle after at the earliest; mnt_done_o two edges
//            after the last pass leaves S3.
// Handshake: mnt link valid/ready, mnt_ready_o the S0 grant of a link operation (combinational
//            from gnt_i); push only with room (asserted).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_mnt
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter axl_cfg_t    Cfg   = AXL_CFG_GATEWAY,
  parameter int unsigned Depth    = 4,  // maintenance replay queue entries
  parameter int unsigned FixDepth = 2   // scrub follow-up entries
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // link from the maintenance engine (valid/ready)
  input  logic                mnt_valid_i,
  input  axl_mnt_op_t         mnt_op_i,
  output logic                mnt_ready_o,
  output logic                mnt_done_o,
  // an entry waits for an eviction entry (the share of the eviction entries at S2)
  output logic                wb_wait_o,
  // offered operation to the S0 arbiter, its grant, and its tag read line address
  output logic                src_valid_o,
  output axl_mnt_op_t         src_op_o,
  output logic [AXL_LA_W-1:0] src_la_o,
  input  logic                gnt_i,
  // maintenance operations in S1 and S2 (room)
  input  logic                s1_mnt_i,
  input  logic                s2_mnt_i,
  // replay push from S2 with its event
  input  logic                push_i,
  input  axl_mnt_op_t         push_op_i,
  input  axl_bank_wait_e      push_wait_i,
  // last pass of an operation in S3 (not replayed)
  input  logic                s3_last_i,
  // wake-up events (one-cycle pulses)
  input  logic                evt_mshr_i,  // an MSHR was freed
  input  logic                evt_wb_i,    // an eviction data slot or tracker entry was released
  // scrub follow-up: armed by S4 of a scrub, re-armed by its S2 after a hazard, dropped by a
  // change of the line
  input  logic                fix_arm_i,
  input  logic [AXL_LA_W-1:0] fix_arm_la_i,
  input  logic [AXL_WAY_IDX_W-1:0] fix_arm_way_i,
  input  logic                fix_s2_i,     // the follow-up is in S2 ...
  input  logic                fix_rearm_i,  // ... and replays (set hazard or tag error)
  input  logic                line_wr_i,    // a demand write or atomic of line_wr_la_i (S2)
  input  logic [AXL_LA_W-1:0] line_wr_la_i,
  input  logic                fill_i,       // a FILL of fill_la_i was performed (S3)
  input  logic [AXL_LA_W-1:0] fill_la_i,
  output logic                fix_ok_o,     // the follow-up in S2 may act on its line
  // patrol scrub steps: the S0 grant of one, and whether S0 may take one
  input  logic                scrub_gnt_i,
  output logic                scrub_room_o
);

  localparam int unsigned IdxW = axl_w(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned BankBits = axl_bank_bits(Cfg);
  localparam int unsigned SetW = axl_w(Cfg.sets_per_bank);

  localparam int unsigned FixIdxW = axl_w(FixDepth);
  localparam int unsigned FixCntW = $clog2(FixDepth + 1);
  localparam int unsigned ScrubLat = 4;  // S1 to S4: a scrub step arms its follow-up in S4
  localparam int unsigned ScrubCntW = $clog2(ScrubLat + 1);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 2, "axl_bank_mnt: Depth must cover S1 and S2")
  `AXL_ELAB_CHECK(g_chk_fix_depth, FixDepth >= 2,
                  "axl_bank_mnt: FixDepth below the specification's two follow-ups a bank")

  typedef logic [Depth-1:0] vec_t;

  // Control (reset)
  vec_t           valid_q;
  vec_t           valid_d;
  vec_t           ready_q;   // its event has happened
  vec_t           ready_d;
  axl_bank_wait_e wait_q [Depth];
  logic           s4_last_q;
  logic           done_q;
  // Datapath (written at push)
  axl_mnt_op_t    op_q   [Depth];

  logic [CntW-1:0] count;
  logic            room;
  logic [IdxW-1:0] free_idx;
  logic            free_any;
  logic [IdxW-1:0] rdy_idx;
  logic            rdy_any;
  logic            pop;
  logic            push_ready;
  // Scrub follow-ups: an entry is armed (waits for S0) or issued (S0 to S2, one entry at a
  // time), and dropped by a change of its line
  typedef logic [FixDepth-1:0] fix_vec_t;
  fix_vec_t                 fix_armed_q;
  fix_vec_t                 fix_armed_d;
  fix_vec_t                 fix_drop_q;
  fix_vec_t                 fix_drop_d;
  fix_vec_t                 fix_used;     // armed or issued
  fix_vec_t                 fix_used_d;
  fix_vec_t                 fix_hit;      // a change of the entry's line this cycle
  logic                     fix_issued_q;
  logic                     fix_issued_d;
  logic [FixIdxW-1:0]       fix_cur_q;    // the issued entry
  logic [FixIdxW-1:0]       fix_cur_d;
  logic [AXL_LA_W-1:0]      fix_la_q  [FixDepth];
  logic [AXL_WAY_IDX_W-1:0] fix_way_q [FixDepth];
  logic [FixIdxW-1:0]       fix_sel;      // lowest armed entry
  logic                     fix_sel_any;
  logic [FixIdxW-1:0]       fix_free;     // lowest unused entry
  logic                     fix_free_any;
  logic                     fix_offer;
  logic                     fix_load;
  logic                     fix_pop;
  axl_mnt_op_t              fix_op;
  logic [FixCntW-1:0]       fix_used_cnt;
  logic [ScrubLat-1:0]      scrub_hist_q;  // scrub steps granted 1 to ScrubLat cycles ago
  logic [ScrubCntW-1:0]     scrub_inflight;

  // verilator lint_off UNUSEDSIGNAL
  // Reason: the function selects the set field of a line address; the other bits are not used.
  function automatic logic [AXL_LA_W-1:0] set_la(logic [AXL_SET_IDX_W-1:0] set);
    logic [AXL_LA_W-1:0] la;
    la = '0;
    la[BankBits+:SetW] = set[SetW-1:0];
    return la;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // An event wakes the entries that wait for it; one that arrives in the push cycle counts.
  function automatic logic woken(axl_bank_wait_e ev, logic mshr, logic wb);
    return (ev == AXL_WAIT_NONE) || ((ev == AXL_WAIT_MSHR) && mshr) || ((ev == AXL_WAIT_WB) && wb);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Offer: a woken entry first (it is older than the link's operation)
  // ---------------------------------------------------------------------------------------------
  axl_popcount #(
    .N(Depth)
  ) u_count (
    .vec_i  (valid_q),
    .count_o(count)
  );

  axl_prio_enc #(
    .N(Depth)
  ) u_free_enc (
    .req_i  (~valid_q),
    .idx_o  (free_idx),
    .valid_o(free_any)
  );

  axl_prio_enc #(
    .N(Depth)
  ) u_rdy_enc (
    .req_i  (valid_q & ready_q),
    .idx_o  (rdy_idx),
    .valid_o(rdy_any)
  );

  // A follow-up is a scrub of kind BY_LINE of its line and way. It never enters the replay
  // queue (S2 re-arms it), so it needs no room there.
  always_comb begin : fix_operation
    fix_op      = '0;
    fix_op.kind = AXL_BANK_MNT_SCRUB;
    fix_op.sel  = AXL_MNT_BY_LINE;
    fix_op.la   = fix_la_q[fix_sel];
    fix_op.way  = fix_way_q[fix_sel];
  end

  assign room        = (int'(count) + int'(s1_mnt_i) + int'(s2_mnt_i)) < int'(Depth);
  assign src_valid_o = fix_offer || rdy_any || (mnt_valid_i && room);
  assign src_op_o    = fix_offer ? fix_op : (rdy_any ? op_q[rdy_idx] : mnt_op_i);
  assign src_la_o    = (src_op_o.sel == AXL_MNT_BY_LINE) ? src_op_o.la : set_la(src_op_o.set);
  assign fix_pop     = gnt_i && fix_offer;
  assign pop         = gnt_i && !fix_offer && rdy_any;
  assign mnt_ready_o = gnt_i && !fix_offer && !rdy_any;

  // ---------------------------------------------------------------------------------------------
  // Scrub follow-up queue. An uncorrectable word found by a scrub takes a free entry (one is
  // always left for it, below), so every line found is handled in the pass that finds it. One
  // entry is offered at a time and only while none is between S0 and S2,
  // so fix_s2_i always belongs to the issued entry. A write, atomic or FILL of an entry's line
  // from the scrub's S4 to the follow-up's S2 drops it (the line is no longer what the scrub
  // read; S2 replays a write of a set whose scrub is in S3 or S4).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : fix_entries
    for (int e = 0; e < int'(FixDepth); e++) begin
      fix_used[e] = fix_armed_q[e] || (fix_issued_q && (fix_cur_q == FixIdxW'(e)));
      fix_hit[e]  = fix_used[e]
                 && ((line_wr_i && (line_wr_la_i == fix_la_q[e]))
                     || (fill_i && (fill_la_i == fix_la_q[e])));
    end
  end

  axl_prio_enc #(
    .N(FixDepth)
  ) u_fix_sel_enc (
    .req_i  (fix_armed_q),
    .idx_o  (fix_sel),
    .valid_o(fix_sel_any)
  );

  axl_prio_enc #(
    .N(FixDepth)
  ) u_fix_free_enc (
    .req_i  (~fix_used),
    .idx_o  (fix_free),
    .valid_o(fix_free_any)
  );

  assign fix_offer = fix_sel_any && !fix_issued_q;
  assign fix_load  = fix_arm_i && fix_free_any;
  assign fix_ok_o  = fix_issued_q && !fix_drop_q[fix_cur_q];

  always_comb begin : fix_issue_next
    fix_issued_d = fix_issued_q;
    fix_cur_d    = fix_cur_q;
    if (fix_pop) begin
      fix_issued_d = 1'b1;
      fix_cur_d    = fix_sel;
    end
    if (fix_s2_i) begin
      fix_issued_d = 1'b0;
    end
  end

  always_comb begin : fix_entry_next
    fix_armed_d = fix_armed_q;
    fix_drop_d  = fix_drop_q | fix_hit;
    if (fix_pop) begin
      fix_armed_d[fix_sel] = 1'b0;
    end
    if (fix_s2_i) begin
      fix_armed_d[fix_cur_q] = fix_rearm_i && !fix_drop_d[fix_cur_q];
    end
    fix_armed_d = fix_armed_d & ~fix_drop_d;
    for (int e = 0; e < int'(FixDepth); e++) begin
      fix_used_d[e] = fix_armed_d[e] || (fix_issued_d && (fix_cur_d == FixIdxW'(e)));
    end
    fix_drop_d = fix_drop_d & fix_used_d;
    if (fix_load) begin
      fix_armed_d[fix_free] = 1'b1;
      fix_drop_d[fix_free]  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : fix_ctrl
    if (!rst_ni) begin
      fix_armed_q  <= '0;
      fix_drop_q   <= '0;
      fix_issued_q <= 1'b0;
      fix_cur_q    <= '0;
    end else begin
      fix_armed_q  <= fix_armed_d;
      fix_drop_q   <= fix_drop_d;
      fix_issued_q <= fix_issued_d;
      fix_cur_q    <= fix_cur_d;
    end
  end

  always_ff @(posedge clk_i) begin : fix_data
    for (int e = 0; e < int'(FixDepth); e++) begin
      if (fix_load && (fix_free == FixIdxW'(e))) begin
        fix_la_q[e]  <= fix_arm_la_i;
        fix_way_q[e] <= fix_arm_way_i;
      end
    end
  end

  // Room for the follow-ups of the scrub steps: a step in S1 to S4 may still arm one (in its S4,
  // when it finds an uncorrectable word of a valid cached way), so S0 takes a new step only
  // while the free entries exceed those steps. An entry is used from its arming to its
  // follow-up's S2, so each step in flight keeps one free entry and an arming always finds
  // it; a step that must wait stays at the scrub link (its valid held) until an entry frees.
  axl_popcount #(
    .N(FixDepth)
  ) u_fix_used_cnt (
    .vec_i  (fix_used),
    .count_o(fix_used_cnt)
  );

  axl_popcount #(
    .N(ScrubLat)
  ) u_scrub_cnt (
    .vec_i  (scrub_hist_q),
    .count_o(scrub_inflight)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : scrub_hist
    if (!rst_ni) begin
      scrub_hist_q <= '0;
    end else begin
      scrub_hist_q <= {scrub_hist_q[ScrubLat-2:0], scrub_gnt_i};
    end
  end

  assign scrub_room_o = (int'(FixDepth) - int'(fix_used_cnt)) > int'(scrub_inflight);

  // ---------------------------------------------------------------------------------------------
  // Entries: push into the lowest free entry, wake by event, free on the grant
  // ---------------------------------------------------------------------------------------------
  assign push_ready = woken(push_wait_i, evt_mshr_i, evt_wb_i);

  // Entries parked for an eviction entry (woken or not): maintenance's claim on the last free
  // one (axl_bank_wb_share holds it while the operation travels S1 and S2).
  always_comb begin : wb_wait
    wb_wait_o = 1'b0;
    for (int e = 0; e < int'(Depth); e++) begin
      if (valid_q[e] && (wait_q[e] == AXL_WAIT_WB)) begin
        wb_wait_o = 1'b1;
      end
    end
  end

  always_comb begin : entry_next
    valid_d = valid_q;
    ready_d = ready_q;
    for (int e = 0; e < int'(Depth); e++) begin
      if (valid_q[e] && woken(wait_q[e], evt_mshr_i, evt_wb_i)) begin
        ready_d[e] = 1'b1;
      end
    end
    if (pop) begin
      valid_d[rdy_idx] = 1'b0;
      ready_d[rdy_idx] = 1'b0;
    end
    if (push_i) begin
      valid_d[free_idx] = 1'b1;
      ready_d[free_idx] = push_ready;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : entry_ctrl
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      for (int e = 0; e < int'(Depth); e++) begin
        wait_q[e] <= AXL_WAIT_NONE;
      end
    end else begin
      valid_q <= valid_d;
      ready_q <= ready_d;
      if (push_i) begin
        wait_q[free_idx] <= push_wait_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin : entry_data
    if (push_i) begin
      op_q[free_idx] <= push_op_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Done: the cycle after S4 of the last pass, when its write-back holds a tracker entry
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : done_regs
    if (!rst_ni) begin
      s4_last_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      s4_last_q <= s3_last_i;
      done_q    <= s4_last_q;
    end
  end
  assign mnt_done_o = done_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_push_room, push_i |-> free_any, clk_i, rst_ni)
  `AXL_ASSERT(a_fix_cur_not_armed, fix_issued_q |-> !fix_armed_q[fix_cur_q], clk_i, rst_ni)
  `AXL_ASSERT(a_fix_s2_issued, fix_s2_i |-> fix_issued_q, clk_i, rst_ni)
  `AXL_ASSERT(a_fix_pop_one, fix_pop |-> !fix_issued_q && !fix_s2_i, clk_i, rst_ni)
  `AXL_ASSERT(a_fix_arm_room, fix_arm_i |-> fix_free_any, clk_i, rst_ni)
  `AXL_ASSERT(a_scrub_gnt_room, scrub_gnt_i |-> scrub_room_o, clk_i, rst_ni)
  `AXL_ASSERT(a_fix_no_push, push_i |-> push_op_i.kind != AXL_BANK_MNT_SCRUB, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_offered, gnt_i |-> src_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_link_hold, mnt_valid_i && !mnt_ready_o |=> mnt_valid_i && $stable(mnt_op_i), clk_i,
              rst_ni)
  // the wake-up events a maintenance operation can wait for
  logic push_wait_known;
  assign push_wait_known = (push_wait_i == AXL_WAIT_NONE) || (push_wait_i == AXL_WAIT_MSHR)
                        || (push_wait_i == AXL_WAIT_WB);
  `AXL_ASSERT(a_push_wait_known, push_i |-> push_wait_known, clk_i, rst_ni)

endmodule
