// -----------------------------------------------------------------------------------------------
// axl_skid -- two-entry skid buffer that registers both valid and ready of a valid/ready link.
// Function : an output register and a skid register. in_ready_o is registered (high while the
//            skid register is empty); a transfer accepted while the output is stalled lands in
//            the skid register and moves to the output when the output drains.
// Latency  : one cycle from input transfer to out_valid_o; full throughput (one transfer per
//            cycle) while out_ready_i stays high.
// Handshake: valid/ready on both sides; out_valid_o and out_data_o come from a register and stay
//            stable until out_ready_i. No combinational path from out_ready_i to in_ready_o.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_skid #(
  parameter type T = logic
) (
  input  logic clk_i,
  input  logic rst_ni,
  // input side
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  // output side
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o
);

  logic out_valid_q;
  logic out_valid_d;
  T     out_data_q;
  logic skid_valid_q;
  logic skid_valid_d;
  T     skid_data_q;
  logic in_xfer;
  logic out_free;     // the output register is empty or drains this cycle
  logic out_load;     // load the output register (from the skid or the input)
  logic skid_load;    // park the input transfer in the skid register

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign in_xfer     = in_valid_i && in_ready_o;
  assign out_free    = !out_valid_q || out_ready_i;

  always_comb begin : ctrl_next
    out_valid_d  = out_valid_q;
    skid_valid_d = skid_valid_q;
    out_load     = 1'b0;
    skid_load    = 1'b0;
    if (out_free) begin
      // The skid entry is older than any input, which cannot transfer while the skid is full.
      out_load     = skid_valid_q || in_xfer;
      out_valid_d  = skid_valid_q || in_xfer;
      skid_valid_d = 1'b0;
    end else if (in_xfer) begin
      skid_load    = 1'b1;
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  `AXL_ASSERT(a_out_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {in_valid_i, out_ready_i}, clk_i, rst_ni)
  // Order: the skid register only holds a word behind the output register's.
  `AXL_ASSERT(a_skid_behind, skid_valid_q |-> out_valid_q, clk_i, rst_ni)
  // A transfer into an idle or draining output is the next output word.
  `AXL_ASSERT(a_in_to_out, in_xfer && out_free |=> out_valid_o && out_data_o == $past(in_data_i),
              clk_i, rst_ni)
  // A parked word is the next output word after the current one drains.
  `AXL_ASSERT(a_skid_next, skid_valid_q && out_ready_i |=> out_valid_o && out_data_o == $past
                           (skid_data_q), clk_i, rst_ni)

`ifndef SYNTHESIS
  // No loss, no duplicate: words held = transfers in minus transfers out (counter of the
  // assertion's own), and never more than two.
  logic [1:0] chk_held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : chk_held_reg
    if (!rst_ni) begin
      chk_held_q <= '0;
    end else begin
      chk_held_q <= chk_held_q + 2'(in_xfer) - 2'(out_valid_o && out_ready_i);
    end
  end
  `AXL_ASSERT(a_held, chk_held_q == 2'(out_valid_q) + 2'(skid_valid_q), clk_i, rst_ni)
  `AXL_ASSERT(a_ready_room, in_ready_o == (chk_held_q != 2'd2), clk_i, rst_ni)
`endif

endmodule
