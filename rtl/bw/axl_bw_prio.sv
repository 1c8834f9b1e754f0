// -----------------------------------------------------------------------------------------------
// axl_bw_prio -- regulation priority of an arbiter's requests.
// Function : boosted partitions (under their minimum) have strict priority: while one of the
//            requests is boosted, only boosted requests pass. Otherwise every request passes,
//            and normal_o marks those whose partition is not demoted (over a soft limit): the
//            arbiter behind it orders them above the demoted ones by a priority key, below its
//            aging, so that a demoted request that has waited past the aging limit is served
//            (a soft limit lowers priority, it never masks). With regulation off every request
//            is normal and every request passes.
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
  // requests that compete: the boosted ones if any, else all
  output logic [N-1:0]                 req_o,
  // priority key bit of each request: its partition is not demoted
  output logic [N-1:0]                 normal_o
);

  `AXL_ELAB_CHECK(g_chk_n, N >= 1, "axl_bw_prio: N must be at least 1")

  logic [N-1:0] boosted;

  always_comb begin : classes
    for (int i = 0; i < int'(N); i++) begin
      boosted[i]  = req_i[i] && boost_i[part_i[i]];
      normal_o[i] = !demote_i[part_i[i]];
    end
  end

  assign req_o = (boosted != '0) ? boosted : req_i;

endmodule
