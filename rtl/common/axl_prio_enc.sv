// -----------------------------------------------------------------------------------------------
// axl_prio_enc -- priority encoder, lowest set index wins.
// Function : isolates the lowest set bit (req & -req) and encodes it with an OR tree; valid_o
//            is high when any bit is set, idx_o is zero otherwise.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_prio_enc
  import axl_pkg::*;
#(
  parameter int unsigned N = 4
) (
  // requests
  input  logic [N-1:0]        req_i,
  // lowest set index, any bit set
  output logic [axl_w(N)-1:0] idx_o,
  output logic                valid_o
);

  `AXL_ELAB_CHECK(g_chk_n, N >= 1, "axl_prio_enc: N must be at least 1")

  logic [N-1:0] lowest;

  assign lowest  = req_i & (~req_i + 1'b1);
  assign valid_o = |req_i;

  axl_onehot_enc #(
    .N(N)
  ) u_enc (
    .onehot_i(lowest),
    .idx_o   (idx_o)
  );

endmodule
