// -----------------------------------------------------------------------------------------------
// axl_port_inbuf -- input buffer of one AXI4 channel of the port front end (AR, AW or W).
// Function : makes the channel's ready a flop. Transfers accepted on the AXI side that the
//            front end does not take at once wait in a flop FIFO of Depth entries; while it is
//            empty a transfer passes straight to the front end. The registered ready promises
//            room for the next cycle: it is high when fewer than Depth entries will be held
//            after this cycle's transfers, and low until init_done_i.
// Latency  : none while the buffer is empty (the AXI transfer is on out_* in its own cycle);
//            one transfer per cycle while the front end takes one per cycle. With Depth 1 a
//            transfer that had to wait costs one further cycle of ready low after it leaves.
// Handshake: AXI valid/ready on the input side (in_ready_o from a register); valid/ready towards
//            the front end, out_valid_o held with a stable payload until out_ready_i.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_inbuf #(
  parameter type         T     = logic,
  parameter int unsigned Depth = 1
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic init_done_i,  // all banks ready; ready stays low until then
  // AXI side
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  // front end side
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o
);

  localparam int unsigned CntW = $clog2(Depth + 1);

  `AXL_ELAB_CHECK(g_chk_depth, (Depth >= 1) && (Depth <= 4), "axl_port_inbuf: Depth 1 to 4")

  logic            ready_q;   // the AXI side may transfer this cycle
  logic            ready_d;
  logic            in_xfer;
  logic            out_xfer;
  logic            pass;      // the transfer goes straight to the front end
  logic            push;
  logic            q_full;
  logic            q_empty;
  logic [CntW-1:0] q_count;
  logic [CntW-1:0] count_next;
  T                q_head;

  assign in_ready_o  = ready_q;
  assign in_xfer     = in_valid_i && ready_q;
  assign out_valid_o = !q_empty || in_xfer;
  assign out_data_o  = q_empty ? in_data_i : q_head;
  assign out_xfer    = out_valid_o && out_ready_i;
  assign pass        = q_empty && in_xfer && out_ready_i;
  assign push        = in_xfer && !pass;

  axl_fifo #(
    .T    (T),
    .Depth(Depth)
  ) u_q (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push),
    .data_i (in_data_i),
    .full_o (q_full),
    .pop_i  (out_xfer && !q_empty),
    .data_o (q_head),
    .empty_o(q_empty),
    .count_o(q_count)
  );

  // Fill level after this cycle; the next cycle may push one more without a pop.
  assign count_next = q_count + CntW'(push) - CntW'(out_xfer && !q_empty);
  assign ready_d    = init_done_i && (count_next < CntW'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin : ready_reg
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  `AXL_ASSERT(a_push_room, push |-> !q_full, clk_i, rst_ni)
  `AXL_ASSERT(a_out_stable, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)),
              clk_i, rst_ni)
  `AXL_ASSERT(a_ready_init, in_ready_o |-> $past(init_done_i), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {in_valid_i, out_ready_i}, clk_i, rst_ni)

endmodule
