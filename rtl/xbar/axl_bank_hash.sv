// -----------------------------------------------------------------------------------------------
// axl_bank_hash -- bank, set and tag of a line address under the programmable XOR bank hash.
// Function : with b bank bits and s set bits, h[i] = parity(hash_mask[i] & LA[b+31:b]) (line
//            address bits above bit 33 read as zero), bank = LA[b-1:0] ^ h, set = LA[b+s-1:b],
//            tag = LA[33:b+s]. The hash uses only bits above the bank bits, so the split can be
//            inverted by axl_line_addr. One bank: bank_o is zero and no mask is used. With
//            fewer banks in use than configured (bank sparing, degraded operation) the top
//            bank_drop_i bank bits are dropped (zero); set and tag do not change.
// Latency  : combinational.
// Handshake: none. The masks are quasi-static configuration (written only while no line is
//            valid in the cache).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_hash
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  // line address to split
  input  logic [AXL_LA_W-1:0]                            la_i,
  // hash masks, one per bank-index bit, over LA[b+31:b]
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  // bank-index bits not in use, 0 at full capacity (static configuration, Bank sparing chapter)
  input  logic [AXL_BANK_DROP_W-1:0]                     bank_drop_i,
  // split address
  output logic [AXL_BANK_IDX_W-1:0]                      bank_o,  // zero on one bank
  output logic [AXL_SET_IDX_W-1:0]                       set_o,   // zero-extended
  output logic [AXL_MAX_TAG_W-1:0]                       tag_o    // zero-extended
);

  localparam int BankBits = int'(axl_bank_bits(Cfg));
  localparam int unsigned SetBits = axl_set_bits(Cfg);
  localparam int unsigned TagBits = axl_tag_bits(Cfg);
  localparam logic [AXL_LA_W-1:0] SetMask = AXL_LA_W'((64'd1 << SetBits) - 64'd1);

  `AXL_ELAB_CHECK(gen_chk_bank_bits, BankBits <= AXL_BANK_IDX_W, "axl_bank_hash: too many banks")
  `AXL_ELAB_CHECK(gen_chk_set_bits, SetBits <= AXL_SET_IDX_W, "axl_bank_hash: too many sets")
  `AXL_ELAB_CHECK(gen_chk_tag_bits, TagBits <= AXL_MAX_TAG_W, "axl_bank_hash: tag too wide")

  logic [AXL_LA_W-1:0]        la_above_bank;  // LA >> b: {tag, set}
  logic [AXL_HASH_MASK_W-1:0] hash_in;        // LA[b+31:b], missing bits zero
  logic [AXL_BANK_IDX_W-1:0]  hash;           // h

  assign la_above_bank = la_i >> BankBits;
  assign hash_in       = AXL_HASH_MASK_W'(la_above_bank);

  // Parity per bank-index bit; bits at or above b stay zero.
  always_comb begin
    hash = '0;
    for (int i = 0; i < BankBits; i++) begin
      hash[i] = ^(hash_mask_i[i] & hash_in);
    end
  end

  // Bits at or above the bank bits in use are dropped (the bank's tag keeps them).
  always_comb begin
    bank_o = '0;
    for (int i = 0; i < BankBits; i++) begin
      bank_o[i] = (la_i[i] ^ hash[i]) && (i < BankBits - int'(bank_drop_i));
    end
  end

  assign set_o = AXL_SET_IDX_W'(la_above_bank & SetMask);
  assign tag_o = AXL_MAX_TAG_W'(la_i >> (BankBits + SetBits));

  // Masks of bank-index bits a configuration does not have are not used.
  logic unused_hash_mask;
  assign unused_hash_mask = ^{hash_mask_i, bank_drop_i};

endmodule
