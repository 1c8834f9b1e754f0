// -----------------------------------------------------------------------------------------------
// axl_pf_lru -- least-recently-hit order of the prefetch streams (age matrix).
// Function : one flop per pair of streams (i < j) says whether i was hit before j; the pairs
//            always form a total order (index order after reset, and a touch moves one stream
//            to the most recent end). Picks, from the registered order, the least recently hit
//            stream of three candidate sets: every valid stream (replacement), the donors
//            (streams that may give a line of depth), and the donors without the first pick
//            (so that the caller can skip a donor that is the stream being raised).
// Latency  : picks combinational from the registered order; a touch takes effect the next cycle.
// Handshake: none. touch_i is one-hot or zero.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_pf_lru
  import axl_pkg::*;
#(
  parameter int unsigned N = 4
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // stream made most recently hit (one-hot or zero)
  input  logic [N-1:0] touch_i,
  // candidate sets
  input  logic [N-1:0] valid_i,   // every valid stream
  input  logic [N-1:0] donor_i,   // streams whose depth may be taken
  // least recently hit stream of each set (one-hot, zero for an empty set)
  output logic [N-1:0] lru_valid_o,
  output logic [N-1:0] lru_donor_o,
  output logic [N-1:0] lru_donor2_o  // of donor_i without lru_donor_o
);

  localparam int unsigned Pairs = N * (N - 1) / 2;
  localparam int unsigned PairW = (Pairs == 0) ? 1 : Pairs;

  `AXL_ELAB_CHECK(gen_chk_n, (N >= 1) && (N <= AXL_MAX_STREAMS), "axl_pf_lru: N out of range")

  // Index of the flop of pair (i, j), i < j, in row-major order of the upper triangle.
  function automatic int unsigned pair_idx(int unsigned i, int unsigned j);
    return i * N - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  logic [PairW-1:0] before_q;  // bit of pair (i, j): stream i was hit before stream j
  logic [PairW-1:0] before_d;
  logic [N-1:0]     donor2;

  // older(i, j): stream i was hit less recently than stream j (i != j).
  function automatic logic older(logic [PairW-1:0] ord, int unsigned i, int unsigned j);
    if (i < j) return ord[pair_idx(i, j)];
    return !ord[pair_idx(j, i)];
  endfunction

  // Least recently hit member of set c: older than every other member.
  function automatic logic [N-1:0] lru_of(logic [PairW-1:0] ord, logic [N-1:0] c);
    logic [N-1:0] r;
    for (int unsigned v = 0; v < N; v++) begin
      r[v] = c[v];
      for (int unsigned u = 0; u < N; u++) begin
        if (u != v) begin
          r[v] = r[v] && (!c[u] || older(ord, v, u));
        end
      end
    end
    return r;
  endfunction

  assign lru_valid_o  = lru_of(before_q, valid_i);
  assign lru_donor_o  = lru_of(before_q, donor_i);
  assign donor2       = donor_i & ~lru_donor_o;
  assign lru_donor2_o = lru_of(before_q, donor2);

  // A touched stream becomes more recent than every other stream.
  always_comb begin : order_next
    before_d = before_q;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = i + 1; j < N; j++) begin
        if (touch_i[i]) begin
          before_d[pair_idx(i, j)] = 1'b0;
        end else if (touch_i[j]) begin
          before_d[pair_idx(i, j)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : order_reg
    if (!rst_ni) begin
      before_q <= '1;  // index order: stream 0 least recently hit
    end else begin
      before_q <= before_d;
    end
  end

  // The order is total: every non-empty set has exactly one least recently hit member.
  `AXL_ASSERT_ONEHOT0(a_touch_onehot, touch_i, clk_i, rst_ni)
  `AXL_ASSERT(a_lru_valid_one, (valid_i != '0) == $onehot(lru_valid_o), clk_i, rst_ni)
  `AXL_ASSERT(a_lru_donor_one, (donor_i != '0) == $onehot(lru_donor_o), clk_i, rst_ni)
  `AXL_ASSERT(a_lru_donor2_one, (donor2 != '0) == $onehot(lru_donor2_o), clk_i, rst_ni)

endmodule
