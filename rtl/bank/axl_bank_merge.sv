// -----------------------------------------------------------------------------------------------
// axl_bank_merge -- S4 data path of the bank: SECDED correction, write merge buffer forwarding
//                   and partial-write merge of one line.
// Function : the eight codewords read in S3 are checked and corrected; words held newer in the
//            write merge buffer replace them (their array copies are stale, so their errors do
//            not count, but a poisoned buffer word counts as uncorrectable); the write's bytes
//            are merged over the result. Reports per-word
//            correctable and uncorrectable errors and the word and syndrome of the first one
//            (an uncorrectable one first).
// Latency  : combinational (S4).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_merge
  import axl_pkg::*;
(
  // data array codewords
  input  logic [AXL_WORDS-1:0][AXL_CW_W-1:0]   rcode_i,
  // write merge buffer forwarding
  input  logic                                 fwd_hit_i,
  input  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] fwd_data_i,
  input  logic [AXL_WORDS-1:0]                 fwd_wmask_i,
  input  logic [AXL_WORDS-1:0]                 fwd_poison_i,
  // write bytes merged over the line
  input  logic [AXL_LINE_W-1:0]                wr_data_i,
  input  logic [AXL_LINE_BYTES-1:0]            wr_mask_i,
  // results
  output logic [AXL_LINE_W-1:0]                line_o,     // corrected and forwarded
  output logic [AXL_LINE_W-1:0]                merged_o,   // with the write bytes
  output logic [AXL_WORDS-1:0]                 ce_o,
  output logic [AXL_WORDS-1:0]                 ue_o,
  output logic [AXL_WORD_IDX_W-1:0]            err_word_o,
  output logic [AXL_SYND_W-1:0]                err_synd_o
);

  localparam int unsigned ChkW = axl_secded_check_w(AXL_WORD_W);

  // The syndrome of a word is reported whole in the error log field.
  `AXL_ELAB_CHECK(g_chk_synd, ChkW <= AXL_SYND_W, "axl_bank_merge: syndrome too wide")

  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] corr;
  logic [AXL_WORDS-1:0][ChkW-1:0]       synd;
  logic [AXL_WORDS-1:0]                 ce_raw;
  logic [AXL_WORDS-1:0]                 ue_raw;
  logic [AXL_WORDS-1:0]                 use_fwd;
  logic [AXL_WORD_IDX_W-1:0]            ue_idx;
  logic [AXL_WORD_IDX_W-1:0]            ce_idx;
  logic                                 ue_any;
  logic                                 ce_any;

  for (genvar w = 0; w < int'(AXL_WORDS); w++) begin : g_dec
    axl_secded_dec #(
      .DataW(AXL_WORD_W)
    ) u_dec (
      .code_i    (rcode_i[w]),
      .data_o    (corr[w]),
      .syndrome_o(synd[w]),
      .ce_o      (ce_raw[w]),
      .ue_o      (ue_raw[w])
    );
  end

  assign use_fwd = fwd_hit_i ? fwd_wmask_i : '0;
  assign ce_o    = ce_raw & ~use_fwd;
  assign ue_o    = (ue_raw & ~use_fwd) | (use_fwd & fwd_poison_i);

  always_comb begin : line_build
    for (int w = 0; w < int'(AXL_WORDS); w++) begin
      line_o[AXL_WORD_W*w+:AXL_WORD_W] = use_fwd[w] ? fwd_data_i[w] : corr[w];
    end
    for (int b = 0; b < int'(AXL_LINE_BYTES); b++) begin
      merged_o[8*b+:8] = wr_mask_i[b] ? wr_data_i[8*b+:8] : line_o[8*b+:8];
    end
  end

  axl_prio_enc #(
    .N(AXL_WORDS)
  ) u_ue_enc (
    .req_i  (ue_o),
    .idx_o  (ue_idx),
    .valid_o(ue_any)
  );

  axl_prio_enc #(
    .N(AXL_WORDS)
  ) u_ce_enc (
    .req_i  (ce_o),
    .idx_o  (ce_idx),
    .valid_o(ce_any)
  );

  assign err_word_o = ue_any ? ue_idx : ce_idx;
  assign err_synd_o = AXL_SYND_W'(synd[err_word_o]);

  logic unused_ce;
  assign unused_ce = ce_any;

endmodule
