// -----------------------------------------------------------------------------------------------
// axl_list_pf_issue -- prefetch issue queues of the list prefetcher, one per bank.
// Function : the sources are, per context, the match window's next entry and the list reader's
//            list-line prefetch. Each cycle one source, chosen round-robin among those whose
//            bank (bank hash of the line address) has room, is pushed into that bank's queue of
//            two entries with its context's partition. The queue head goes to the bank's
//            prefetch merge; its handshake counts in the context's ISSUE_COUNT.
// Latency  : a pushed prefetch is presented from the next cycle.
// Handshake: sources push on src_valid_i with src_ready_o (the source may withdraw an entry
//            that is not taken); queue heads valid/ready toward the merges, valid and payload
//            held until ready.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_list_pf_issue
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
#(
  parameter axl_cfg_t    Cfg  = AXL_CFG_GATEWAY,
  localparam int unsigned NumCtx = Cfg.num_lpf_ctx,
  localparam int unsigned NumSrc = 2 * NumCtx
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  input  logic [AXL_BANK_DROP_W-1:0]                     bank_drop_i,  // bank bits not in use
  // sources: 2c the window of context c, 2c+1 its reader's list-line prefetch
  input  logic        [NumSrc-1:0]                      src_valid_i,
  input  logic        [NumSrc-1:0][AXL_LA_W-1:0]        src_la_i,
  output logic        [NumSrc-1:0]                      src_ready_o,
  input  logic        [NumCtx-1:0][AXL_PART_W-1:0]      ctx_part_i,
  // prefetches to the merges of the banks
  output logic        [Cfg.num_banks-1:0]               pf_valid_o,
  output axl_pf_req_t [Cfg.num_banks-1:0]               pf_o,
  input  logic        [Cfg.num_banks-1:0]               pf_ready_i,
  // prefetches taken by a bank this cycle, per context
  output logic        [NumCtx-1:0][AXL_LPF_EVT_CNT_W-1:0] issue_cnt_o
);

  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned SrcIdxW = axl_w(NumSrc);
  localparam int unsigned BankIdxW = axl_w(NumBanks);
  localparam int unsigned Depth = 2;

  `AXL_ELAB_CHECK(gen_chk_ctx, (NumCtx >= 1) && (NumCtx <= AXL_MAX_LPF_CTX),
                  "axl_list_pf_issue: context count out of range")

  logic        [NumSrc-1:0][AXL_BANK_IDX_W-1:0] src_bank;
  logic        [NumBanks-1:0]                   q_full;
  logic        [NumBanks-1:0]                   q_empty;
  logic        [NumBanks-1:0]                   q_push;
  axl_lpf_pf_t [NumBanks-1:0]                   q_head;
  logic        [NumSrc-1:0]                     src_room;
  logic        [NumSrc-1:0]                     gnt;
  logic        [SrcIdxW-1:0]                    gnt_idx;
  logic                                         gnt_valid;
  axl_lpf_pf_t                                  push_entry;

  for (genvar s = 0; s < NumSrc; s++) begin : gen_src
    logic [AXL_SET_IDX_W-1:0] unused_set;
    logic [AXL_MAX_TAG_W-1:0] unused_tag;
    axl_bank_hash #(
      .Cfg(Cfg)
    ) u_hash (
      .la_i       (src_la_i[s]),
      .hash_mask_i(hash_mask_i),
      .bank_drop_i(bank_drop_i),
      .bank_o     (src_bank[s]),
      .set_o      (unused_set),
      .tag_o      (unused_tag)
    );
    assign src_room[s] = src_valid_i[s] && !q_full[src_bank[s][BankIdxW-1:0]];
  end

  axl_rr_arb #(
    .N(NumSrc)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (src_room),
    .advance_i(gnt_valid),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (gnt_valid)
  );

  assign src_ready_o = gnt;

  // Context of each source: a constant of its index
  logic [NumSrc-1:0][AXL_LPF_CTX_IDX_W-1:0] src_ctx;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_src_ctx
    assign src_ctx[2*c]   = AXL_LPF_CTX_IDX_W'(c);
    assign src_ctx[2*c+1] = AXL_LPF_CTX_IDX_W'(c);
  end

  always_comb begin : push_data
    push_entry.req.la   = src_la_i[gnt_idx];
    push_entry.req.part = ctx_part_i[src_ctx[gnt_idx]];
    push_entry.ctx      = src_ctx[gnt_idx];
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic [$clog2(Depth+1)-1:0] unused_count;
    assign q_push[b] = gnt_valid && (src_bank[gnt_idx] == AXL_BANK_IDX_W'(b));
    axl_fifo #(
      .T    (axl_lpf_pf_t),
      .Depth(Depth)
    ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (q_push[b]),
      .data_i (push_entry),
      .full_o (q_full[b]),
      .pop_i  (pf_valid_o[b] && pf_ready_i[b]),
      .data_o (q_head[b]),
      .empty_o(q_empty[b]),
      .count_o(unused_count)
    );
    assign pf_valid_o[b] = !q_empty[b];
    assign pf_o[b]       = q_head[b].req;
    `AXL_ASSERT(a_no_push_full, q_push[b] |-> !q_full[b], clk_i, rst_ni)
    `AXL_ASSERT(a_ready_needs_valid, pf_ready_i[b] |-> pf_valid_o[b], clk_i, rst_ni)
  end

  always_comb begin : issue_count
    for (int c = 0; c < NumCtx; c++) begin
      issue_cnt_o[c] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (pf_valid_o[b] && pf_ready_i[b] && (q_head[b].ctx == AXL_LPF_CTX_IDX_W'(c))) begin
          issue_cnt_o[c] = issue_cnt_o[c] + AXL_LPF_EVT_CNT_W'(1);
        end
      end
    end
  end

  // A one-bank point does not look at the upper bank index bits.
  logic unused_bank;
  assign unused_bank = ^src_bank;

  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_requested, (gnt & ~src_room) == '0, clk_i, rst_ni)

endmodule
