// -----------------------------------------------------------------------------------------------
// axl_prio_enc -- priority encoder, lowest set index wins.
// Function : isolates the lowest set bit (req & -req) and encodes it with an OR tree; valid_o
//            is high when any bit is set, idx_o is zero otherwise.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
module axl_prio_enc
  import axl_pkg::*;
#(
  parameter int unsigned N = 4
) (
  input  logic [N-1:0]        req_i,
  output logic [axl_w(N)-1:0] idx_o,
  output logic                valid_o
);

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
