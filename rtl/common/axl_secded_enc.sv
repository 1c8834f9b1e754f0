// -----------------------------------------------------------------------------------------------
// axl_secded_enc -- SECDED encoder (extended Hamming code) for DataW data bits.
// Function : R = axl_secded_check_w(DataW) - 1 Hamming check bits and one overall parity bit.
//            Data bit i sits at Hamming position pos(i), the (i+1)-th position that is not a
//            power of two; Hamming check bit j is the XOR of the data bits whose position has
//            bit j set; the overall parity bit makes the XOR of the whole codeword zero.
//            code_o = {check, data}, check = {overall parity, Hamming bits [R-1:0]}.
// Latency  : combinational; each check bit is a balanced XOR tree of about DataW/2 inputs and
//            the parity bit one of DataW + R inputs (log2 depth, a fraction of a 2 ns stage).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_secded_enc
  import axl_pkg::*;
#(
  parameter int unsigned DataW = 64
) (
  // data word
  input  logic [DataW-1:0]                           data_i,
  // codeword {check, data}
  output logic [DataW+axl_secded_check_w(DataW)-1:0] code_o
);

  localparam int unsigned CheckW = axl_secded_check_w(DataW);
  localparam int unsigned HamW = CheckW - 1;

  `AXL_ELAB_CHECK(g_chk_data, DataW >= 1, "axl_secded_enc: DataW must be at least 1")

  // Hamming position of data bit i: positions 1, 2, 3, ... skipping the powers of two.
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

  // Data bits covered by Hamming check bit j.
  function automatic logic [DataW-1:0] cover_mask_f(int unsigned j);
    logic [DataW-1:0] m;
    for (int unsigned i = 0; i < DataW; i++) begin
      m[i] = ((data_pos_f(i) >> j) & 1) == 1;
    end
    return m;
  endfunction

  logic [HamW-1:0] ham;

  for (genvar j = 0; j < HamW; j++) begin : g_ham
    localparam logic [DataW-1:0] Cover = cover_mask_f(j);
    assign ham[j] = ^(data_i & Cover);
  end

  assign code_o = {^{data_i, ham}, ham, data_i};

endmodule
