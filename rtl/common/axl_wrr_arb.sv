// -----------------------------------------------------------------------------------------------
// axl_wrr_arb -- QoS-aware weighted round-robin arbiter with aging over N requesters.
// Function : in priority order: (1) a request whose wait exceeds aging_limit_i cycles (the
//            oldest: its wait began first, ties by lowest index); (2) of the highest qos_i,
//            weighted round-robin: the last WRR winner keeps the grant for up to weight_i of its
//            grants in a row (weight 0 acts as 1), then the next requester of that QoS level.
//            A wait counts the cycles pend_i is set without a taken grant: pend_i holds every
//            request and those masked outside the arbiter, which wait but do not compete.
//            old_o: the wait exceeds the limit. With StrictTop the top key bit is strict: while
//            a request has it, the others neither compete nor age.
// Latency  : grant combinational from req_i, qos_i, weight_i and registered state (age
//            counters, order of the wait starts, last WRR winner and its grant count), as
//            pairwise terms; old_o from registers and aging_limit_i. The age counters and the
//            order advance every cycle (a wait goes on, restarts or ends with a taken grant),
//            the WRR state only with advance_i.
// Handshake: valid_o = any request. advance_i means the grant was taken this cycle. A grant
//            won by aging leaves the WRR state unchanged. gnt_o is one-hot, gnt_idx_o its index.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_wrr_arb
  import axl_pkg::*;
#(
  parameter int unsigned N    = 4,
  parameter int unsigned QosW = AXL_QOS_W,  // priority key width (AxQOS, or a class above it)
  // 1: the top key bit is a strict class: while a request has it, only such requests compete
  parameter bit          StrictTop = 1'b0
) (
  input  logic clk_i,
  input  logic rst_ni,
  // requests and their attributes
  input  logic [N-1:0]                       req_i,
  input  logic [N-1:0]                       pend_i,    // req_i and the masked waiting ones
  input  logic [N-1:0][QosW-1:0]             qos_i,
  input  logic [N-1:0][AXL_QOS_WEIGHT_W-1:0] weight_i,
  input  logic [AXL_AGING_W-1:0]             aging_limit_i,
  // grant
  input  logic                advance_i,
  output logic [N-1:0]        gnt_o,
  output logic [axl_w(N)-1:0] gnt_idx_o,
  output logic                valid_o,
  // waits past the aging limit (from the registered counters)
  output logic [N-1:0]        old_o
);

  localparam int unsigned IdxW = axl_w(N);
  localparam int unsigned WeightW = AXL_QOS_WEIGHT_W;
  // One bit wider than the limit, so that a limit of 255 still promotes after 256 cycles.
  localparam int unsigned AgeW = AXL_AGING_W + 1;
  localparam logic [AgeW-1:0] AgeSat = '1;
  localparam logic [IdxW-1:0] LastIdx = IdxW'(N - 1);

  `AXL_ELAB_CHECK(g_chk_n, N >= 1, "axl_wrr_arb: N must be at least 1")
  `AXL_ELAB_CHECK(g_chk_qos_w, QosW >= 1, "axl_wrr_arb: QosW must be at least 1")

  logic [N-1:0][AgeW-1:0]    age_q;
  logic [N-1:0][AgeW-1:0]    age_d;
  logic [IdxW-1:0]           last_q;   // last requester granted by the WRR stage
  logic [IdxW-1:0]           last_d;
  logic [WeightW-1:0]        used_q;   // grants in a row of last_q
  logic [WeightW-1:0]        used_d;
  // [j][i]: the wait of j began before that of i (same cycle: j < i). Unlike the saturating
  // counters it keeps the order of waits of any length.
  logic [N-1:0][N-1:0]       first_q;
  logic [N-1:0][N-1:0]       first_d;
  logic [N-1:0]              restart;    // the wait starts again next cycle
  logic [N-1:0][N-1:0]       ahead;      // [i][j]: j, if it competes, goes ahead of i by age

  logic [N-1:0]              comp;       // requests that compete (StrictTop: top class)
  logic [N-1:0]              waiting;    // waits that go on (StrictTop: top class)
  logic [N-1:0]              old;        // waited more than the aging limit (registered ages)
  logic [N-1:0]              aged;
  logic [N-1:0]              aged_gnt;
  logic                      any_aged;
  logic [WeightW-1:0]        last_weight;
  logic                      room;       // the last WRR winner may keep the grant
  logic [N-1:0]              last_oh;
  logic [N-1:0]              after_last;
  logic [N-1:0][N-1:0]       key_gt;     // [j][i]: the key of j is above the key of i
  logic [N-1:0][N-1:0]       key_eq;     // [j][i]: equal keys
  logic [N-1:0][N-1:0]       rr_before;  // [j][i]: j comes before i in round-robin order
  logic [N-1:0][N-1:0]       beats;      // [j][i]: a request of j keeps i from the WRR grant
  logic [N-1:0]              wrr_gnt;
  logic                      hold;

  // Key comparison from the least significant bit up, so the most significant bits (a class
  // that arrives late, such as a regulation class) are the last two gate levels.
  function automatic logic key_above(logic [QosW-1:0] a, logic [QosW-1:0] b);
    logic g;
    g = 1'b0;
    for (int k = 0; k < int'(QosW); k++) begin
      g = (a[k] && !b[k]) || ((a[k] == b[k]) && g);
    end
    return g;
  endfunction

  // Competing requests and waiting ones. With StrictTop, while a request carries the top key
  // bit, the others neither win nor age (a masked requester of the top class ages, but does not
  // make the others stop aging: only a competing one does).
  if (StrictTop) begin : gen_strict
    logic [N-1:0] top_req;
    logic [N-1:0] top_pend;
    always_comb begin : top_find
      for (int unsigned i = 0; i < N; i++) begin
        top_req[i]  = req_i[i] && qos_i[i][QosW-1];
        top_pend[i] = pend_i[i] && qos_i[i][QosW-1];
      end
    end
    assign comp    = (top_req != '0) ? top_req : req_i;
    assign waiting = (top_req != '0) ? top_pend : pend_i;
  end else begin : gen_plain
    assign comp    = req_i;
    assign waiting = pend_i;
  end

  // Stage 1: aging. A request is aged once it has waited more than aging_limit_i cycles; the
  // oldest aged request wins. The requesters that go ahead of each one once they compete (aged,
  // wait begun earlier) come from registers only (the counters and the order of the wait
  // starts), so req_i passes through one AND and one OR reduction of N terms to the grant.
  always_comb begin : aged_find
    for (int unsigned i = 0; i < N; i++) begin
      old[i]  = age_q[i] > AgeW'(aging_limit_i);
      aged[i] = comp[i] && old[i];
    end
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        ahead[i][j] = old[j] && first_q[j][i];
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      aged_gnt[i] = aged[i] && ((comp & ahead[i]) == '0);
    end
  end

  assign any_aged = |aged;

  // Stages 2 and 3 in one: the WRR grant goes to the request that no other request beats, where
  // j beats i when its key is higher, or equal and j comes first in round-robin order. The order
  // and the key comparisons are pairwise and parallel (no search for the highest key), so a
  // late request or key bit passes through few gate levels.
  always_comb begin : rr_order
    last_oh         = '0;
    last_oh[last_q] = 1'b1;
    last_weight     = (weight_i[last_q] == '0) ? WeightW'(1) : weight_i[last_q];
    room            = used_q < last_weight;
    for (int unsigned i = 0; i < N; i++) begin
      after_last[i] = (IdxW'(i) > last_q);
    end
    // Without room the order starts after the last winner (which comes last); with room the
    // last winner comes first, then the same order.
    for (int unsigned j = 0; j < N; j++) begin
      for (int unsigned i = 0; i < N; i++) begin
        rr_before[j][i] = (after_last[j] && !after_last[i])
                          || ((after_last[j] == after_last[i]) && (j < i));
        if (room) begin
          rr_before[j][i] = last_oh[j] || (!last_oh[i] && rr_before[j][i]);
        end
      end
    end
  end

  always_comb begin : key_order
    for (int unsigned j = 0; j < N; j++) begin
      for (int unsigned i = 0; i < N; i++) begin
        key_gt[j][i] = key_above(qos_i[j], qos_i[i]);
        key_eq[j][i] = (qos_i[j] == qos_i[i]);
        beats[j][i]  = (j != i) && req_i[j] && (key_gt[j][i] || (key_eq[j][i] && rr_before[j][i]));
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      logic [N-1:0] beaten_by;
      for (int unsigned j = 0; j < N; j++) begin
        beaten_by[j] = beats[j][i];
      end
      wrr_gnt[i] = req_i[i] && (beaten_by == '0);
    end
  end

  // The last winner keeps the grant: it has room and wins the WRR stage (it has the top key).
  assign hold = room && ((wrr_gnt & last_oh) != '0);

  assign gnt_o   = any_aged ? aged_gnt : wrr_gnt;
  assign valid_o = |req_i;
  assign old_o   = old;

  axl_onehot_enc #(
    .N(N)
  ) u_enc (
    .onehot_i(gnt_o),
    .idx_o   (gnt_idx_o)
  );

  // Age: cycles a requester has waited without a taken grant, saturating, in every cycle it
  // waits, whether it competes or is masked outside the arbiter (pend_i). A requester that does
  // not wait, or whose grant is taken, starts its wait again next cycle.
  assign restart = ~waiting | (gnt_o & {N{advance_i}});

  always_comb begin : age_next
    for (int unsigned i = 0; i < N; i++) begin
      if (restart[i]) begin
        age_d[i] = '0;
      end else if (age_q[i] != AgeSat) begin
        age_d[i] = age_q[i] + 1'b1;
      end else begin
        age_d[i] = age_q[i];
      end
    end
  end

  // Order of the wait starts: a restarting requester comes after every one that goes on
  // waiting; two that restart together are ordered by index.
  always_comb begin : first_next
    for (int unsigned j = 0; j < N; j++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (j == i) begin
          first_d[j][i] = 1'b0;
        end else if (restart[j] && restart[i]) begin
          first_d[j][i] = (j < i);
        end else if (restart[j] || restart[i]) begin
          first_d[j][i] = restart[i];
        end else begin
          first_d[j][i] = first_q[j][i];
        end
      end
    end
  end

  always_comb begin : wrr_next
    last_d = last_q;
    used_d = used_q;
    if (advance_i && valid_o && !any_aged) begin
      last_d = gnt_idx_o;
      used_d = hold ? used_q + 1'b1 : WeightW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      age_q  <= '0;
      last_q <= LastIdx;
      used_q <= '0;
      // reset starts every wait together: the order of the wait starts is the index order
      for (int unsigned j = 0; j < N; j++) begin
        for (int unsigned i = 0; i < N; i++) begin
          first_q[j][i] <= (j < i);
        end
      end
    end else begin
      age_q   <= age_d;
      first_q <= first_d;
      last_q  <= last_d;
      used_q  <= used_d;
    end
  end

  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt_o, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_to_req, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_if_req, valid_o == (gnt_o != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_idx, !valid_o || gnt_o[gnt_idx_o], clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {req_i, pend_i, advance_i}, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The arbitration rules, checked against counters of the assertions' own: wait cycles per
  // requester (wide enough never to saturate in a simulation), and the last requester granted
  // without aging with its taken grants in a row.
  localparam int unsigned ChkWaitW = 32;
  logic [N-1:0][ChkWaitW-1:0] chk_wait_q;
  logic                   chk_last_vld_q;
  logic [IdxW-1:0]        chk_last_q;
  logic [WeightW-1:0]     chk_run_q;
  logic [N-1:0]           chk_req;    // competing requests (StrictTop: the top class only)
  logic [N-1:0]           chk_pend;   // waiting requesters (StrictTop: the top class only)
  logic                   chk_top_any;
  logic [N-1:0]           chk_aged;
  logic [N-1:0]           chk_oldest;  // the aged requester that has waited longest
  logic [QosW-1:0]        chk_top_qos;
  logic [WeightW-1:0]     chk_last_wt;
  logic                   chk_keep;
  logic [N-1:0]           chk_elig;
  logic                   chk_rival;  // a requester other than the last winner competes
  logic                   chk_regrant;  // the last winner is granted again against a rival
  logic                   chk_run_room;  // its run is still below its weight

  always_comb begin : chk_terms
    chk_top_any = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (StrictTop && req_i[i] && qos_i[i][QosW-1]) begin
        chk_top_any = 1'b1;
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      chk_req[i]  = req_i[i] && (!chk_top_any || qos_i[i][QosW-1]);
      chk_pend[i] = pend_i[i] && (!chk_top_any || qos_i[i][QosW-1]);
    end
    chk_top_qos = '0;
    for (int unsigned i = 0; i < N; i++) begin
      chk_aged[i] = chk_req[i] && (chk_wait_q[i] > ChkWaitW'(aging_limit_i));
      if (chk_req[i] && (qos_i[i] > chk_top_qos)) begin
        chk_top_qos = qos_i[i];
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      chk_elig[i]   = chk_req[i] && (qos_i[i] == chk_top_qos);
      chk_oldest[i] = chk_aged[i];
      for (int unsigned j = 0; j < N; j++) begin
        if (chk_aged[j] && ((chk_wait_q[j] > chk_wait_q[i])
                            || ((chk_wait_q[j] == chk_wait_q[i]) && (j < i)))) begin
          chk_oldest[i] = 1'b0;
        end
      end
    end
    chk_rival   = (chk_elig & ~(N'(1) << chk_last_q)) != '0;
    chk_last_wt = (weight_i[chk_last_q] == '0) ? WeightW'(1) : weight_i[chk_last_q];
    chk_keep    = chk_last_vld_q && chk_req[chk_last_q] && (qos_i[chk_last_q] == chk_top_qos) &&
                  (chk_run_q < chk_last_wt);
    chk_regrant = (chk_aged == '0) && chk_last_vld_q && chk_rival && (gnt_idx_o == chk_last_q);
    chk_run_room = chk_run_q < chk_last_wt;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : chk_regs
    if (!rst_ni) begin
      chk_wait_q     <= '0;
      chk_last_vld_q <= 1'b0;
      chk_last_q     <= '0;
      chk_run_q      <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!chk_pend[i] || (advance_i && gnt_o[i])) begin
          chk_wait_q[i] <= '0;
        end else if (chk_wait_q[i] != '1) begin
          chk_wait_q[i] <= chk_wait_q[i] + 1'b1;
        end
      end
      if (advance_i && valid_o && (chk_aged == '0)) begin
        chk_last_vld_q <= 1'b1;
        chk_last_q     <= gnt_idx_o;
        chk_run_q      <= chk_keep ? chk_run_q + 1'b1 : WeightW'(1);
      end
    end
  end

  // Aging first (the aged requester that has waited longest, ties by lowest index), then the
  // highest QoS, then the weighted round-robin: the last winner keeps the grant for up to its
  // weight of grants in a row, and wins again beside another competing requester only while its
  // run is under its weight.
  `AXL_ASSERT(a_aged_first, (chk_aged != '0) |-> (gnt_o == chk_oldest), clk_i, rst_ni)
  `AXL_ASSERT(a_qos_top, valid_o && (chk_aged == '0) |-> (qos_i[gnt_idx_o] == chk_top_qos), clk_i,
              rst_ni)
  `AXL_ASSERT(a_keep_last, (chk_aged == '0) && chk_keep |-> (gnt_idx_o == chk_last_q), clk_i,
              rst_ni)
  `AXL_ASSERT(a_gnt_competes, (gnt_o & ~chk_req) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_run_weight, chk_regrant |-> chk_run_room, clk_i, rst_ni)
  // A request always waits; old_o is the wait past the limit (also of a masked requester).
  `AXL_ASSERT(a_req_pend, (req_i & ~pend_i) == '0, clk_i, rst_ni)
  for (genvar i = 0; i < N; i++) begin : gen_chk_old
    `AXL_ASSERT(a_old, old_o[i] == (chk_wait_q[i] > ChkWaitW'(aging_limit_i)), clk_i, rst_ni)
  end
`endif

endmodule
