// -----------------------------------------------------------------------------------------------
// axl_port_wtrk -- write trackers and B channel of the port front end.
// Function : 16 trackers, one per write burst in flight, allocated at the burst's first W beat.
//            A tracker counts its lines queued toward the banks minus the completions received
//            (wack_i), notes when the burst's last beat was taken, and merges the responses:
//            SLVERR or DECERR win over OKAY (the first error is kept), EXOKAY only if every line
//            answered EXOKAY. B order within an ID is kept by a predecessor link per tracker
//            (the youngest earlier tracker of the same ID). A tracker whose burst is complete,
//            all lines acknowledged and predecessor answered is eligible; a round-robin arbiter
//            moves one eligible tracker a cycle into the B output register and frees it.
// Latency  : B is valid two cycles after the last completion (count register, then B register).
// Handshake: B valid/ready from a register; wack_i is always accepted.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_wtrk
  import axl_pkg::*;
#(
  parameter int unsigned PortIdx = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // allocation and events from the write side
  output logic                      free_avail_o,
  output logic [AXL_WTRK_IDX_W-1:0] free_idx_o,
  input  logic                      alloc_i,
  input  logic [AXL_ID_W-1:0]       alloc_id_i,
  input  axl_resp_e                 alloc_err_i,   // non-OKAY: answered without access
  input  logic                      line_i,        // a line of trk_i was queued
  input  logic                      last_i,        // the last beat of trk_i's burst was taken
  input  logic [AXL_WTRK_IDX_W-1:0] trk_i,
  // completions from the response crossbar (always accepted)
  input  logic                      wack_valid_i,
  input  axl_wack_t                 wack_i,
  // AXI4 write response channel
  output logic                      s_bvalid_o,
  input  logic                      s_bready_i,
  output logic [AXL_ID_W-1:0]       s_bid_o,
  output axl_resp_e                 s_bresp_o
);

  localparam int unsigned Trk = AXL_WR_TRK;
  localparam int unsigned TrkW = AXL_WTRK_IDX_W;
  localparam int unsigned CntW = 7;  // lines of a 4 KiB burst, 0 to 64

  logic [Trk-1:0]             used_q;
  logic [Trk-1:0]             done_q;      // the burst's last beat was taken
  logic [Trk-1:0]             pred_v_q;    // an earlier burst of the ID has no B yet
  logic [Trk-1:0][CntW-1:0]   cnt_q;       // lines queued and not yet acknowledged
  logic [Trk-1:0][AXL_RESP_W-1:0] err_q;   // first error response, OKAY if none
  logic [Trk-1:0]             allex_q;     // every acknowledged line answered EXOKAY
  logic [Trk-1:0]             anyline_q;   // at least one line was queued
  logic [Trk-1:0][TrkW-1:0]   pred_q;
  logic [Trk-1:0][AXL_ID_W-1:0] id_q;
  logic [Trk-1:0]             youngest_q;  // youngest tracker of its ID without its B
  logic                       b_v_q;
  logic [AXL_ID_W-1:0]        b_id_q;
  axl_resp_e                  b_resp_q;

  logic [TrkW-1:0] alloc_idx;
  logic [Trk-1:0]  elig;
  logic [Trk-1:0]  b_gnt;
  logic [TrkW-1:0] b_idx;
  logic            b_any;
  logic            b_load;
  logic            alloc_pred_v;
  logic [TrkW-1:0] alloc_tail;
  axl_resp_e       b_resp_n;

  axl_prio_enc #(
    .N(Trk)
  ) u_free_enc (
    .req_i  (~used_q),
    .idx_o  (alloc_idx),
    .valid_o(free_avail_o)
  );

  assign free_idx_o = alloc_idx;

  always_comb begin : eligible
    for (int t = 0; t < Trk; t++) begin
      elig[t] = used_q[t] && done_q[t] && (cnt_q[t] == '0) && !pred_v_q[t];
    end
  end

  axl_rr_arb #(
    .N(Trk)
  ) u_b_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (elig),
    .advance_i(b_load),
    .gnt_o    (b_gnt),
    .gnt_idx_o(b_idx),
    .valid_o  (b_any)
  );

  assign b_load = b_any && (!b_v_q || s_bready_i);

  always_comb begin : b_resp_merge
    if (err_q[b_idx] != AXL_RESP_OKAY) begin
      b_resp_n = axl_resp_e'(err_q[b_idx]);
    end else if (allex_q[b_idx] && anyline_q[b_idx]) begin
      b_resp_n = AXL_RESP_EXOKAY;
    end else begin
      b_resp_n = AXL_RESP_OKAY;
    end
  end

  // The youngest tracker of the allocating ID: at most one tracker of an ID carries the flag
  // (an allocation takes it from the ID's previous youngest), and a flagged tracker is in use,
  // so its ID register is current.
  logic [Trk-1:0] alloc_same_id;   // the flagged tracker of the allocating ID
  logic [Trk-1:0] b_load_oh;       // the tracker that moves into the B register now

  always_comb begin : youngest_match
    for (int t = 0; t < Trk; t++) begin
      alloc_same_id[t] = youngest_q[t] && (id_q[t] == alloc_id_i);
      b_load_oh[t]     = b_load && (b_idx == TrkW'(t));
    end
  end

  axl_onehot_enc #(
    .N(Trk)
  ) u_youngest_enc (
    .onehot_i(alloc_same_id),
    .idx_o   (alloc_tail)
  );

  // The predecessor is the ID's youngest tracker unless it answers now.
  assign alloc_pred_v = (|alloc_same_id) && !(b_load && (b_idx == alloc_tail));

  logic [Trk-1:0] add;   // a line of the tracker was queued
  logic [Trk-1:0] ack;   // a line of the tracker was acknowledged

  always_comb begin : trk_events
    for (int t = 0; t < Trk; t++) begin
      add[t] = line_i && (trk_i == TrkW'(t));
      ack[t] = wack_valid_i && (wack_i.wtrk == TrkW'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : trk_ctrl
    if (!rst_ni) begin
      used_q    <= '0;
      done_q    <= '0;
      pred_v_q  <= '0;
      cnt_q     <= '0;
      err_q     <= '0;
      allex_q   <= '0;
      anyline_q <= '0;
    end else begin
      for (int t = 0; t < Trk; t++) begin
        if (alloc_i && (alloc_idx == TrkW'(t))) begin
          used_q[t]    <= 1'b1;
          done_q[t]    <= last_i;
          pred_v_q[t]  <= alloc_pred_v;
          cnt_q[t]     <= CntW'(add[t]);
          err_q[t]     <= alloc_err_i;
          allex_q[t]   <= 1'b1;
          anyline_q[t] <= add[t];
        end else begin
          if (b_load && (b_idx == TrkW'(t))) begin
            used_q[t] <= 1'b0;
          end
          if (last_i && (trk_i == TrkW'(t))) begin
            done_q[t] <= 1'b1;
          end
          if (b_load && (pred_q[t] == b_idx)) begin
            pred_v_q[t] <= 1'b0;
          end
          cnt_q[t] <= cnt_q[t] + CntW'(add[t]) - CntW'(ack[t]);
          if (add[t]) begin
            anyline_q[t] <= 1'b1;
          end
          if (ack[t]) begin
            if (axl_resp_is_err(wack_i.resp) && (err_q[t] == AXL_RESP_OKAY)) begin
              err_q[t] <= wack_i.resp;
            end
            if (wack_i.resp != AXL_RESP_EXOKAY) begin
              allex_q[t] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : trk_info
    if (alloc_i) begin
      id_q[alloc_idx]   <= alloc_id_i;
      pred_q[alloc_idx] <= alloc_tail;
    end
  end

  // The allocation is the ID's new youngest and takes the flag from the ID's previous youngest;
  // a tracker drops it when it answers. The allocated tracker is free, the answering one is
  // not, so the two never meet in one tracker.
  always_ff @(posedge clk_i or negedge rst_ni) begin : youngest_ctrl
    if (!rst_ni) begin
      youngest_q <= '0;
    end else begin
      for (int t = 0; t < Trk; t++) begin
        if (alloc_i && (alloc_idx == TrkW'(t))) begin
          youngest_q[t] <= 1'b1;
        end else if (b_load_oh[t] || (alloc_i && alloc_same_id[t])) begin
          youngest_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : b_ctrl
    if (!rst_ni) begin
      b_v_q <= 1'b0;
    end else if (b_load) begin
      b_v_q <= 1'b1;
    end else if (s_bready_i) begin
      b_v_q <= 1'b0;
    end
  end

  // B's payload drives the port straight from these registers (reset, so that it is known
  // before the first response); it changes only with a new response.
  always_ff @(posedge clk_i or negedge rst_ni) begin : b_data
    if (!rst_ni) begin
      b_id_q   <= '0;
      b_resp_q <= AXL_RESP_OKAY;
    end else if (b_load) begin
      b_id_q   <= id_q[b_idx];
      b_resp_q <= b_resp_n;
    end
  end

  assign s_bvalid_o = b_v_q;
  assign s_bid_o    = b_id_q;
  assign s_bresp_o  = b_resp_q;

  `AXL_ASSERT(a_alloc_free, alloc_i |-> (free_avail_o && !used_q[alloc_idx]), clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_youngest_onehot, alloc_same_id, clk_i, rst_ni)
  `AXL_ASSERT(a_youngest_used, (youngest_q & ~used_q) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_event_used,
              (line_i || last_i) |-> (used_q[trk_i] || (alloc_i && (alloc_idx == trk_i))), clk_i,
              rst_ni)
  `AXL_ASSERT(a_wack_port, wack_valid_i |-> (wack_i.port == AXL_PORT_IDX_W'(PortIdx)), clk_i,
              rst_ni)
  `AXL_ASSERT(a_wack_expected,
              wack_valid_i |-> (used_q[wack_i.wtrk] && (cnt_q[wack_i.wtrk] != '0)), clk_i, rst_ni)
  `AXL_ASSERT(a_cnt_range, (line_i && !alloc_i) |-> (cnt_q[trk_i] != '1), clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_b_onehot, b_gnt, clk_i, rst_ni)
  `AXL_ASSERT(a_b_stable, (s_bvalid_o && !s_bready_i) |=> (s_bvalid_o && $stable(s_bid_o)
                          && $stable(s_bresp_o)), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_bvalid_known, s_bvalid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_b_known, s_bvalid_o |-> !$isunknown({s_bid_o, s_bresp_o}), clk_i, rst_ni)

endmodule
