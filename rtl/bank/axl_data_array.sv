// -----------------------------------------------------------------------------------------------
// axl_data_array -- data array of a bank: eight single-port word columns of 72 bits.
// Function : address {set, way}, one whole line per access; a write enable per word column, so
//            whole 64-bit words are written without a read-modify-write. Write words are
//            SECDED-encoded here, then the codeword bits set in wflip_i are inverted (error
//            injection for test); read codewords are returned raw for correction in S4. The
//            RAMs are addressed {way, set}: each way is one power segment (retention and
//            power-down inputs per way, way power gating).
// Latency  : read codewords valid only in the cycle after a read (S4, which takes them then,
//            so the RAMs have no hold register).
// Handshake: none; one access (read or write) per cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_data_array
  import axl_pkg::*;
#(
  parameter int unsigned Depth = 4096,  // sets x ways
  parameter int unsigned Ways  = 16,
  // derived
  localparam int unsigned WayW = axl_w(Ways),
  localparam int unsigned SetW = axl_w(Depth / Ways)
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
  // power inputs of each way's RAM segment (way power gating)
  input  logic [Ways-1:0]                      ret_i,
  input  logic [Ways-1:0]                      pd_i,
  // read codewords (S4)
  output logic [AXL_WORDS-1:0][AXL_CW_W-1:0]   rcode_o
);

  `AXL_ELAB_CHECK(g_chk_cw, AXL_CW_W == AXL_WORD_W + axl_secded_check_w(AXL_WORD_W),
                  "axl_data_array: stored word width does not match the code")

  `AXL_ELAB_CHECK(g_chk_key, (SetW + WayW == axl_w(Depth)) && ((Depth % Ways) == 0),
                  "axl_data_array: Depth is not sets x ways with powers of two")

  // RAM address {way, set}: the way is the upper field, so a way is one power segment.
  logic [axl_w(Depth)-1:0] ram_addr;
  assign ram_addr = {addr_i[WayW-1:0], addr_i[WayW+:SetW]};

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
      .Width  (AXL_CW_W),
      .Depth  (Depth),
      .ColW   (AXL_CW_W),
      .Hold   (1'b0),
      .PwrSegs(Ways)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (col_en),
      .we_i   (we_i),
      .be_i   (1'b1),
      .addr_i (ram_addr),
      .wdata_i(wcode ^ wflip_i[c]),
      .rdata_o(rcode_o[c]),
      .ret_i  (ret_i),
      .pd_i   (pd_i)
    );
  end

endmodule
