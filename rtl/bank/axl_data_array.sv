// -----------------------------------------------------------------------------------------------
// axl_data_array -- data array of a bank: eight single-port word columns of 72 bits.
// Function : address {set, way}, one whole line per access; a write enable per word column, so
//            whole 64-bit words are written without a read-modify-write. Write words are
//            SECDED-encoded here, then the codeword bits set in wflip_i are inverted (error
//            injection for test); read codewords are returned raw for correction in S4.
// Latency  : read codewords valid only in the cycle after a read (S4, which takes them then,
//            so the RAMs have no hold register).
// Handshake: none; one access (read or write) per cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_data_array
  import axl_pkg::*;
#(
  parameter int unsigned Depth = 4096  // sets x ways
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // access (S3)
  input  logic                                 en_i,
  input  logic                                 we_i,
  input  logic [AXL_WORDS-1:0]                 wword_i,   // word columns written
  input  logic [axl_w(Depth)-1:0]              addr_i,
  input  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] wdata_i,
  input  logic [AXL_WORDS-1:0][AXL_CW_W-1:0]   wflip_i,   // inverted after encoding
  // read codewords (S4)
  output logic [AXL_WORDS-1:0][AXL_CW_W-1:0]   rcode_o
);

  `AXL_ELAB_CHECK(g_chk_cw, AXL_CW_W == AXL_WORD_W + axl_secded_check_w(AXL_WORD_W),
                  "axl_data_array: stored word width does not match the code")

  for (genvar c = 0; c < int'(AXL_WORDS); c++) begin : g_col
    logic [AXL_CW_W-1:0] wcode;
    logic                col_en;

    // A write touches only its enabled columns; a read enables every column.
    assign col_en = en_i && (!we_i || wword_i[c]);

    axl_secded_enc #(
      .DataW(AXL_WORD_W)
    ) u_enc (
      .data_i(wdata_i[c]),
      .code_o(wcode)
    );

    axl_ram_sp #(
      .Width(AXL_CW_W),
      .Depth(Depth),
      .ColW (AXL_CW_W),
      .Hold (1'b0)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (col_en),
      .we_i   (we_i),
      .be_i   (1'b1),
      .addr_i (addr_i),
      .wdata_i(wcode ^ wflip_i[c]),
      .rdata_o(rcode_o[c])
    );
  end

endmodule
