// -----------------------------------------------------------------------------------------------
// axl_pf_table -- stream table of the stream prefetcher: window match, training, depth budget.
// Function : per stream: valid, last demand line, ahead (next line to prefetch minus last),
//            depth, partition, may-cross flag (hint 3), bank hash of the 2 MiB region of last,
//            and a least-recently-hit order.
//            Match stage: the event line minus every stream's last line, in parallel, and the
//            recent-miss filter test, registered. Update stage: window test against the
//            registered depths, lowest matching stream trained (or a stream allocated), depth
//            raised from the pool or from the least recently hit donor, the depth sum kept as a
//            registered running total. The update of one event is visible to the next: the
//            stream it wrote is matched by a bypass difference against the older event's line,
//            and the filter test counts the older event's push.
// Latency  : an event from the intake is matched the cycle it arrives and updates the table the
//            cycle after; the next event, one cycle behind, sees that update.
// Handshake: none; one event a cycle. grant_i advances each granted stream's next line by one
//            (a bank took that line); skip_o marks streams whose next line moved otherwise.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_pf_table
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NS = Cfg.num_streams
) (
  input  logic clk_i,
  input  logic rst_ni,
  // configuration
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  input  logic [AXL_BANK_DROP_W-1:0]                     bank_drop_i,  // bank bits not in use
  input  logic                                           flush_i,  // invalidate every stream
  // taken event (registered by the intake)
  input  logic                                           ev_valid_i,
  input  axl_pf_evt_t                                    ev_i,
  // streams whose prefetch a bank took (each at most once): next advances by one
  input  logic [NS-1:0]                                  grant_i,
  // streams whose next line moved past its old value other than by a grant, or whose entry is
  // allocated again or flushed, this cycle (a request of the old next line is no longer live)
  output logic [NS-1:0]                                  skip_o,
  // streams whose state (valid, last, ahead, depth) changes at this edge
  output logic [NS-1:0]                                  upd_o,
  // stream state (registered)
  output logic [NS-1:0]                                  valid_o,
  output logic [NS-1:0][AXL_LA_W-1:0]                    last_o,
  output logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              ahead_o,
  output logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              depth_o,
  output logic [NS-1:0][AXL_BANK_IDX_W-1:0]              phash_o,
  output logic [NS-1:0][AXL_PART_W-1:0]                  part_o,
  output logic [NS-1:0]                                  cross_o
);

  localparam int unsigned DepthW = AXL_PF_DEPTH_W;
  localparam int unsigned DiffW = DepthW;  // a window distance, 1 to AXL_PF_MAX_DEPTH + 1
  localparam int unsigned Budget = Cfg.pf_budget;
  localparam int unsigned D0 = Budget / NS;  // initial depth of a stream (elaboration constant)
  localparam logic [DepthW-1:0] BudgetC = DepthW'(Budget);
  localparam logic [DepthW-1:0] D0C = DepthW'(D0);
  localparam logic [DepthW-1:0] MaxDepthC = DepthW'(AXL_PF_MAX_DEPTH);
  localparam logic [DepthW-1:0] OneC = DepthW'(1);
  localparam int unsigned RegionW = AXL_PF_REGION_W;
  localparam int unsigned FiltDepth = axl_pf_filter_depth(Cfg);
  localparam int unsigned TagW = AXL_PF_FILTER_TAG_W;

  `AXL_ELAB_CHECK(gen_chk_streams, (NS >= 1) && (NS <= AXL_MAX_STREAMS),
                  "axl_pf_table: more streams than AXL_MAX_STREAMS")
  `AXL_ELAB_CHECK(gen_chk_budget, (Budget >= NS) && (Budget <= AXL_PF_MAX_BUDGET),
                  "axl_pf_table: budget below the stream count or above the maximum")
  `AXL_ELAB_CHECK(gen_chk_d0, (D0 >= 1) && (D0 <= AXL_PF_MAX_DEPTH),
                  "axl_pf_table: initial depth out of range")
  `AXL_ELAB_CHECK(gen_chk_depth_w, (1 << DepthW) > AXL_PF_MAX_BUDGET,
                  "axl_pf_table: depth width too narrow for the budget")

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic [NS-1:0]                     valid_q;
  logic [NS-1:0]                     valid_d;
  logic [NS-1:0][AXL_LA_W-1:0]       last_q;
  logic [NS-1:0][AXL_PF_DEPTH_W-1:0] ahead_q;
  logic [NS-1:0][AXL_PF_DEPTH_W-1:0] ahead_d;
  logic [NS-1:0][AXL_PF_DEPTH_W-1:0] depth_q;   // 0 for an invalid stream
  logic [NS-1:0][AXL_PF_DEPTH_W-1:0] depth_d;
  logic [NS-1:0][AXL_BANK_IDX_W-1:0] phash_q;
  logic [NS-1:0][AXL_PART_W-1:0]     part_q;
  logic [NS-1:0]                     cross_q;   // the stream may cross the stop boundary
  logic [DepthW-1:0]                 sum_q;     // sum of the depths of valid streams
  logic [DepthW-1:0]                 sum_d;

  // Match stage results (registered) of the event now in the update stage
  logic                              up_valid_q;
  axl_pf_evt_t                       up_ev_q;
  logic [AXL_BANK_IDX_W-1:0]         up_phash_q;
  logic [NS-1:0]                     up_near_q;   // last < L <= last + 127
  logic [NS-1:0][DiffW-1:0]          up_diff_q;   // L - last, low bits
  logic                              up_near_b_q; // the same against the older event's line
  logic [DiffW-1:0]                  up_diff_b_q;
  logic                              up_filt_q;   // L - 1 missed recently
  logic [NS-1:0]                     wrote_q;     // stream whose last the older event wrote
  logic [NS-1:0]                     wrote_d;

  // ---------------------------------------------------------------------------------------------
  // Match stage: distances of the event line to every stream's last line, in parallel
  // ---------------------------------------------------------------------------------------------
  logic [NS-1:0]             m_near;
  logic [NS-1:0][DiffW-1:0]  m_diff;
  logic                      m_near_b;
  logic [DiffW-1:0]          m_diff_b;
  logic                      m_push;     // the update stage pushes a miss this cycle
  logic                      m_filt_raw;
  logic                      m_filt;
  logic [TagW-1:0]           m_tag;      // fold of the event's line
  logic [TagW-1:0]           m_push_tag; // fold of the older event's line plus one
  logic [AXL_BANK_IDX_W-1:0] m_phash;

  // Distance from a stream's last line to L, kept when it is 1 to 127 lines.
  function automatic logic near(logic [AXL_LA_W-1:0] la, logic [AXL_LA_W-1:0] last);
    logic [AXL_LA_W-1:0] d;
    d = la - last;
    return (d[AXL_LA_W-1:DiffW] == '0) && (d[DiffW-1:0] != '0);
  endfunction

  always_comb begin : match_dist
    for (int s = 0; s < NS; s++) begin
      m_near[s] = near(ev_i.la, last_q[s]);
      m_diff[s] = DiffW'(ev_i.la - last_q[s]);
    end
    m_near_b = near(ev_i.la, up_ev_q.la);
    m_diff_b = DiffW'(ev_i.la - up_ev_q.la);
  end

  assign m_tag      = axl_pf_fold(ev_i.la);
  assign m_push_tag = axl_pf_fold(up_ev_q.la + 1'b1);

  axl_pf_filter #(
    .Depth(FiltDepth)
  ) u_filter (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    // push from the update stage
    .push_i    (m_push),
    .push_tag_i(m_push_tag),
    // test of the event in the match stage
    .tag_i     (m_tag),
    .hit_o     (m_filt_raw)
  );

  assign m_push = up_valid_q && (up_ev_q.kind == AXL_PF_EVT_MISS);
  // The entry pushed this cycle is the older event's: compared here, as the filter would.
  assign m_filt = m_filt_raw || (m_push && (m_push_tag == m_tag));

  // Bank hash of the event's 2 MiB region (line-in-region bits zero)
  logic [AXL_SET_IDX_W-1:0] unused_set;
  logic [AXL_MAX_TAG_W-1:0] unused_tag;

  axl_bank_hash #(
    .Cfg(Cfg)
  ) u_page_hash (
    .la_i       ({ev_i.la[AXL_LA_W-1:RegionW], RegionW'(0)}),
    .hash_mask_i(hash_mask_i),
    .bank_drop_i(bank_drop_i),
    .bank_o     (m_phash),
    .set_o      (unused_set),
    .tag_o      (unused_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : match_ctrl_reg
    if (!rst_ni) begin
      up_valid_q <= 1'b0;
    end else begin
      up_valid_q <= ev_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin : match_data_reg
    if (ev_valid_i) begin
      up_ev_q     <= ev_i;
      up_phash_q  <= m_phash;
      up_near_q   <= m_near;
      up_diff_q   <= m_diff;
      up_near_b_q <= m_near_b;
      up_diff_b_q <= m_diff_b;
      up_filt_q   <= m_filt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Update stage: window test, training or allocation
  // ---------------------------------------------------------------------------------------------
  logic [NS-1:0]            distance_ok;    // distance known and small
  logic [NS-1:0][DiffW-1:0] distance;       // L - last of each stream
  logic [NS-1:0]            win;        // L is in the stream's window
  logic [NS-1:0]            hit;        // lowest stream whose window holds L
  logic                     hit_any;
  logic [NS-1:0]            at_max;     // depth already AXL_PF_MAX_DEPTH
  logic [NS-1:0]            donor;      // valid, depth above one
  logic [NS-1:0]            lru_valid;
  logic [NS-1:0]            lru_donor;
  logic [NS-1:0]            lru_donor2;
  logic [NS-1:0]            invalid;
  logic [NS-1:0]            invalid_low;
  logic [DepthW-1:0]        pool;       // lines of the budget no stream holds

  assign invalid     = ~valid_q;
  assign invalid_low = invalid & (~invalid + 1'b1);
  assign pool        = BudgetC - sum_q;

  always_comb begin : window
    for (int s = 0; s < NS; s++) begin
      // The stream the older event wrote has a new last line: use the bypass distance.
      distance_ok[s] = wrote_q[s] ? up_near_b_q : up_near_q[s];
      distance[s]    = wrote_q[s] ? up_diff_b_q : up_diff_q[s];
      win[s]     = valid_q[s] && distance_ok[s] && (distance[s] <= depth_q[s] + OneC);
      at_max[s]  = (depth_q[s] >= MaxDepthC);
      donor[s]   = valid_q[s] && (depth_q[s] > OneC);
    end
  end

  assign hit     = up_valid_q ? (win & (~win + 1'b1)) : '0;
  assign hit_any = |hit;

  axl_pf_lru #(
    .N(NS)
  ) u_lru (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .touch_i     (wrote_d),
    .valid_i     (valid_q),
    .donor_i     (donor),
    .lru_valid_o (lru_valid),
    .lru_donor_o (lru_donor),
    .lru_donor2_o(lru_donor2)
  );

  // Raise the hit stream's depth on a demand that met an in-flight prefetch: from the pool, else
  // from the least recently hit other donor.
  logic          raise;
  logic          raise_pool;
  logic [NS-1:0] other_donor;  // least recently hit donor other than the hit stream
  logic [NS-1:0] raise_donor;  // one-hot: donor of a raise without pool

  // The hit stream may itself be the only donor: then there is no other and no raise.
  assign other_donor = ((hit & lru_donor) != '0) ? lru_donor2 : lru_donor;
  assign raise       = hit_any && (up_ev_q.kind == AXL_PF_EVT_HIT_INFL) && ((hit & at_max) == '0)
                       && ((pool != '0) || (other_donor != '0));
  assign raise_pool  = raise && (pool != '0);
  assign raise_donor = (raise && !raise_pool) ? other_donor : '0;

  // Allocation: lowest invalid entry, else the least recently hit stream is replaced (its depth
  // returns to the pool first).
  logic                alloc;
  logic [NS-1:0]       alloc_sel;
  logic [DepthW-1:0]   alloc_old;    // depth of the replaced stream (0 for an invalid entry)
  logic [DepthW-1:0]   alloc_free;
  logic                alloc_steal;  // pool empty: the new stream takes one line from a donor
  logic [DepthW-1:0]   alloc_depth;
  logic [NS-1:0]       steal_donor;

  assign alloc = up_valid_q && !hit_any && (up_ev_q.kind == AXL_PF_EVT_MISS) &&
                 (up_filt_q || (up_ev_q.hint == AXL_HINT_STREAM));
  assign alloc_sel = (invalid != '0) ? invalid_low : lru_valid;

  always_comb begin : alloc_depth_sel
    alloc_old = '0;
    for (int s = 0; s < NS; s++) begin
      alloc_old = alloc_old | (alloc_sel[s] ? depth_q[s] : '0);
    end
    alloc_free  = pool + alloc_old;
    alloc_steal = (alloc_free == '0);
    alloc_depth = alloc_steal ? OneC : ((alloc_free < D0C) ? alloc_free : D0C);
  end

  assign steal_donor = (alloc && alloc_steal) ? lru_donor : '0;

  // Stream whose last line this event writes; it becomes the most recently hit.
  assign wrote_d = flush_i ? '0 : (hit_any ? hit : (alloc ? alloc_sel : '0));

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : depth_next
    for (int s = 0; s < NS; s++) begin
      depth_d[s] = depth_q[s];
      if (flush_i) begin
        depth_d[s] = '0;
      end else if (alloc && alloc_sel[s]) begin
        depth_d[s] = alloc_depth;
      end else if (raise && hit[s]) begin
        depth_d[s] = depth_q[s] + OneC;
      end else if (raise_donor[s] || steal_donor[s]) begin
        depth_d[s] = depth_q[s] - OneC;
      end
    end
  end

  // Running total of the depths: changed only by the pool's share of this event.
  always_comb begin : sum_next
    sum_d = sum_q;
    if (flush_i) begin
      sum_d = '0;
    end else if (alloc) begin
      sum_d = sum_q - alloc_old + (alloc_steal ? '0 : alloc_depth);
    end else if (raise_pool) begin
      sum_d = sum_q + OneC;
    end
  end

  always_comb begin : valid_next
    valid_d = valid_q;
    if (flush_i) begin
      valid_d = '0;
    end else if (alloc) begin
      valid_d = valid_q | alloc_sel;
    end
  end

  // ahead = next - last. A hit moves last to L: next becomes max(next, L + 1), so ahead becomes
  // max(ahead - (L - last), 1), after this cycle's issue (grant) has advanced next by one.
  logic [NS-1:0][DepthW:0] ahead_hit;  // ahead + grant - distance, one bit wider for the sign

  always_comb begin : ahead_next
    for (int s = 0; s < NS; s++) begin
      ahead_hit[s] = {1'b0, ahead_q[s]} + (DepthW + 1)'(grant_i[s]) - {1'b0, distance[s]};
      ahead_d[s]   = ahead_q[s];
      if (alloc && alloc_sel[s]) begin
        ahead_d[s] = OneC;
      end else if (hit[s]) begin
        ahead_d[s] = (ahead_hit[s][DepthW] || (ahead_hit[s] == '0)) ? OneC :
                     ahead_hit[s][DepthW-1:0];
      end else if (grant_i[s]) begin
        ahead_d[s] = ahead_q[s] + OneC;
      end
    end
  end

  // A training that moves next to L + 1 (the demand reached or passed next) or an allocation
  // leaves a request of the old next line without its stream.
  always_comb begin : skip_next
    for (int s = 0; s < NS; s++) begin
      skip_o[s] = flush_i || (alloc && alloc_sel[s]) ||
                  (hit[s] && (ahead_hit[s][DepthW] || (ahead_hit[s] == '0)));
    end
  end

  always_comb begin : upd_next
    for (int s = 0; s < NS; s++) begin
      upd_o[s] = flush_i || wrote_d[s] || grant_i[s] || (depth_d[s] != depth_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q <= '0;
      depth_q <= '0;
      sum_q   <= '0;
      wrote_q <= '0;
    end else begin
      valid_q <= valid_d;
      depth_q <= depth_d;
      sum_q   <= sum_d;
      wrote_q <= wrote_d;
    end
  end

  // Stream fields: written on allocation or training; ahead also on issue.
  always_ff @(posedge clk_i) begin : stream_regs
    for (int s = 0; s < NS; s++) begin
      if (wrote_d[s]) begin
        last_q[s]  <= up_ev_q.la;
        phash_q[s] <= up_phash_q;
      end
      if (alloc && alloc_sel[s]) begin
        part_q[s] <= up_ev_q.part;
      end
      if (wrote_d[s]) begin
        cross_q[s] <= (up_ev_q.hint == AXL_HINT_CROSS);
      end
      if (wrote_d[s] || grant_i[s]) begin
        ahead_q[s] <= ahead_d[s];
      end
    end
  end

  assign valid_o = valid_q;
  assign last_o  = last_q;
  assign ahead_o = ahead_q;
  assign depth_o = depth_q;
  assign phash_o = phash_q;
  assign part_o  = part_q;
  assign cross_o = cross_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  function automatic logic [DepthW-1:0] depth_total(logic [NS-1:0][DepthW-1:0] d);
    logic [DepthW-1:0] t;
    t = '0;
    for (int s = 0; s < NS; s++) begin
      t = t + d[s];
    end
    return t;
  endfunction

  `AXL_ASSERT(a_sum_is_total, sum_q == depth_total(depth_q), clk_i, rst_ni)
  `AXL_ASSERT(a_sum_in_budget, sum_q <= BudgetC, clk_i, rst_ni)
  for (genvar s = 0; s < NS; s++) begin : gen_chk_stream
    `AXL_ASSERT(
      a_depth_range,
      valid_q[s] ? ((depth_q[s] >= OneC) && (depth_q[s] <= MaxDepthC)) : (depth_q[s] == '0), clk_i,
      rst_ni)
    `AXL_ASSERT(a_ahead_range,
                valid_q[s] |-> (ahead_q[s] >= OneC) && (ahead_q[s] <= MaxDepthC + OneC), clk_i,
                rst_ni)
  end
  `AXL_ASSERT_ONEHOT0(a_hit_onehot, hit, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_raise_donor_onehot, raise_donor, clk_i, rst_ni)
  `AXL_ASSERT(a_raise_donor_other, (raise_donor & hit) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_raise_balanced, raise && !raise_pool |-> $onehot(raise_donor), clk_i, rst_ni)
  `AXL_ASSERT(a_alloc_one, alloc |-> $onehot(alloc_sel), clk_i, rst_ni)
  // An allocation into a free entry with the pool empty always finds a donor, because the
  // budget is at least the stream count.
  `AXL_ASSERT(a_steal_found, alloc && alloc_steal |-> $onehot(lru_donor), clk_i, rst_ni)
  `AXL_ASSERT(a_no_grant_to_invalid, (grant_i & ~valid_q) == '0, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ev_valid_known, {ev_valid_i, flush_i}, clk_i, rst_ni)

endmodule
