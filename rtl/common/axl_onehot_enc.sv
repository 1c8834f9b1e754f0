// -----------------------------------------------------------------------------------------------
// axl_onehot_enc -- one-hot to binary index encoder.
// Function : idx_o is the index of the set bit of onehot_i, built as an OR tree per index bit;
//            zero when no bit is set. The input must be one-hot or zero: with more than one
//            bit set the result is the OR of their indices. The source of the vector carries
//            the one-hot assertion, as this cell has no clock.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_onehot_enc
  import axl_pkg::*;
#(
  parameter int unsigned N = 4
) (
  // one-hot (or zero) vector
  input  logic [N-1:0]         onehot_i,
  // index of the set bit
  output logic [axl_w(N)-1:0]  idx_o
);

  localparam int unsigned IdxW = axl_w(N);

  `AXL_ELAB_CHECK(g_chk_n, N >= 1, "axl_onehot_enc: N must be at least 1")

  // Positions whose index has bit b set.
  function automatic logic [N-1:0] bit_mask_f(int unsigned b);
    logic [N-1:0] m;
    m = '0;
    for (int unsigned i = 0; i < N; i++) begin
      m[i] = ((i >> b) & 1) == 1;
    end
    return m;
  endfunction

  for (genvar b = 0; b < IdxW; b++) begin : g_bit
    localparam logic [N-1:0] Mask = bit_mask_f(b);
    assign idx_o[b] = |(onehot_i & Mask);
  end

endmodule
