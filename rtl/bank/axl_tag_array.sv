// -----------------------------------------------------------------------------------------------
// axl_tag_array -- tag and line-state array of a bank.
// Function : one 1R1W RAM word per set holding the SECDED codeword of every way's entry
//            {tag, axl_line_state_t}; a column per way, so one way is written without a
//            read-modify-write. Write entries are encoded here, then the codeword bits set in
//            wflip_i are inverted (error injection for test); read codewords are returned raw
//            so that S2 checks them in parallel with the compare.
// Latency  : read codewords valid only in the cycle after re_i (S1, which registers them, so
//            the RAM has no hold register); a read of a set written in the same cycle returns
//            the old entries (the pipeline's set hazard covers this).
// Handshake: none; one read and one write per cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_tag_array
  import axl_pkg::*;
#(
  parameter int unsigned Ways = 16,
  parameter int unsigned Sets = 256,
  parameter int unsigned EntW = 32,   // tag bits + line state bits
  parameter int unsigned CwW  = EntW + axl_secded_check_w(EntW)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  // read port (address from S0)
  input  logic                           re_i,
  input  logic [axl_w(Sets)-1:0]         raddr_i,
  output logic [Ways-1:0][CwW-1:0]       rcode_o,
  // write port (S3 or the initialization walk)
  input  logic                           we_i,
  input  logic [Ways-1:0]                wway_i,
  input  logic [axl_w(Sets)-1:0]         waddr_i,
  input  logic [Ways-1:0][EntW-1:0]      wentry_i,
  input  logic [Ways-1:0][CwW-1:0]       wflip_i    // codeword bits inverted after encoding
);

  `AXL_ELAB_CHECK(g_chk_cw, CwW == EntW + axl_secded_check_w(EntW),
                  "axl_tag_array: codeword width does not match the entry width")

  logic [Ways-1:0][CwW-1:0] wcode;

  for (genvar w = 0; w < int'(Ways); w++) begin : g_enc
    axl_secded_enc #(
      .DataW(EntW)
    ) u_enc (
      .data_i(wentry_i[w]),
      .code_o(wcode[w])
    );
  end

  axl_ram_1r1w #(
    .Width(Ways * CwW),
    .Depth(Sets),
    .ColW (CwW),
    .Hold (1'b0)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (re_i),
    .raddr_i(raddr_i),
    .rdata_o(rcode_o),
    .we_i   (we_i),
    .wbe_i  (wway_i),
    .waddr_i(waddr_i),
    .wdata_i(wcode ^ wflip_i)
  );

endmodule
