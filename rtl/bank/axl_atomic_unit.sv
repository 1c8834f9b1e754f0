// -----------------------------------------------------------------------------------------------
// axl_atomic_unit -- atomic unit of a bank: line lock, operand selection, ALU stage.
// Function : an atomic performed at S2 reads its line in S3 and S4 (S4 returns the original line
//            on the read data link) and writes its result into the write merge buffer at the end
//            of S5, the ALU stage after S4; accesses read the line in S4, two cycles after their
//            S2, and see the result there (merge buffer forwarding). The lock holds back in S2
//            what would otherwise miss the result: while the atomic is in S3 every access of its
//            set (set_lock_o: same line, or a victim choice that could take its way), and while
//            it is in S4 a write of its line (line_lock_o: a whole-word write puts its words in
//            the array in S3, beside the result's write). At the end of S4 the unit registers
//            the operand word, the outbound operand and, for Compare, the swap value moved to the
//            operand's lanes (it is in the other half of the 2 x operand aligned window, the
//            neighbouring word for 8 bytes). An atomic with an uncorrectable word in its line, or
//            a Compare that does not match, writes nothing. unlock_valid_o pulses with the line
//            in S5, after the last cycle of its lock.
// Latency  : S4 to S5 one edge; merge buffer write at the end of S5; the locks combinational.
// Handshake: none; the merge buffer entry is reserved at S2 (pend_o: atomics in S4 and S5).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_atomic_unit
  import axl_pkg::*;
#(
  parameter int unsigned KeyW   = 12,  // data array location {set, way}
  parameter int unsigned SetLsb = 2,   // set field of a line address
  parameter int unsigned SetW   = 8
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // locks: the operation in S2, atomics in S3
  input  logic [AXL_LA_W-1:0]                  s2_la_i,
  input  logic                                 s2_write_i,  // the S2 operation is a write
  output logic                                 set_lock_o,
  output logic                                 line_lock_o,
  input  logic                                 s3_at_i,     // S3 holds a performed atomic
  input  logic [AXL_LA_W-1:0]                  s3_la_i,
  // the atomic in S4: request, location, line after correction and forwarding, outbound data
  output logic                                 s4_at_o,     // S4 holds a performed atomic
  input  axl_req_t                             s4_req_i,
  input  logic [KeyW-1:0]                      s4_key_i,
  input  logic [AXL_LINE_W-1:0]                s4_line_i,
  input  logic                                 s4_ue_i,     // uncorrectable word in the line
  input  logic [AXL_LINE_W-1:0]                s4_wdata_i,
  // write merge buffer insert of the result (S5)
  output logic                                 ins_o,
  output logic [KeyW-1:0]                      ins_key_o,
  output logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] ins_data_o,
  output logic [AXL_WORDS-1:0]                 ins_wmask_o,
  // merge buffer reservations of the atomics in S4 and S5
  output logic [1:0]                           pend_o,
  // the lock of a line ends (S5)
  output logic                                 unlock_valid_o,
  output logic [AXL_LA_W-1:0]                  unlock_la_o
);

  localparam int unsigned LaneW = 3;  // byte within a word
  localparam int unsigned WordBytes = AXL_WORD_W / 8;

  `AXL_ELAB_CHECK(g_chk_key, (KeyW >= 1) && (SetLsb + SetW <= AXL_LA_W),
                  "axl_atomic_unit: location or set field out of range")

  // S4 stage (registered from S3)
  logic                          s4_at_q;
  logic [AXL_LA_W-1:0]           s4_la_q;
  // S5 stage (registered from S4)
  logic                          s5_valid_q;     // an atomic is in S5 (its line is locked)
  logic                          s5_perform_q;   // and may write (no uncorrectable word)
  logic [AXL_LA_W-1:0]           s5_la_q;
  logic [KeyW-1:0]               s5_key_q;
  logic [AXL_ATOP_W-1:0]         s5_atop_q;
  logic [AXL_SIZE_W-1:0]         s5_size_q;
  logic [LaneW-1:0]              s5_lane_q;
  logic [AXL_WORD_IDX_W-1:0]     s5_word_q;
  logic [AXL_WORD_W-1:0]         s5_mem_q;
  logic [AXL_WORD_W-1:0]         s5_opd_q;
  logic [AXL_WORD_W-1:0]         s5_swap_q;
  // S4 operand selection
  logic [AXL_WORD_IDX_W-1:0]     s4_word;
  logic [LaneW-1:0]              s4_lane;
  logic [AXL_WORD_W-1:0]         s4_mem;
  logic [AXL_WORD_W-1:0]         s4_opd;
  logic [AXL_WORD_W-1:0]         s4_pair;        // the neighbouring word of the outbound data
  logic [AXL_WORD_IDX_W-1:0]     s4_pair_word;
  logic [AXL_WORD_W-1:0]         s4_swap;
  logic [LaneW-1:0]              swap_flip;      // operand size in bytes below 8
  // S5 result
  logic [AXL_WORD_W-1:0]         result;
  logic                          alu_write;

  // ---------------------------------------------------------------------------------------------
  // Locks
  // ---------------------------------------------------------------------------------------------
  // An access in S2 while the atomic is in S3 reads the line in S4 in the cycle of the result's
  // write; one a cycle later reads it after the write, through the merge buffer.
  assign set_lock_o  = s3_at_i && (s3_la_i[SetLsb+:SetW] == s2_la_i[SetLsb+:SetW]);
  assign line_lock_o = s4_at_q && s2_write_i && (s4_la_q == s2_la_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : stage_ctrl
    if (!rst_ni) begin
      s4_at_q      <= 1'b0;
      s5_valid_q   <= 1'b0;
      s5_perform_q <= 1'b0;
    end else begin
      s4_at_q      <= s3_at_i;
      s5_valid_q   <= s4_at_q;
      s5_perform_q <= s4_at_q && !s4_ue_i;
    end
  end

  always_ff @(posedge clk_i) begin : s4_line_reg
    if (s3_at_i) begin
      s4_la_q <= s3_la_i;
    end
  end

  assign s4_at_o = s4_at_q;

  // ---------------------------------------------------------------------------------------------
  // S4: operand words
  // ---------------------------------------------------------------------------------------------
  assign s4_word = s4_req_i.offset[AXL_OFFSET_W-1:LaneW];
  assign s4_lane = s4_req_i.offset[LaneW-1:0];
  assign s4_mem  = s4_line_i[AXL_WORD_W*s4_word+:AXL_WORD_W];
  assign s4_opd  = s4_wdata_i[AXL_WORD_W*s4_word+:AXL_WORD_W];
  assign s4_pair_word = s4_word ^ AXL_WORD_IDX_W'(1);
  assign s4_pair      = s4_wdata_i[AXL_WORD_W*s4_pair_word+:AXL_WORD_W];

  // The swap value of a Compare is at (operand offset XOR operand size): the next word for an
  // 8-byte operand, else the bytes of the same word with that lane flip.
  assign swap_flip = (s4_req_i.size[1:0] == 2'd3) ? '0 : LaneW'(1 << s4_req_i.size[1:0]);

  always_comb begin : swap_lanes
    for (int b = 0; b < int'(WordBytes); b++) begin
      s4_swap[8*b+:8] = s4_opd[8*(b^int'(swap_flip))+:8];
    end
    if (s4_req_i.size[1:0] == 2'd3) begin
      s4_swap = s4_pair;
    end
  end

  always_ff @(posedge clk_i) begin : s5_data
    if (s4_at_q) begin
      s5_la_q   <= s4_la_q;
      s5_key_q  <= s4_key_i;
      s5_atop_q <= s4_req_i.atop;
      s5_size_q <= s4_req_i.size;
      s5_lane_q <= s4_lane;
      s5_word_q <= s4_word;
      s5_mem_q  <= s4_mem;
      s5_opd_q  <= s4_opd;
      s5_swap_q <= s4_swap;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S5: ALU and the merge buffer write
  // ---------------------------------------------------------------------------------------------
  axl_atomic_alu u_alu (
    .atop_i  (s5_atop_q),
    .size_i  (s5_size_q),
    .lane_i  (s5_lane_q),
    .mem_i   (s5_mem_q),
    .opd_i   (s5_opd_q),
    .swap_i  (s5_swap_q),
    .result_o(result),
    .write_o (alu_write)
  );

  always_comb begin : merge_insert
    ins_o       = s5_perform_q && alu_write;
    ins_key_o   = s5_key_q;
    ins_data_o  = {AXL_WORDS{result}};
    ins_wmask_o = '0;
    ins_wmask_o[s5_word_q] = 1'b1;
  end

  assign pend_o         = 2'(s4_at_q) + 2'(s5_valid_q);
  assign unlock_valid_o = s5_valid_q;
  assign unlock_la_o    = s5_la_q;

  // Request fields other than the operation, size, offset and line are not read here.
  logic unused_req;
  assign unused_req = ^s4_req_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT(a_at_is_atomic, s4_at_q |-> (s4_req_i.op == AXL_OP_ATOMIC), clk_i, rst_ni)
  `AXL_ASSERT(a_s4_line_matches, s4_at_q |-> (s4_req_i.la == s4_la_q), clk_i, rst_ni)
  `AXL_ASSERT(a_operand_aligned,
              s4_at_q |-> ((s4_lane & LaneW'((1 << s4_req_i.size[1:0]) - 1)) == '0), clk_i, rst_ni)
  `AXL_ASSERT(a_operand_size, s4_at_q |-> (s4_req_i.size <= AXL_SIZE_W'(3)), clk_i, rst_ni)
  // Two atomics of one line are never in S4 and S5 together (the lock replays the younger one).
  `AXL_ASSERT(a_lock_serializes, s4_at_q && s5_valid_q |-> (s4_la_q != s5_la_q), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ins_known, ins_o, clk_i, rst_ni)

endmodule
