// -----------------------------------------------------------------------------------------------
// axl_line_addr -- line address rebuilt from (tag, set, bank) under the XOR bank hash.
// Function : inverse of axl_bank_hash. {tag, set} is LA[33:b], so the hash h of the stored bits
//            is recomputed and LA[b-1:0] = bank ^ h. Tag and set bits above the configured
//            widths are ignored. One bank: la_o = {tag, set}.
// Latency  : combinational.
// Handshake: none. The masks must be the ones the bank was computed with (they change only while
//            no line is valid).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_line_addr
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  // split address
  input  logic [AXL_MAX_TAG_W-1:0]                       tag_i,
  input  logic [AXL_SET_IDX_W-1:0]                       set_i,
  input  logic [AXL_BANK_IDX_W-1:0]                      bank_i,
  // hash masks, one per bank-index bit, over LA[b+31:b]
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  // rebuilt line address
  output logic [AXL_LA_W-1:0]                            la_o
);

  localparam int BankBits = int'(axl_bank_bits(Cfg));
  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned TagBits = axl_tag_bits(Cfg);
  localparam logic [AXL_LA_W-1:0] SetMask = AXL_LA_W'((64'd1 << SetBits) - 64'd1);

  `AXL_ELAB_CHECK(gen_chk_bank_bits, BankBits <= AXL_BANK_IDX_W, "axl_line_addr: too many banks")
  `AXL_ELAB_CHECK(gen_chk_set_bits, SetBits <= AXL_SET_IDX_W, "axl_line_addr: too many sets")
  `AXL_ELAB_CHECK(gen_chk_tag_bits, TagBits <= AXL_MAX_TAG_W, "axl_line_addr: tag too wide")

  logic [AXL_LA_W-1:0]        la_above_bank;  // {tag, set} = LA >> b
  logic [AXL_HASH_MASK_W-1:0] hash_in;        // LA[b+31:b], missing bits zero
  logic [AXL_BANK_IDX_W-1:0]  hash;           // h
  logic [AXL_BANK_IDX_W-1:0]  bank_bits;      // LA[b-1:0]

  assign la_above_bank = (AXL_LA_W'(tag_i) << SetBits) | (AXL_LA_W'(set_i) & SetMask);
  assign hash_in       = AXL_HASH_MASK_W'(la_above_bank);

  always_comb begin
    hash = '0;
    for (int i = 0; i < BankBits; i++) begin
      hash[i] = ^(hash_mask_i[i] & hash_in);
    end
  end

  always_comb begin
    bank_bits = '0;
    for (int i = 0; i < BankBits; i++) begin
      bank_bits[i] = bank_i[i] ^ hash[i];
    end
  end

  assign la_o = (la_above_bank << BankBits) | AXL_LA_W'(bank_bits);

  // Bank bits and masks a configuration does not have are not used.
  logic unused_inputs;
  assign unused_inputs = ^{hash_mask_i, bank_i};

endmodule
