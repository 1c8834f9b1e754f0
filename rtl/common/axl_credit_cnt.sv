// -----------------------------------------------------------------------------------------------
// axl_credit_cnt -- credit counter of a credited link, sender side.
// Function : counts the credits held, 0 to Max; reset to Max (the receiving queue is empty).
//            take_i spends one credit (a send), give_i returns one (the receiver popped an
//            entry). A take and a give in the same cycle keep the count.
// Latency  : count_o and avail_o are registered; a credit returned at an edge can be spent in
//            the cycle after it.
// Handshake: take_i only while avail_o is high; give_i never while the count is Max (asserted).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_credit_cnt #(
  parameter int unsigned Max = 2
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // credit events
  input  logic                     take_i,
  input  logic                     give_i,
  // state
  output logic                     avail_o,
  output logic [$clog2(Max+1)-1:0] count_o
);

  localparam int unsigned CntW = $clog2(Max + 1);
  localparam logic [CntW-1:0] MaxCnt = CntW'(Max);

  `AXL_ELAB_CHECK(g_chk_max, Max >= 1, "axl_credit_cnt: Max must be at least 1")

  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;

  always_comb begin : count_next
    count_d = count_q;
    if (take_i && !give_i) begin
      count_d = count_q - 1'b1;
    end else if (give_i && !take_i) begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : count_reg
    if (!rst_ni) begin
      count_q <= MaxCnt;
    end else begin
      count_q <= count_d;
    end
  end

  assign avail_o = (count_q != '0);
  assign count_o = count_q;

  `AXL_ASSERT(a_no_take_empty, take_i |-> (count_q != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_no_give_full, give_i |-> (count_q != MaxCnt), clk_i, rst_ni)
  // The range check only exists where the counter can encode values above Max.
  if (((1 << CntW) - 1) > Max) begin : g_count_range
    `AXL_ASSERT(a_count_range, count_q <= MaxCnt, clk_i, rst_ni)
  end
  `AXL_ASSERT(a_avail, avail_o == (count_q != '0), clk_i, rst_ni)
  // Balance: each take spends one credit and each give returns one, so the count is always Max
  // minus the credits outstanding.
  `AXL_ASSERT(a_count_take, take_i && !give_i |=> count_q == $past(count_q) - 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_count_give, give_i && !take_i |=> count_q == $past(count_q) + 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_count_keep, take_i == give_i |=> count_q == $past(count_q), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {take_i, give_i}, clk_i, rst_ni)

endmodule
