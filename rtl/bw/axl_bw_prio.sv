// -----------------------------------------------------------------------------------------------
// axl_bw_prio -- regulation priority mask of an arbiter's requests.
// Function : keeps the requests of the highest regulation class present (boosted partitions
//            under their minimum, then normal ones, then demoted ones over a soft limit) and
//            drops the others, so that the round-robin arbiter behind it grants among the
//            highest class only. With regulation off every request is normal and the mask
//            passes every request.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bw_prio
  import axl_pkg::*;
  import axl_bw_pkg::*;
#(
  parameter int unsigned N = 2
) (
  // requests and the partition each carries
  input  logic [N-1:0]                 req_i,
  input  logic [N-1:0][AXL_PART_W-1:0] part_i,
  // regulation state (boost and demote bits of every partition)
  input  logic [AXL_MAX_PARTS-1:0]     boost_i,
  input  logic [AXL_MAX_PARTS-1:0]     demote_i,
  // requests of the highest class present
  output logic [N-1:0]                 req_o
);

  `AXL_ELAB_CHECK(g_chk_n, N >= 1, "axl_bw_prio: N must be at least 1")

  logic [N-1:0] boosted;
  logic [N-1:0] normal;

  always_comb begin : classes
    for (int i = 0; i < int'(N); i++) begin
      boosted[i] = req_i[i] && boost_i[part_i[i]];
      normal[i]  = req_i[i] && !demote_i[part_i[i]];
    end
  end

  always_comb begin : mask
    if (boosted != '0) begin
      req_o = boosted;
    end else if (normal != '0) begin
      req_o = normal;
    end else begin
      req_o = req_i;
    end
  end

endmodule
