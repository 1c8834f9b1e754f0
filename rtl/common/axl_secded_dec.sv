// -----------------------------------------------------------------------------------------------
// axl_secded_dec -- SECDED decoder (extended Hamming code) for DataW data bits.
// Function : code_i = {check, data} as built by axl_secded_enc. syndrome_o = {overall parity
//            of the codeword, recomputed Hamming bits XOR stored ones}; zero on a clean word.
//            Odd parity and a Hamming syndrome that names a codeword position: single-bit
//            error, corrected in data_o when it hits a data bit, ce_o high (also for an error
//            in a check bit). Even parity with a nonzero Hamming syndrome, or odd parity with a
//            syndrome that names no position: uncorrectable, ue_o high, data_o uncorrected.
// Latency  : combinational: XOR trees for the syndrome, then a per-bit syndrome compare and
//            flip (log2 depth; well inside a 2 ns stage with the array read before it).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_secded_dec
  import axl_pkg::*;
#(
  parameter int unsigned DataW = 64
) (
  // stored codeword {check, data}
  input  logic [DataW+axl_secded_check_w(DataW)-1:0] code_i,
  // corrected data, syndrome and error flags
  output logic [DataW-1:0]                           data_o,
  output logic [axl_secded_check_w(DataW)-1:0]       syndrome_o,
  output logic                                       ce_o,
  output logic                                       ue_o
);

  localparam int unsigned CheckW = axl_secded_check_w(DataW);
  localparam int unsigned HamW = CheckW - 1;
  localparam int unsigned LastPos = DataW + HamW;  // highest Hamming position in use

  `AXL_ELAB_CHECK(g_chk_data, DataW >= 1, "axl_secded_dec: DataW must be at least 1")

  function automatic int unsigned data_pos_f(int unsigned i);
    int unsigned pos;
    int unsigned seen;
    pos  = 0;
    seen = 0;
    while (seen <= i) begin
      pos++;
      if ((pos & (pos - 1)) != 0) begin
        seen++;
      end
    end
    return pos;
  endfunction

  function automatic logic [DataW-1:0] cover_mask_f(int unsigned j);
    logic [DataW-1:0] m;
    for (int unsigned i = 0; i < DataW; i++) begin
      m[i] = ((data_pos_f(i) >> j) & 1) == 1;
    end
    return m;
  endfunction

  logic [DataW-1:0] data;
  logic [HamW-1:0]  ham_stored;
  logic             parity_stored;
  logic [HamW-1:0]  ham_synd;
  logic             parity_err;
  logic             synd_valid_pos;

  assign data          = code_i[DataW-1:0];
  assign ham_stored    = code_i[DataW+:HamW];
  assign parity_stored = code_i[DataW+HamW];

  for (genvar j = 0; j < HamW; j++) begin : g_synd
    localparam logic [DataW-1:0] Cover = cover_mask_f(j);
    assign ham_synd[j] = ham_stored[j] ^ (^(data & Cover));
  end

  assign parity_err = ^{parity_stored, ham_stored, data};
  // A Hamming syndrome above the last position in use names no bit (only with three or more
  // errors); where every syndrome value is a position the check is constant.
  if (((1 << HamW) - 1) > LastPos) begin : g_pos_check
    assign synd_valid_pos = (ham_synd <= HamW'(LastPos));
  end else begin : g_pos_all
    assign synd_valid_pos = 1'b1;
  end
  assign syndrome_o = {parity_err, ham_synd};

  // A data bit flips when the syndrome names its position and the parity says one error.
  for (genvar i = 0; i < DataW; i++) begin : g_fix
    localparam logic [HamW-1:0] Pos = HamW'(data_pos_f(i));
    assign data_o[i] = data[i] ^ (parity_err && (ham_synd == Pos));
  end

  assign ce_o = parity_err && synd_valid_pos;
  assign ue_o = (!parity_err && (ham_synd != '0)) || (parity_err && !synd_valid_pos);

endmodule
