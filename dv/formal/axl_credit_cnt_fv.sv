// -----------------------------------------------------------------------------------------------
// axl_credit_cnt_fv -- formal harness of axl_credit_cnt (SymbiYosys, make formal).
// Function : free takes and gives under the cell's handshake rules (a take only while a credit
//            is available, a give only for a credit outstanding); the first cycle is in reset.
//            Immediate assertions: the count never exceeds Max and never wraps below zero,
//            avail_o is the count above zero, each take and give moves the count by one, and
//            the count is always Max minus the credits outstanding (takes minus gives). With
//            FORMAL (make formal) the properties are immediate assertions under assumptions;
//            otherwise the same properties are concurrent assertions, run by the unit
//            testbench tb_axl_formal in Verilator (which keeps the handshake rules).
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_credit_cnt_fv (
  input logic clk_i,
  input logic rst_ni,
  input logic take_i,
  input logic give_i
);

  localparam int unsigned Max = 5;
  localparam int unsigned CntW = $clog2(Max + 1);

  logic            avail;
  logic [CntW-1:0] count;

  axl_credit_cnt #(
    .Max(Max)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (take_i),
    .give_i (give_i),
    .avail_o(avail),
    .count_o(count)
  );

  // Credits outstanding at the receiver: takes minus gives since reset
  logic [CntW:0] outst_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outst_q <= '0;
    end else begin
      outst_q <= outst_q + (CntW + 1)'(take_i) - (CntW + 1)'(give_i);
    end
  end

`ifdef FORMAL
  logic init_q = 1'b0;
  always_ff @(posedge clk_i) init_q <= 1'b1;

  logic [CntW-1:0] count_prev_q;
  logic take_prev_q;
  logic give_prev_q;
  logic live_q;  // a previous cycle out of reset exists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end
  always_ff @(posedge clk_i) begin
    count_prev_q <= count;
    take_prev_q  <= take_i;
    give_prev_q  <= give_i;
  end

  always_comb begin
    if (!init_q) assume (!rst_ni);
    if (rst_ni) begin
      if (take_i) assume (avail);
      if (give_i) assume (outst_q != '0);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (count <= CntW'(Max));
      assert (avail == (count != '0));
      assert ((CntW + 1)'(count) + outst_q == (CntW + 1)'(Max));
      if (live_q) begin
        if (take_prev_q && !give_prev_q) assert (count == count_prev_q - 1'b1);
        if (give_prev_q && !take_prev_q) assert (count == count_prev_q + 1'b1);
        if (take_prev_q == give_prev_q) assert (count == count_prev_q);
      end
    end
  end
`else
  `AXL_ASSERT(a_count_range, count <= CntW'(Max), clk_i, rst_ni)
  `AXL_ASSERT(a_avail, avail == (count != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_outstanding, (CntW + 1)'(count) + outst_q == (CntW + 1)'(Max), clk_i, rst_ni)
  `AXL_ASSERT(a_take, take_i && !give_i |=> count == $past(count) - 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_give, give_i && !take_i |=> count == $past(count) + 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_keep, take_i == give_i |=> count == $past(count), clk_i, rst_ni)
`endif

endmodule
