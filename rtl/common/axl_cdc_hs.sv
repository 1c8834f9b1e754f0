// -----------------------------------------------------------------------------------------------
// axl_cdc_hs -- word transfer between two asynchronous clock domains, four-phase handshake.
// Function : the source captures src_data_i in a register on accept and raises req; req crosses
//            through axl_sync; the destination presents the held word as dst_valid_o until
//            dst_ready_i, then raises ack; ack crosses back, the source drops req, the
//            destination drops ack once it sees req low, and the source is idle again when it
//            sees ack low. The data register is stable from well before req is seen in the
//            destination until ack returns (a max-delay constraint of one destination period).
//            Resets: each reset is also brought into the other domain (axl_reset_sync), so
//            either reset clears both halves at once and each half leaves reset on its own
//            clock; the resets may be asserted and released apart (each released on an edge of
//            its own clock, as by a reset synchronizer). A word taken and not delivered before
//            a reset is dropped; none is presented after it that was not taken after it.
// Latency  : source accept to dst_valid_o: 2 to 3 destination edges; one word per round trip
//            (about 3 edges of each clock plus the four synchronizer delays).
// Handshake: source valid/ready, src_ready_o from flops, low while the half is in reset.
//            Destination: dst_valid_o with dst_data_o held stable until dst_ready_i.
//            src_rst_no and dst_rst_no are the halves' resets, for logic of each domain whose
//            state belongs to the words in flight.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_cdc_hs #(
  parameter int unsigned Width = 32
) (
  // test mode: the reset synchronizers are bypassed
  input  logic             test_en_i,
  // source domain
  input  logic             src_clk_i,
  input  logic             src_rst_ni,
  output logic             src_rst_no,   // source half's reset: either reset
  input  logic             src_valid_i,
  output logic             src_ready_o,
  input  logic [Width-1:0] src_data_i,
  // destination domain
  input  logic             dst_clk_i,
  input  logic             dst_rst_ni,
  output logic             dst_rst_no,   // destination half's reset: either reset
  output logic             dst_valid_o,
  input  logic             dst_ready_i,
  output logic [Width-1:0] dst_data_o
);

  localparam int unsigned SyncStages = 2;

  // source domain state
  logic             src_rst_n;   // source half's reset
  logic             dst_rst_src; // destination reset, released on a source edge
  logic             src_up_q;    // source half out of reset: words may be taken
  logic             req_q;
  logic             req_d;
  logic [Width-1:0] data_q;
  logic             ack_src;     // ack synchronized into the source domain
  logic             src_xfer;
  // destination domain state
  logic             dst_rst_n;   // destination half's reset
  logic             src_rst_dst; // source reset, released on a destination edge
  logic             ack_q;
  logic             ack_d;
  logic             req_dst;     // req synchronized into the destination domain
  logic             dst_xfer;

  // ----- resets: either reset clears both halves; each half is released on its own clock -----
  axl_reset_sync u_rst_src (
    .clk_i    (src_clk_i),
    .rst_ni   (dst_rst_ni),
    .test_en_i(test_en_i),
    .rst_no   (dst_rst_src)
  );

  axl_reset_sync u_rst_dst (
    .clk_i    (dst_clk_i),
    .rst_ni   (src_rst_ni),
    .test_en_i(test_en_i),
    .rst_no   (src_rst_dst)
  );

  assign src_rst_n  = src_rst_ni && dst_rst_src;
  assign dst_rst_n  = dst_rst_ni && src_rst_dst;
  assign src_rst_no = src_rst_n;
  assign dst_rst_no = dst_rst_n;

  // ----- source domain -----
  // src_up_q keeps src_ready_o low in reset, so no word is taken and then cleared.
  assign src_ready_o = src_up_q && !req_q && !ack_src;
  assign src_xfer    = src_valid_i && src_ready_o;

  always_comb begin : req_next
    req_d = req_q;
    if (src_xfer) begin
      req_d = 1'b1;
    end else if (req_q && ack_src) begin
      req_d = 1'b0;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin : src_ctrl_reg
    if (!src_rst_n) begin
      src_up_q <= 1'b0;
      req_q    <= 1'b0;
    end else begin
      src_up_q <= 1'b1;
      req_q    <= req_d;
    end
  end

  always_ff @(posedge src_clk_i) begin : src_data_reg
    if (src_xfer) begin
      data_q <= src_data_i;
    end
  end

  axl_sync #(
    .Stages  (SyncStages),
    .ResetVal(1'b0)
  ) u_sync_ack (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_n),
    .d_i   (ack_q),
    .q_o   (ack_src)
  );

  // ----- destination domain -----
  axl_sync #(
    .Stages  (SyncStages),
    .ResetVal(1'b0)
  ) u_sync_req (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_n),
    .d_i   (req_q),
    .q_o   (req_dst)
  );

  assign dst_valid_o = req_dst && !ack_q;
  assign dst_data_o  = data_q;
  assign dst_xfer    = dst_valid_o && dst_ready_i;

  always_comb begin : ack_next
    ack_d = ack_q;
    if (dst_xfer) begin
      ack_d = 1'b1;
    end else if (ack_q && !req_dst) begin
      ack_d = 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin : dst_ctrl_reg
    if (!dst_rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= ack_d;
    end
  end

  `AXL_ASSERT(a_src_data_stable, req_q |=> (src_xfer || $stable(data_q)), src_clk_i, src_rst_n)
  `AXL_ASSERT(a_dst_hold, dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(dst_data_o),
              dst_clk_i, dst_rst_n)
  // One word in flight: after a source transfer the source takes no other word until the
  // handshake completes; after a destination transfer the word is not presented again.
  `AXL_ASSERT(a_src_one, src_xfer |=> !src_ready_o, src_clk_i, src_rst_n)
  `AXL_ASSERT(a_dst_once, dst_xfer |=> !dst_valid_o, dst_clk_i, dst_rst_n)
  `AXL_ASSERT(a_src_hold, req_q && !ack_src |=> req_q, src_clk_i, src_rst_n)
  `AXL_ASSERT_KNOWN(a_src_known, src_valid_i, src_clk_i, src_rst_n)
  `AXL_ASSERT_KNOWN(a_dst_known, dst_ready_i, dst_clk_i, dst_rst_n)

endmodule
