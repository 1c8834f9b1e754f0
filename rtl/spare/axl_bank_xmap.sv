// -----------------------------------------------------------------------------------------------
// axl_bank_xmap -- static select of one link group between two bank index spaces.
// Function : out_o[o] = OR over i of (sel_i[o][i] AND in_i[i]): an AND-OR multiplexer per
//            output element under a select that is at most one-hot per output. The bank array
//            uses it between logical banks (or manager slots) and physical banks, in both
//            directions; the select comes from the bank map's registers, static after the fuse
//            sample, so the multiplexer adds one AND-OR level and no cycle.
// Latency  : combinational.
// Handshake: none; each mapped link keeps its own handshake (valid, ready and credit bits are
//            in the payload and go through the same select).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_xmap #(
  parameter int unsigned W  = 1,  // bits of one element
  parameter int unsigned NI = 1,  // input elements
  parameter int unsigned NO = 1   // output elements
) (
  // select: output o takes input i
  input  logic [NO-1:0][NI-1:0] sel_i,
  // elements
  input  logic [NI-1:0][W-1:0]  in_i,
  output logic [NO-1:0][W-1:0]  out_o
);

  `AXL_ELAB_CHECK(g_chk_w, (W >= 1) && (NI >= 1) && (NO >= 1), "axl_bank_xmap: empty map")

  always_comb begin : and_or
    out_o = '0;
    for (int unsigned o = 0; o < NO; o++) begin
      for (int unsigned i = 0; i < NI; i++) begin
        out_o[o] = out_o[o] | (in_i[i] & {W{sel_i[o][i]}});
      end
    end
  end

endmodule
