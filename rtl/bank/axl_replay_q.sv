// -----------------------------------------------------------------------------------------------
// axl_replay_q -- replay queue of the bank pipeline.
// Function : FIFO of demand requests (command, write data, age stamp) that met a hazard or a
//            resource shortage in S2. Replays re-enter S0 ahead of new requests. Every valid
//            entry older than the operation in S2 is compared with its line, so that a younger
//            access to a line with a queued replay replays behind it and never overtakes it;
//            younger entries are ignored, so the oldest access of a line always progresses.
// Latency  : a push is visible at the head the cycle after; the match is combinational.
// Handshake: push only when not full, pop only when not empty; the S0 arbiter reserves room
//            (count_o plus replayable operations in flight) before it issues a new request.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_replay_q
  import axl_pkg::*;
#(
  parameter int unsigned Depth = 4,
  parameter int unsigned AgeW  = 8
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // push from S2
  input  logic                         push_i,
  input  axl_req_t                     push_req_i,
  input  axl_wline_t                   push_wline_i,
  input  logic [AgeW-1:0]              push_age_i,
  // head to S0
  input  logic                         pop_i,
  output logic                         valid_o,
  output axl_req_t                     head_req_o,
  output axl_wline_t                   head_wline_o,
  output logic [AgeW-1:0]              head_age_o,
  output logic [$clog2(Depth+1)-1:0]   count_o,
  // line match against the operation in S2
  input  logic [AXL_LA_W-1:0]          match_la_i,
  input  logic [AgeW-1:0]              match_age_i,
  output logic                         match_o
);

  localparam int unsigned PtrW = axl_w(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 3, "axl_replay_q: Depth must cover S0 to S2")

  axl_req_t        req_q   [Depth];
  axl_wline_t      wline_q [Depth];
  logic [AgeW-1:0] age_q   [Depth];
  logic [AgeW-1:0] age_diff [Depth];
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] valid_d;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] count_q;
  logic [Depth-1:0] la_hit;

  assign valid_o      = valid_q[rd_ptr_q];
  assign head_req_o   = req_q[rd_ptr_q];
  assign head_wline_o = wline_q[rd_ptr_q];
  assign head_age_o   = age_q[rd_ptr_q];
  assign count_o      = count_q;

  always_comb begin : valid_next
    valid_d = valid_q;
    if (pop_i) begin
      valid_d[rd_ptr_q] = 1'b0;
    end
    if (push_i) begin
      valid_d[wr_ptr_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      valid_q <= valid_d;
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CntW'(push_i) - CntW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (push_i) begin
      req_q[wr_ptr_q]   <= push_req_i;
      wline_q[wr_ptr_q] <= push_wline_i;
      age_q[wr_ptr_q]   <= push_age_i;
    end
  end

  always_comb begin : line_match
    for (int e = 0; e < int'(Depth); e++) begin
      // older: the modular age difference is positive (ages in flight span far less than half
      // the stamp range)
      age_diff[e] = match_age_i - age_q[e];
      la_hit[e] = valid_q[e] && (req_q[e].la == match_la_i) && (age_diff[e] != '0)
               && !age_diff[e][AgeW-1];
    end
  end
  assign match_o = |la_hit;

  `AXL_ASSERT(a_no_push_full, push_i |-> !(&valid_q) || pop_i, clk_i, rst_ni)
  `AXL_ASSERT(a_no_pop_empty, pop_i |-> valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_count_range, count_q <= CntW'(Depth), clk_i, rst_ni)
  `AXL_ASSERT(a_count_matches, $countones(valid_q) == int'(count_q), clk_i, rst_ni)

endmodule
