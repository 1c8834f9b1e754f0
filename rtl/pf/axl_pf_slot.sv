// -----------------------------------------------------------------------------------------------
// axl_pf_slot -- prefetch request register toward one bank, with the take report to its stream.
// Function : holds the one request presented to the bank (line, partition) and the stream that
//            issued it. The stream's next-line pointer is not advanced when the request is
//            loaded: it advances only when the bank takes the request (the handshake), one cycle
//            later (grant_o). The request is live while its line is still the stream's next
//            line; a stream whose next line moved past it (its demand went beyond the line), a
//            stream entry allocated again and a flush of the table clear it (skip_i), and the
//            take of a request that is no longer live advances nothing. A live request, and a
//            taken one until its take is applied, makes its stream busy (it issues nothing
//            else).
// Latency  : a request loaded at one edge is presented from that edge on; the take (ready_i
//            with valid_o) is applied to the stream table the next cycle (grant_o), and the
//            register can be loaded again in that cycle.
// Handshake: toward the bank valid/ready, valid and payload held until ready. load_i only while
//            valid_o is low.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_pf_slot
  import axl_pkg::*;
#(
  parameter int unsigned NS = 16  // streams
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // load from the issue choice
  input  logic               load_i,
  input  axl_pf_req_t        load_req_i,
  input  logic [NS-1:0]      load_stream_i,  // the stream that issues it (one-hot, 0 unless
                                             // load_i)
  // streams whose next line moved, or whose entry was allocated again, this cycle
  input  logic [NS-1:0]      skip_i,
  // to the bank's S0 (valid/ready)
  output logic               valid_o,
  output axl_pf_req_t        req_o,
  input  logic               ready_i,
  // to the stream table and the issue choice
  output logic [NS-1:0]      busy_o,   // stream with a live request here, or a take not applied
  output logic [NS-1:0]      grant_o   // take applied this cycle: the stream's next advances
);

  logic               valid_q;
  logic               valid_d;
  logic               live_q;
  logic               live_d;
  logic               taken_q;   // the bank took the request at the last edge
  logic               take;
  logic [NS-1:0]      stream_q;  // one-hot
  axl_pf_req_t        req_q;
  logic [NS-1:0]      busy_q;
  logic [NS-1:0]      busy_d;

  assign take = valid_q && ready_i;

  always_comb begin : ctrl_next
    valid_d = (valid_q && !ready_i) || load_i;
    live_d  = live_q && ((skip_i & stream_q) == '0);
    if (load_i) begin
      // a stream that is skipped in the cycle it is chosen was chosen with its old next line
      live_d = ((skip_i & load_stream_i) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      live_q   <= 1'b0;
      taken_q  <= 1'b0;
      stream_q <= '0;
      busy_q   <= '0;
    end else begin
      busy_q  <= busy_d;
      valid_q <= valid_d;
      live_q  <= live_d;
      taken_q <= take;
      // loaded whenever the register is free (the load enable is not on this path): without a
      // load the stream is zero and the request unused, valid_q staying low
      if (!valid_q) begin
        stream_q <= load_stream_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (!valid_q) begin
      req_q <= load_req_i;
    end
  end

  // Busy, registered: the stream of a live request that waits, or whose take is applied in the
  // next cycle (a take this cycle), as it will be after this edge.
  always_comb begin : busy_next
    busy_d = load_stream_i & ~skip_i;
    if (valid_q && live_q && ((skip_i & stream_q) == '0)) begin
      busy_d = stream_q;
    end
  end

  assign valid_o = valid_q;
  assign req_o   = req_q;
  // The take of the last edge is applied now with the stream as it was before this cycle's
  // training (the table merges a same-cycle training); the register may be loaded again now,
  // and the new stream index takes effect at the edge.
  assign grant_o = (taken_q && live_q) ? stream_q : '0;
  assign busy_o  = busy_q;

  `AXL_ASSERT(a_load_free, load_i |-> !valid_q, clk_i, rst_ni)
  `AXL_ASSERT(a_req_held, valid_q && !ready_i |=> valid_q && $stable(req_q), clk_i, rst_ni)
  `AXL_ASSERT(a_stream_onehot, (valid_q || taken_q) |-> $onehot(stream_q), clk_i, rst_ni)
  `AXL_ASSERT(a_load_onehot, load_i == (load_stream_i != '0) && $onehot0(load_stream_i), clk_i,
              rst_ni)
  `AXL_ASSERT(a_busy_is, busy_q == (((valid_q || taken_q) && live_q) ? stream_q : '0), clk_i,
              rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {load_i, ready_i}, clk_i, rst_ni)

endmodule
