// -----------------------------------------------------------------------------------------------
// axl_wrr_arb -- QoS-aware weighted round-robin arbiter with aging over N requesters.
// Function : in priority order: (1) a requester whose request has waited more than
//            aging_limit_i cycles without a taken grant (lowest index among them); (2) among
//            the requesters of the highest qos_i, weighted round-robin: the last WRR winner
//            keeps the grant for up to weight_i of its grants in a row (weight 0 acts as 1),
//            then the pointer moves to the next requester of that QoS level. qos_i is QosW
//            bits: a user may put a priority class above the AxQOS bits.
// Latency  : grant combinational from req_i, qos_i, weight_i and the registered state (age
//            counters, last WRR winner and its grant count); the state advances at the edge
//            after advance_i.
// Handshake: valid_o = any request. advance_i means the grant was taken this cycle. A grant
//            won by aging leaves the WRR state unchanged. gnt_o is one-hot, gnt_idx_o its index.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_wrr_arb
  import axl_pkg::*;
#(
  parameter int unsigned N    = 4,
  parameter int unsigned QosW = AXL_QOS_W  // priority key width (AxQOS, or a class above it)
) (
  input  logic clk_i,
  input  logic rst_ni,
  // requests and their attributes
  input  logic [N-1:0]                       req_i,
  input  logic [N-1:0][QosW-1:0]             qos_i,
  input  logic [N-1:0][AXL_QOS_WEIGHT_W-1:0] weight_i,
  input  logic [AXL_AGING_W-1:0]             aging_limit_i,
  // grant
  input  logic                advance_i,
  output logic [N-1:0]        gnt_o,
  output logic [axl_w(N)-1:0] gnt_idx_o,
  output logic                valid_o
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

  logic [N-1:0]              aged;
  logic [N-1:0]              aged_gnt;
  logic [QosW-1:0]           max_qos;
  logic [N-1:0]              elig;
  logic [WeightW-1:0]        last_weight;
  logic                      hold;
  logic [N-1:0]              after_last;
  logic [N-1:0]              elig_hi;
  logic [N-1:0]              pick;
  logic [N-1:0]              last_oh;
  logic [N-1:0]              wrr_gnt;
  logic                      any_aged;

  // Stage 1: aging. A request is aged once it has waited more than aging_limit_i cycles.
  always_comb begin : aged_find
    for (int unsigned i = 0; i < N; i++) begin
      aged[i] = req_i[i] && (age_q[i] > AgeW'(aging_limit_i));
    end
  end

  assign any_aged = |aged;
  assign aged_gnt = aged & (~aged + 1'b1);

  // Stage 2: highest QoS among the requesters.
  always_comb begin : qos_find
    max_qos = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (req_i[i] && (qos_i[i] > max_qos)) begin
        max_qos = qos_i[i];
      end
    end
  end

  always_comb begin : elig_find
    for (int unsigned i = 0; i < N; i++) begin
      elig[i] = req_i[i] && (qos_i[i] == max_qos);
    end
  end

  // Stage 3: weighted round-robin among the eligible requesters.
  always_comb begin : wrr_pick
    last_oh     = '0;
    last_oh[last_q] = 1'b1;
    last_weight = (weight_i[last_q] == '0) ? WeightW'(1) : weight_i[last_q];
    hold        = ((elig & last_oh) != '0) && (used_q < last_weight);
    for (int unsigned i = 0; i < N; i++) begin
      after_last[i] = (IdxW'(i) > last_q);
    end
    elig_hi = elig & after_last;
    pick    = (|elig_hi) ? (elig_hi & (~elig_hi + 1'b1)) : (elig & (~elig + 1'b1));
    wrr_gnt = hold ? last_oh : pick;
  end

  assign gnt_o   = any_aged ? aged_gnt : wrr_gnt;
  assign valid_o = |req_i;

  axl_onehot_enc #(
    .N(N)
  ) u_enc (
    .onehot_i(gnt_o),
    .idx_o   (gnt_idx_o)
  );

  // Age: cycles a request has waited without a taken grant, saturating.
  always_comb begin : age_next
    for (int unsigned i = 0; i < N; i++) begin
      if (!req_i[i] || (advance_i && gnt_o[i])) begin
        age_d[i] = '0;
      end else if (age_q[i] != AgeSat) begin
        age_d[i] = age_q[i] + 1'b1;
      end else begin
        age_d[i] = age_q[i];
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
    end else begin
      age_q  <= age_d;
      last_q <= last_d;
      used_q <= used_d;
    end
  end

  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt_o, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_to_req, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_if_req, valid_o == (gnt_o != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_idx, !valid_o || gnt_o[gnt_idx_o], clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {req_i, advance_i}, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The arbitration rules, checked against counters of the assertions' own: wait cycles per
  // requester, and the last requester granted without aging with its taken grants in a row.
  logic [N-1:0][AgeW-1:0] chk_wait_q;
  logic                   chk_last_vld_q;
  logic [IdxW-1:0]        chk_last_q;
  logic [WeightW-1:0]     chk_run_q;
  logic [N-1:0]           chk_aged;
  logic [QosW-1:0]        chk_top_qos;
  logic [WeightW-1:0]     chk_last_wt;
  logic                   chk_keep;
  logic [N-1:0]           chk_elig;
  logic                   chk_rival;  // a requester other than the last winner competes
  logic                   chk_regrant;  // the last winner is granted again against a rival
  logic                   chk_run_room;  // its run is still below its weight

  always_comb begin : chk_terms
    chk_top_qos = '0;
    for (int unsigned i = 0; i < N; i++) begin
      chk_aged[i] = req_i[i] && (chk_wait_q[i] > AgeW'(aging_limit_i));
      if (req_i[i] && (qos_i[i] > chk_top_qos)) begin
        chk_top_qos = qos_i[i];
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      chk_elig[i] = req_i[i] && (qos_i[i] == chk_top_qos);
    end
    chk_rival   = (chk_elig & ~(N'(1) << chk_last_q)) != '0;
    chk_last_wt = (weight_i[chk_last_q] == '0) ? WeightW'(1) : weight_i[chk_last_q];
    chk_keep    = chk_last_vld_q && req_i[chk_last_q] && (qos_i[chk_last_q] == chk_top_qos) &&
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
        if (!req_i[i] || (advance_i && gnt_o[i])) begin
          chk_wait_q[i] <= '0;
        end else if (chk_wait_q[i] != AgeSat) begin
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

  // Aging first (lowest aged index), then the highest QoS, then the weighted round-robin: the
  // last winner keeps the grant for up to its weight of grants in a row, and wins again beside
  // another competing requester only while its run is under its weight.
  `AXL_ASSERT(a_aged_first, (chk_aged != '0) |-> (gnt_o == (chk_aged & (~chk_aged + 1'b1))), clk_i,
              rst_ni)
  `AXL_ASSERT(a_qos_top, valid_o && (chk_aged == '0) |-> (qos_i[gnt_idx_o] == chk_top_qos), clk_i,
              rst_ni)
  `AXL_ASSERT(a_keep_last, (chk_aged == '0) && chk_keep |-> (gnt_idx_o == chk_last_q), clk_i,
              rst_ni)
  `AXL_ASSERT(a_run_weight, chk_regrant |-> chk_run_room, clk_i, rst_ni)
`endif

endmodule
