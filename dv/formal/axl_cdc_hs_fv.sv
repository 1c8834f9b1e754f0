// -----------------------------------------------------------------------------------------------
// axl_cdc_hs_fv -- formal harness of axl_cdc_hs (SymbiYosys multiclock, make formal).
// Function : two free-running clocks of arbitrary relative phase and rate (SymbiYosys
//            multiclock), free source valid and destination ready, and the two resets free
//            and apart (each asserted and released at any time, both low in the first cycle).
//            Each source word is its sequence number since the last reset of either domain.
//            Properties: either reset holds both halves in reset and no word is taken in reset;
//            each destination word is the next taken since that reset (none presented that was
//            not taken after it, no loss, no duplicate); one word in flight; the source ready
//            again only once its word was taken (one acknowledge a word); a word taken shown by
//            the second destination edge out of reset; once taken, the source ready again within
//            3 source, 3 destination and 2 source edges; valid and data held until taken.
//            Invariants on the handshake flops (request, acknowledge and their synchronizers
//            step like a Johnson counter) make the proof inductive. With FORMAL the properties
//            are immediate assertions; otherwise the same properties are concurrent assertions
//            at every edge of either clock (every property holds in reset too), run by the unit
//            testbench tb_axl_formal in Verilator.
// Latency  : not applicable (proof harness, not synthesized).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_cdc_hs_fv (
  input logic src_clk_i,
  input logic dst_clk_i,
  input logic src_rst_ni,
  input logic dst_rst_ni,
  input logic src_valid_i,
  input logic dst_ready_i,
  // simulation only: the concurrent assertions are checked (from the end of the first reset, so
  // that flops of random initial value that no reset edge has cleared are not checked)
  input logic check_en_i
);

  typedef logic [3:0] word_t;

  logic  any_rst_n;  // low while either reset is low
  logic  src_rst_n;  // the halves' resets, from the cell
  logic  dst_rst_n;
  logic  src_ready;
  logic  dst_valid;
  word_t dst_data;
  word_t src_seq_q;  // source transfers since the last reset of either domain
  word_t dst_seq_q;  // destination transfers since the last reset of either domain

  assign any_rst_n = src_rst_ni && dst_rst_ni;

  axl_cdc_hs #(
    .Width($bits(word_t))
  ) u_dut (
    .test_en_i  (1'b0),
    .src_clk_i  (src_clk_i),
    .src_rst_ni (src_rst_ni),
    .src_rst_no (src_rst_n),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready),
    .src_data_i (src_seq_q),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (dst_rst_ni),
    .dst_rst_no (dst_rst_n),
    .dst_valid_o(dst_valid),
    .dst_ready_i(dst_ready_i),
    .dst_data_o (dst_data)
  );

  logic  stall_q;
  word_t stall_data_q;
  always_ff @(posedge src_clk_i or negedge any_rst_n) begin
    if (!any_rst_n) src_seq_q <= '0;
    else if (src_valid_i && src_ready) src_seq_q <= src_seq_q + 1'b1;
  end
  always_ff @(posedge dst_clk_i or negedge any_rst_n) begin
    if (!any_rst_n) begin
      dst_seq_q <= '0;
      stall_q   <= 1'b0;
    end else begin
      if (dst_valid && dst_ready_i) dst_seq_q <= dst_seq_q + 1'b1;
      stall_q <= dst_valid && !dst_ready_i;
    end
  end
  always_ff @(posedge dst_clk_i) stall_data_q <= dst_data;

  word_t held;
  logic [1:0] rs;  // request synchronizer, destination side
  logic [1:0] as;  // acknowledge synchronizer, source side
  logic [5:0] ring;
  logic       johnson;
  logic       rst_any;   // either reset is low
  logic       rst_both;  // both halves are in reset
  logic [1:0] rsrc;      // reset synchronizers of each half (the other domain's reset)
  logic [1:0] rdst;
  logic       rsrc_ok;   // a reset synchronizer state that the shift of ones can reach
  logic       rdst_ok;
  assign held = src_seq_q - dst_seq_q;
  assign ring = {u_dut.req_q, rs[0], rs[1], u_dut.ack_q, as[0], as[1]};
  always_comb begin
    johnson = 1'b0;
    for (int k = 0; k <= 6; k++) begin
      if (ring == 6'(6'h3f << (6 - k)) || ring == 6'(6'h3f >> k)) johnson = 1'b1;
    end
  end
  assign rs       = u_dut.u_sync_req.sync_q;
  assign as       = u_dut.u_sync_ack.sync_q;
  assign rst_any  = !src_rst_ni || !dst_rst_ni;
  assign rst_both = !src_rst_n && !dst_rst_n;
  assign rsrc     = u_dut.u_rst_src.u_sync.sync_q;
  assign rdst     = u_dut.u_rst_dst.u_sync.sync_q;
  assign rsrc_ok  = rsrc == 2'b00 || rsrc == 2'b01 || rsrc == 2'b11;
  assign rdst_ok  = rdst == 2'b00 || rdst == 2'b01 || rdst == 2'b11;

  // The handshake in four phases, each started by an event of one domain and counted in edges
  // of the other (from the first edge that sees the event's toggle, out of reset):
  // [0] the source transfer, in destination edges until the request is seen (word presented);
  // [1] the destination transfer, in source edges while request and acknowledge are high;
  // [2] the request's fall, in destination edges while the acknowledge is high;
  // [3] the acknowledge's fall, in source edges while the source still sees it high.
  // Each phase ends within its limit: a word taken is presented by the second destination edge
  // out of reset, and once taken at the destination the source is ready again within 3
  // source, 3 destination and 2 source edges.
  localparam int unsigned NumPhase = 4;
  logic [NumPhase-1:0]      ph_event;
  logic [NumPhase-1:0]      ph_event_clk;
  logic [NumPhase-1:0]      ph_count_clk;
  logic [NumPhase-1:0]      ph_count_rst_n;
  logic [NumPhase-1:0]      ph_active;      // the phase's ring segment
  logic [NumPhase-1:0][1:0] ph_edges;       // edges counted since the event (saturating at 3)
  logic [NumPhase-1:0][1:0] ph_sync;        // the synchronizer that the phase's edges shift
  logic [NumPhase-1:0][1:0] ph_sync_exp;    // its value after that many edges
  logic [NumPhase-1:0][1:0] ph_limit;       // most edges the phase may last
  logic [NumPhase-1:0]      ph_tgl;         // event toggle, in the event's domain
  logic [NumPhase-1:0]      ph_seen;        // the toggle as the counting domain last saw it
  assign ph_event       = {u_dut.ack_q && !u_dut.ack_d, u_dut.req_q && !u_dut.req_d,
                           dst_valid && dst_ready_i, src_valid_i && src_ready};
  assign ph_event_clk   = {dst_clk_i, src_clk_i, dst_clk_i, src_clk_i};
  assign ph_count_clk   = {src_clk_i, dst_clk_i, src_clk_i, dst_clk_i};
  assign ph_count_rst_n = {src_rst_n, dst_rst_n, src_rst_n, dst_rst_n};
  assign ph_active      = {!u_dut.req_q && !u_dut.ack_q && as != 2'b00,
                           !u_dut.req_q && u_dut.ack_q, u_dut.req_q && u_dut.ack_q,
                           u_dut.req_q && !u_dut.ack_q && rs != 2'b11};
  assign ph_sync        = {as, rs, as, rs};
  assign ph_limit       = {2'd1, 2'd2, 2'd2, 2'd1};
  for (genvar k = 0; k < NumPhase; k++) begin : g_phase
    logic       tgl_q;
    logic       seen_q;
    logic [1:0] cnt_q;
    always_ff @(posedge ph_event_clk[k] or negedge any_rst_n) begin
      if (!any_rst_n) tgl_q <= 1'b0;
      else if (ph_event[k]) tgl_q <= !tgl_q;
    end
    always_ff @(posedge ph_count_clk[k] or negedge ph_count_rst_n[k]) begin
      if (!ph_count_rst_n[k]) begin
        seen_q <= 1'b0;
        cnt_q  <= 2'd0;
      end else if (seen_q != tgl_q) begin
        seen_q <= tgl_q;
        cnt_q  <= 2'd1;
      end else if (cnt_q != 2'd3) begin
        cnt_q <= cnt_q + 2'd1;
      end
    end
    assign ph_edges[k] = (seen_q != tgl_q) ? 2'd0 : cnt_q;
    assign ph_tgl[k]   = tgl_q;
    assign ph_seen[k]  = seen_q;
    // phases 0 and 1 shift ones into their synchronizer, phases 2 and 3 zeros
    if (k < 2) begin : g_ones
      assign ph_sync_exp[k] = (ph_edges[k] == 2'd0) ? 2'b00 :
                              ((ph_edges[k] == 2'd1) ? 2'b01 : 2'b11);
    end else begin : g_zeros
      assign ph_sync_exp[k] = (ph_edges[k] == 2'd0) ? 2'b11 :
                              ((ph_edges[k] == 2'd1) ? 2'b10 : 2'b00);
    end
  end

`ifdef FORMAL
  logic unused_check_en;
  assign unused_check_en = check_en_i;

  logic init_q = 1'b0;
  always_ff @(posedge src_clk_i) init_q <= 1'b1;
  always_comb begin
    if (!init_q) assume (!src_rst_ni && !dst_rst_ni);
  end

  // Every property holds in reset too, so none is conditioned on the resets.
  always_comb begin
    if (rst_any) assert (rst_both);
    if (!src_rst_n) assert (!src_ready);
    assert (held <= 4'd1);
    if (dst_valid) assert (dst_data == dst_seq_q && held == 4'd1);
    if (src_ready) assert (held == 4'd0);
    if (stall_q) assert (dst_valid && dst_data == stall_data_q);
    // invariants: request, its synchronizer, acknowledge and its synchronizer step like a
    // six-bit Johnson counter (ones fill in from the request, then zeros); a word is in flight
    // exactly from the request until the acknowledge, held in the source register; until the
    // source's first edge out of reset the handshake is idle; while the destination half is in
    // reset only the request may be high; the reset synchronizers shift ones in
    assert (johnson);
    if (!u_dut.src_up_q) assert (ring == 6'd0 && held == 4'd0);
    if (!dst_rst_n) assert (ring[4:0] == 5'd0 && !stall_q);
    assert (rsrc_ok && rdst_ok);
    // a word whose request the destination sees is presented; the handshake at rest out of
    // reset takes a word
    if (held == 4'd1 && !ph_active[0]) assert (dst_valid);
    if (ring == 6'd0 && u_dut.src_up_q) assert (src_ready);
    // each phase ends within its limit, its synchronizer shifting one value an edge; outside
    // the phase its event has been seen
    for (int k = 0; k < NumPhase; k++) begin
      if (ph_active[k]) begin
        assert (ph_edges[k] <= ph_limit[k] && ph_sync[k] == ph_sync_exp[k]);
      end else begin
        assert (ph_seen[k] == ph_tgl[k]);
      end
    end
    assert ((held == 4'd1) == (u_dut.req_q && !u_dut.ack_q));
    if (held == 4'd1) assert (u_dut.data_q == dst_seq_q);
  end
`else
  // The same properties at every edge of each clock, in reset too.
  for (genvar c = 0; c < 2; c++) begin : g_edge
    logic clk;
    if (c == 0) begin : g_src
      assign clk = src_clk_i;
    end else begin : g_dst
      assign clk = dst_clk_i;
    end
    `AXL_ASSERT(a_rst_both, rst_any |-> rst_both, clk, check_en_i)
    `AXL_ASSERT(a_rst_no_take, !src_rst_n |-> !src_ready, clk, check_en_i)
    `AXL_ASSERT(a_held_range, held <= 4'd1, clk, check_en_i)
    `AXL_ASSERT(a_dst_word, dst_valid |-> dst_data == dst_seq_q && held == 4'd1, clk, check_en_i)
    `AXL_ASSERT(a_src_ack_once, src_ready |-> held == 4'd0, clk, check_en_i)
    `AXL_ASSERT(a_dst_stall, stall_q |-> dst_valid && dst_data == stall_data_q, clk, check_en_i)
    `AXL_ASSERT(a_johnson, johnson, clk, check_en_i)
    `AXL_ASSERT(a_src_idle, !u_dut.src_up_q |-> ring == 6'd0 && held == 4'd0, clk, check_en_i)
    `AXL_ASSERT(a_dst_rst_idle, !dst_rst_n |-> ring[4:0] == 5'd0 && !stall_q, clk, check_en_i)
    `AXL_ASSERT(a_rst_sync, rsrc_ok && rdst_ok, clk, check_en_i)
    `AXL_ASSERT(a_dst_shown, held == 4'd1 && !ph_active[0] |-> dst_valid, clk, check_en_i)
    `AXL_ASSERT(a_src_rest_ready, ring == 6'd0 && u_dut.src_up_q |-> src_ready, clk, check_en_i)
    for (genvar k = 0; k < NumPhase; k++) begin : g_phase_chk
      `AXL_ASSERT(a_phase,
                  ph_active[k] |-> ph_edges[k] <= ph_limit[k] && ph_sync[k] == ph_sync_exp[k], clk,
                  1'b1)
      `AXL_ASSERT(a_phase_seen, !ph_active[k] |-> ph_seen[k] == ph_tgl[k], clk, check_en_i)
    end
    `AXL_ASSERT(a_in_flight, (held == 4'd1) == (u_dut.req_q && !u_dut.ack_q), clk, check_en_i)
    `AXL_ASSERT(a_src_word, held == 4'd1 |-> u_dut.data_q == dst_seq_q, clk, check_en_i)
  end
`endif

endmodule
