// -----------------------------------------------------------------------------------------------
// axl_credit_cnt_fv -- formal harness of axl_credit_cnt (SymbiYosys, make formal).
// Function : free takes and gives under the cell's handshake rules (a take only while a credit
//            is available, a give only for a credit outstanding); the first cycle is in reset.
//            Immediate assertions: the count never exceeds Max and never wraps below zero,
//            avail_o is the count above zero, each take and give moves the count by one, and
//            the count is always Max minus the credits outstanding (takes minus gives).
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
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

  logic init_q = 1'b0;
  always_ff @(posedge clk_i) init_q <= 1'b1;

  // Credits outstanding at the receiver: takes minus gives since reset
  logic [CntW:0] outst_q;
  logic [CntW-1:0] count_prev_q;
  logic take_prev_q;
  logic give_prev_q;
  logic live_q;  // a previous cycle out of reset exists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outst_q     <= '0;
      live_q      <= 1'b0;
    end else begin
      outst_q     <= outst_q + (CntW + 1)'(take_i) - (CntW + 1)'(give_i);
      live_q      <= 1'b1;
    end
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

endmodule
