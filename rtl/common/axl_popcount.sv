// -----------------------------------------------------------------------------------------------
// axl_popcount -- population count of a bit vector.
// Function : number of set bits of vec_i, summed by a balanced tree of adders (log2 N levels),
//            so that the depth grows with the logarithm of N.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_popcount #(
  parameter int unsigned N = 4
) (
  // vector
  input  logic [N-1:0]           vec_i,
  // number of set bits
  output logic [$clog2(N+1)-1:0] count_o
);

  localparam int unsigned CntW = $clog2(N + 1);
  localparam int unsigned Levels = (N <= 1) ? 0 : $clog2(N);
  localparam int unsigned Leaves = 1 << Levels;  // N rounded up to a power of two

  `AXL_ELAB_CHECK(g_chk_n, N >= 1, "axl_popcount: N must be at least 1")

  // Pairwise sums level by level, in place: at each level node i takes nodes 2i and 2i+1 of the
  // level below (not yet overwritten, as 2i >= i), which synthesizes to a balanced tree.
  always_comb begin : adder_tree
    logic [CntW-1:0] node[Leaves];
    for (int unsigned i = 0; i < Leaves; i++) begin
      node[i] = (i < N) ? CntW'(vec_i[i]) : '0;
    end
    for (int unsigned width = Leaves >> 1; width >= 1; width = width >> 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    count_o = node[0];
  end

endmodule
