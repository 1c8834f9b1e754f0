// -----------------------------------------------------------------------------------------------
// axl_wrr_arb_fv -- formal harness of axl_wrr_arb (SymbiYosys, make formal).
// Function : free requests, waiting requesters (requests and masked ones), QoS levels, aging
//            limit and advances; weights fixed after reset; the first cycle in reset. Rules of
//            the specification: grant one-hot, only to a requester, present with any request,
//            its index; a wait counts every cycle a requester waits (competing or masked)
//            without a taken grant; a competing requester waiting past the limit wins, the one
//            whose wait began first (same cycle: lowest index); old_o is the wait past the
//            limit; else the highest QoS among the requests; the last round-robin winner keeps
//            the grant while it competes for up to its weight (0 counts as 1) of taken grants
//            in a row, then the next competing requester above it (wrapping). With Live (every
//            grant taken, fixed limit, no masked waits): no wait above limit + N cycles. The
//            harness's counters, wait order and round-robin state equal the arbiter's
//            (inductive invariants). With FORMAL immediate assertions under assumptions, else
//            the same as concurrent assertions in Verilator (unit testbench tb_axl_formal,
//            which keeps the assumptions).
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_wrr_arb_fv
  import axl_pkg::*;
#(
  // 1: the liveness task (every grant taken, a fixed aging limit)
  parameter bit Live = 1'b0
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic [2:0]                          req_i,
  input logic [2:0]                          pend_i,
  input logic [2:0][AXL_QOS_W-1:0]           qos_i,
  input logic [2:0][AXL_QOS_WEIGHT_W-1:0]    weight_i,
  input logic [AXL_AGING_W-1:0]              aging_limit_i,
  input logic                                advance_i
);

  localparam int unsigned N = 3;
  localparam int unsigned IdxW = axl_w(N);
  localparam int unsigned AgeW = AXL_AGING_W + 1;
  localparam int unsigned WeightW = AXL_QOS_WEIGHT_W;

  logic [N-1:0]    gnt;
  logic [IdxW-1:0] gnt_idx;
  logic            valid;
  logic [N-1:0]    old;

  axl_wrr_arb #(
    .N(N)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .pend_i       (pend_i),
    .qos_i        (qos_i),
    .weight_i     (weight_i),
    .aging_limit_i(aging_limit_i),
    .advance_i    (advance_i),
    .gnt_o        (gnt),
    .gnt_idx_o    (gnt_idx),
    .valid_o      (valid),
    .old_o        (old)
  );

  // Cycles each request has waited without a taken grant (saturating)
  logic [N-1:0][AgeW-1:0] wait_q;
  // Round-robin state: last requester granted without aging and its grants in a row
  logic                   last_vld_q;
  logic [IdxW-1:0]        last_q;
  logic [WeightW-1:0]     run_q;
  // [j][i]: the wait of j began before that of i (began in the same cycle: j < i)
  logic [N-1:0][N-1:0]    first_q;
  // the current wait had a cycle masked (waiting, not competing): for the testbench's corners
  logic [N-1:0]           masked_q;

  // Reference decisions
  logic [N-1:0]           aged;
  logic [AXL_QOS_W-1:0]   top_qos;
  logic [N-1:0]           elig;
  logic [WeightW-1:0]     last_wt;
  logic                   keep;
  logic [IdxW-1:0]        next_idx;
  logic                   next_found;
  logic [N-1:0]           oldest;      // the aged requester whose wait began first
  logic [N-1:0]           restart;     // the wait starts again next cycle
  logic [N-1:0][1:0]      n_first;     // requesters whose wait began before that of i
  logic                   order_ok;    // the order agrees with the counters and is transitive

  always_comb begin
    top_qos = '0;
    for (int i = 0; i < N; i++) begin
      aged[i] = req_i[i] && (wait_q[i] > AgeW'(aging_limit_i));
      if (req_i[i] && qos_i[i] > top_qos) top_qos = qos_i[i];
    end
    for (int i = 0; i < N; i++) elig[i] = req_i[i] && (qos_i[i] == top_qos);
    for (int i = 0; i < N; i++) begin
      oldest[i]  = aged[i];
      n_first[i] = '0;
      restart[i] = !pend_i[i] || (advance_i && gnt[i]);
      for (int j = 0; j < N; j++) begin
        if (aged[j] && first_q[j][i]) oldest[i] = 1'b0;
        if (first_q[j][i]) n_first[i] = n_first[i] + 1'b1;
      end
    end
    order_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (first_q[i][i]) order_ok = 1'b0;
      for (int j = 0; j < N; j++) begin
        if ((j != i) && (first_q[j][i] == first_q[i][j])) order_ok = 1'b0;
        if ((wait_q[j] > wait_q[i]) && !first_q[j][i]) order_ok = 1'b0;
        if ((j < i) && (wait_q[j] == wait_q[i]) && (wait_q[i] != '1) && !first_q[j][i])
          order_ok = 1'b0;
        for (int k = 0; k < N; k++) begin
          if (first_q[j][i] && first_q[i][k] && !first_q[j][k]) order_ok = 1'b0;
        end
      end
    end
    last_wt = (weight_i[last_q] == '0) ? WeightW'(1) : weight_i[last_q];
    keep    = last_vld_q && elig[last_q] && (run_q < last_wt);
    // next competing requester above the last winner, wrapping (above N - 1 before any grant)
    next_idx   = '0;
    next_found = 1'b0;
    for (int k = N; k >= 1; k--) begin
      if (elig[(int'(last_vld_q?last_q : IdxW'(N-1))+k)%N]) begin
        next_idx   = IdxW'((int'(last_vld_q ? last_q : IdxW'(N - 1)) + k) % N);
        next_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      masked_q <= '0;
      for (int j = 0; j < N; j++) begin
        for (int i = 0; i < N; i++) first_q[j][i] <= (j < i);
      end
      last_vld_q <= 1'b0;
      last_q     <= '0;
      run_q      <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!pend_i[i] || (advance_i && gnt[i])) wait_q[i] <= '0;
        else if (wait_q[i] != '1) wait_q[i] <= wait_q[i] + 1'b1;
        if (restart[i]) masked_q[i] <= 1'b0;
        else if (!req_i[i]) masked_q[i] <= 1'b1;
      end
      // a restarting wait comes after every wait that goes on; two restarting: index order
      for (int j = 0; j < N; j++) begin
        for (int i = 0; i < N; i++) begin
          if (j == i) first_q[j][i] <= 1'b0;
          else if (restart[j] && restart[i]) first_q[j][i] <= (j < i);
          else if (restart[j] || restart[i]) first_q[j][i] <= restart[i];
        end
      end
      if (advance_i && valid && aged == '0) begin
        last_vld_q <= 1'b1;
        last_q     <= gnt_idx;
        run_q      <= keep ? run_q + 1'b1 : WeightW'(1);
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b0;
  always_ff @(posedge clk_i) init_q <= 1'b1;

  logic [N-1:0][WeightW-1:0] weight_q;
  logic [AXL_AGING_W-1:0]    limit_q;
  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
    limit_q  <= aging_limit_i;
  end

  always_comb begin
    if (!init_q) assume (!rst_ni);
    if (init_q) assume (weight_i == weight_q);
    assume ((req_i & ~pend_i) == '0);
    if (Live) begin
      assume (advance_i == valid);
      assume (pend_i == req_i);
      if (init_q) assume (aging_limit_i == limit_q);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      assert (valid == (req_i != '0));
      assert (valid == (gnt != '0));
      assert (!valid || gnt[gnt_idx]);
      for (int i = 0; i < N; i++) assert (old[i] == (wait_q[i] > AgeW'(aging_limit_i)));
      if (aged != '0) begin
        assert (gnt == oldest);
      end else if (valid) begin
        assert (qos_i[gnt_idx] == top_qos);
        // before the first round-robin grant the specification fixes no pointer
        if (keep)
          assert (gnt_idx == last_q);
          else if (last_vld_q) assert (next_found && gnt_idx == next_idx);
      end
      if (aged == '0 && last_vld_q && (elig & ~(N'(1) << last_q)) != '0 && gnt_idx == last_q)
        assert (run_q < last_wt);
      // invariant: a run is between one and the weight
      if (last_vld_q) assert (run_q >= WeightW'(1) && run_q <= last_wt);
      if (Live) begin
        for (int i = 0; i < N; i++) assert (wait_q[i] <= AgeW'(aging_limit_i) + AgeW'(N));
        // invariant: an aged requester is passed only by those whose wait began before
        for (int i = 0; i < N; i++) begin
          if (wait_q[i] > AgeW'(aging_limit_i))
            assert (wait_q[i] + AgeW'(n_first[i]) <= AgeW'(aging_limit_i) + AgeW'(N));
        end
      end
      // invariant: the order of the wait starts agrees with the counters and is transitive
      assert (order_ok);
      // invariants: the harness's state is the arbiter's
      for (int i = 0; i < N; i++) assert (wait_q[i] == u_dut.age_q[i]);
      assert (first_q == u_dut.first_q);
      assert (last_q < IdxW'(N));
      if (last_vld_q)
        assert (u_dut.last_q == last_q && u_dut.used_q == run_q);
        else assert (u_dut.last_q == IdxW'(N - 1) && u_dut.used_q == '0);
    end
  end
`else
  `AXL_ASSERT(a_gnt_onehot, (gnt & (gnt - 1'b1)) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_req, (gnt & ~req_i) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_valid_req, valid == (req_i != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_valid_gnt, valid == (gnt != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_idx, !valid || gnt[gnt_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_aged_first, aged != '0 |-> gnt == oldest, clk_i, rst_ni)
  `AXL_ASSERT(a_top_qos, aged == '0 && valid |-> qos_i[gnt_idx] == top_qos, clk_i, rst_ni)
  `AXL_ASSERT(a_keep, aged == '0 && valid && keep |-> gnt_idx == last_q, clk_i, rst_ni)
  `AXL_ASSERT(a_next,
              aged == '0 && valid && !keep && last_vld_q |-> next_found && gnt_idx == next_idx,
              clk_i, rst_ni)
  // another requester competes with the last winner
  logic rival;
  assign rival = (elig & ~(N'(1) << last_q)) != '0;
  `AXL_ASSERT(a_run_limit,
              aged == '0 && last_vld_q && rival && gnt_idx == last_q |-> run_q < last_wt, clk_i,
              rst_ni)
  `AXL_ASSERT(a_run_range, last_vld_q |-> run_q >= WeightW'(1) && run_q <= last_wt, clk_i, rst_ni)
  for (genvar i = 0; i < N; i++) begin : g_wait
    if (Live) begin : g_live
      `AXL_ASSERT(a_live, wait_q[i] <= AgeW'(aging_limit_i) + AgeW'(N), clk_i, rst_ni)
      `AXL_ASSERT(a_live_passed,
                  wait_q[i] > AgeW'(aging_limit_i)
                  |-> wait_q[i] + AgeW'(n_first[i]) <= AgeW'(aging_limit_i) + AgeW'(N),
                  clk_i, rst_ni)
    end
    `AXL_ASSERT(a_age_state, wait_q[i] == u_dut.age_q[i], clk_i, rst_ni)
    `AXL_ASSERT(a_old, old[i] == (wait_q[i] > AgeW'(aging_limit_i)), clk_i, rst_ni)
  end
  `AXL_ASSERT(a_order, order_ok, clk_i, rst_ni)
  `AXL_ASSERT(a_order_state, first_q == u_dut.first_q, clk_i, rst_ni)
  `AXL_ASSERT(a_last_range, last_q < IdxW'(N), clk_i, rst_ni)
  `AXL_ASSERT(a_rr_state, last_vld_q |-> u_dut.last_q == last_q && u_dut.used_q == run_q, clk_i,
              rst_ni)
  `AXL_ASSERT(a_rr_reset, !last_vld_q |-> u_dut.last_q == IdxW'(N - 1) && u_dut.used_q == '0,
              clk_i, rst_ni)
`endif

endmodule
