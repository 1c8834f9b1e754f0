// -----------------------------------------------------------------------------------------------
// axl_atomic_alu -- 8-byte ALU of the atomic unit.
// Function : performs the AWATOP operation on one operand of 1, 2, 4 or 8 bytes at its byte
//            lanes of a 64-bit word: ADD, CLR (mem AND NOT operand), EOR, SET (OR), SMAX, SMIN,
//            UMAX, UMIN for AtomicLoad and AtomicStore in either endianness, Swap, and Compare
//            (byte-wise equality with the compare value; the swap value is written on a match).
//            The arithmetic runs in place: both values are masked to the operand's lanes, a
//            big-endian operand has its bytes reversed within its aligned window, and for the
//            signed compares the operand's sign bit is inverted, so one 64-bit add and one
//            64-bit unsigned compare serve every size and lane. Bytes outside the operand keep
//            mem_i. Unknown or reserved AWATOP values write nothing.
// Latency  : combinational.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_atomic_alu
  import axl_pkg::*;
(
  input  logic [AXL_ATOP_W-1:0] atop_i,    // AWATOP: [5:4] type, [3] big-endian, [2:0] operation
  input  logic [AXL_SIZE_W-1:0] size_i,    // operand size, log2 bytes, 0..3
  input  logic [2:0]            lane_i,    // operand's first byte, aligned to the operand size
  input  logic [AXL_WORD_W-1:0] mem_i,     // original word (little-endian byte lanes)
  input  logic [AXL_WORD_W-1:0] opd_i,     // outbound operand at its lanes (Compare: compare)
  input  logic [AXL_WORD_W-1:0] swap_i,    // Compare only: swap value, at the operand's lanes
  output logic [AXL_WORD_W-1:0] result_o,  // new word; bytes outside the operand = mem_i
  output logic                  write_o    // 0 when a Compare did not match (nothing changes)
);

  localparam int unsigned WordBytes = AXL_WORD_W / 8;
  localparam int unsigned LaneW = 3;
  localparam int unsigned OpW = 3;  // AWATOP[2:0]
  localparam int unsigned EndianBit = 3;  // AWATOP[3]

  // AWATOP[2:0] of AtomicLoad and AtomicStore
  localparam logic [OpW-1:0] OpAdd = 3'd0;
  localparam logic [OpW-1:0] OpClr = 3'd1;
  localparam logic [OpW-1:0] OpEor = 3'd2;
  localparam logic [OpW-1:0] OpSet = 3'd3;
  localparam logic [OpW-1:0] OpSmax = 3'd4;
  localparam logic [OpW-1:0] OpSmin = 3'd5;
  localparam logic [OpW-1:0] OpUmax = 3'd6;
  localparam logic [OpW-1:0] OpUmin = 3'd7;

  `AXL_ELAB_CHECK(g_chk_word, AXL_WORD_W == 64, "axl_atomic_alu: the ALU is 8 bytes wide")

  logic                  is_arith;  // AtomicLoad or AtomicStore
  logic                  is_swap;
  logic                  is_cmp;
  logic                  big_end;
  logic [OpW-1:0]        op;
  logic [WordBytes-1:0]  opd_bytes;  // byte mask of the operand
  logic [AXL_WORD_W-1:0] opd_mask;   // bit mask of the operand
  logic [AXL_WORD_W-1:0] sign_bit;   // the operand's most significant bit, in arithmetic order
  logic [LaneW-1:0]      rev_xor;    // byte index flip of a big-endian operand
  logic [AXL_WORD_W-1:0] mem_ar;     // operand lanes of mem_i in arithmetic order
  logic [AXL_WORD_W-1:0] opd_ar;
  logic [AXL_WORD_W-1:0] mem_cmp;    // with the sign bit inverted for signed compares
  logic [AXL_WORD_W-1:0] opd_cmp;
  logic                  is_signed;
  logic                  mem_less;   // mem < operand, signed or unsigned as the operation asks
  logic [AXL_WORD_W-1:0] sum;
  logic [AXL_WORD_W-1:0] res_ar;     // result in arithmetic order
  logic [AXL_WORD_W-1:0] res_ln;     // result at the byte lanes
  logic                  cmp_equal;

  // Byte index permutation of the aligned window: identity, or reversed for big-endian.
  function automatic logic [AXL_WORD_W-1:0] permute(logic [AXL_WORD_W-1:0] w,
                                                    logic [LaneW-1:0] flip);
    logic [AXL_WORD_W-1:0] r;
    for (int b = 0; b < int'(WordBytes); b++) begin
      r[8*b+:8] = w[8*(b^int'(flip))+:8];
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Decode and operand masks
  // ---------------------------------------------------------------------------------------------
  assign is_arith = (axl_atop_type(atop_i) == AXL_ATOP_STORE)
                 || (axl_atop_type(atop_i) == AXL_ATOP_LOAD);
  assign is_swap  = (atop_i == AXL_ATOP_SWAP);
  assign is_cmp   = (atop_i == AXL_ATOP_CMP);
  assign big_end  = is_arith && atop_i[EndianBit];
  assign op       = atop_i[OpW-1:0];

  always_comb begin : operand_mask
    for (int b = 0; b < int'(WordBytes); b++) begin
      opd_bytes[b] = (b >= int'(lane_i)) && (b < (int'(lane_i) + (1 << size_i[1:0])));
      opd_mask[8*b+:8] = {8{opd_bytes[b]}};
    end
  end

  // A big-endian operand of 2^size bytes is reversed within its aligned window.
  assign rev_xor = big_end ? LaneW'((1 << size_i[1:0]) - 1) : '0;

  // The sign bit is the top bit of the operand's last lane in arithmetic order.
  always_comb begin : sign_position
    sign_bit = '0;
    for (int b = 0; b < int'(WordBytes); b++) begin
      sign_bit[8*b+7] = (b == (int'(lane_i) + (1 << size_i[1:0]) - 1));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arithmetic in place
  // ---------------------------------------------------------------------------------------------
  assign mem_ar = permute(mem_i, rev_xor) & opd_mask;
  assign opd_ar = permute(opd_i, rev_xor) & opd_mask;

  // Bytes below the operand are zero in both addends, so no carry enters the operand; the carry
  // out of its top byte lands outside it and is masked off.
  assign sum = mem_ar + opd_ar;

  assign is_signed = (op == OpSmax) || (op == OpSmin);
  assign mem_cmp   = is_signed ? (mem_ar ^ sign_bit) : mem_ar;
  assign opd_cmp   = is_signed ? (opd_ar ^ sign_bit) : opd_ar;
  assign mem_less  = mem_cmp < opd_cmp;

  always_comb begin : arith_result
    unique case (op)
      OpAdd:          res_ar = sum;
      OpClr:          res_ar = mem_ar & ~opd_ar;
      OpEor:          res_ar = mem_ar ^ opd_ar;
      OpSet:          res_ar = mem_ar | opd_ar;
      OpSmax, OpUmax: res_ar = mem_less ? opd_ar : mem_ar;
      OpSmin, OpUmin: res_ar = mem_less ? mem_ar : opd_ar;
      default:        res_ar = mem_ar;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Swap, Compare and the merged word
  // ---------------------------------------------------------------------------------------------
  assign cmp_equal = ((mem_i ^ opd_i) & opd_mask) == '0;

  always_comb begin : lane_result
    if (is_swap) begin
      res_ln = opd_i;
    end else if (is_cmp) begin
      res_ln = swap_i;
    end else begin
      res_ln = permute(res_ar, rev_xor);
    end
  end

  assign write_o  = (is_arith || is_swap || (is_cmp && cmp_equal));
  assign result_o = write_o ? ((res_ln & opd_mask) | (mem_i & ~opd_mask)) : mem_i;

  // The operand size is 0 to 3; the upper size bit is not read.
  logic unused_size;
  assign unused_size = size_i[AXL_SIZE_W-1];

endmodule
