// -----------------------------------------------------------------------------------------------
// axl_pf_issue -- prefetch issue of the stream prefetcher and its per-bank queues.
// Function : a stream wants to issue while its next line (last + ahead) is within its depth
//            and in the page of its last line. Its bank is the page part of the hash (kept per
//            stream) XOR the hash of the line within the page. Among the streams that want to
//            issue and whose bank queue has room and is not paused, one a cycle is chosen
//            round-robin, only while prefetching is enabled; its request enters that bank's
//            two-entry queue and the stream's ahead count is advanced by the caller. With
//            prefetching disabled the queues discard what the banks have not been shown yet.
// Latency  : the choice is combinational from registered stream state, queue state and pause;
//            a request reaches the bank the cycle after it is chosen. pause_i is registered.
// Handshake: toward each bank valid/ready, valid and payload held until ready. grant_o is
//            one-hot or zero.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_pf_issue
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  localparam int unsigned NS = Cfg.num_streams,
  localparam int unsigned NB = Cfg.num_banks
) (
  input  logic clk_i,
  input  logic rst_ni,
  // configuration
  input  logic                                           pf_enable_i,
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  // stream state (registered in the stream table)
  input  logic [NS-1:0]                                  valid_i,
  input  logic [NS-1:0][AXL_LA_W-1:0]                    last_i,
  input  logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              ahead_i,   // next - last
  input  logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              depth_i,
  input  logic [NS-1:0][AXL_BANK_IDX_W-1:0]              phash_i,   // bank hash of the page
  input  logic [NS-1:0][AXL_PART_W-1:0]                  part_i,
  // stream that issues this cycle (its next line advances)
  output logic [NS-1:0]                                  grant_o,
  // prefetch requests to the banks' S0
  output logic        [NB-1:0]                           req_valid_o,
  output axl_pf_req_t [NB-1:0]                           req_o,
  input  logic        [NB-1:0]                           req_ready_i,
  input  logic        [NB-1:0]                           pause_i
);

  localparam int unsigned StreamW = axl_w(NS);
  localparam int unsigned BankW = axl_w(NB);
  localparam int unsigned PageW = AXL_PAGE_LINES_W;
  localparam int unsigned OffSumW = PageW + 2;  // offset in page plus ahead, with carry room

  `AXL_ELAB_CHECK(gen_chk_streams, (NS >= 1) && (NS <= AXL_MAX_STREAMS),
                  "axl_pf_issue: stream count out of range")
  `AXL_ELAB_CHECK(gen_chk_banks, (NB >= 1) && (NB <= AXL_MAX_BANKS),
                  "axl_pf_issue: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_ahead, AXL_PF_DEPTH_W < OffSumW, "axl_pf_issue: ahead count too wide")

  logic [NS-1:0][OffSumW-1:0]        off_sum;    // line in page of next, carry above
  logic [NS-1:0]                     wants;
  logic [NS-1:0][AXL_BANK_IDX_W-1:0] bank;       // bank of each stream's next line
  logic [NS-1:0]                     eligible;
  logic [NB-1:0]                     q_full;
  logic [NB-1:0]                     pause_q;
  logic [NB-1:0]                     bank_open;  // queue has room and bank not paused
  logic [StreamW-1:0]                gnt_idx;
  logic                              gnt_any;
  logic [NB-1:0]                     push;
  axl_pf_req_t                       push_req;
  logic [BankW-1:0]                  push_bank;

  // Per stream: next line, its page test and its bank.
  for (genvar s = 0; s < NS; s++) begin : gen_stream
    logic [AXL_BANK_IDX_W-1:0] off_bank;  // hash of the line-in-page bits alone
    logic [AXL_SET_IDX_W-1:0]  unused_set;
    logic [AXL_MAX_TAG_W-1:0]  unused_tag;

    assign off_sum[s] = OffSumW'(last_i[s][PageW-1:0]) + OffSumW'(ahead_i[s]);
    assign wants[s]   = valid_i[s] && (ahead_i[s] <= depth_i[s]) &&
                        (off_sum[s][OffSumW-1:PageW] == '0);

    // The hash is linear: hash(page | line) = hash(page) ^ hash(line), and the page part is
    // kept per stream.
    axl_bank_hash #(
      .Cfg(Cfg)
    ) u_off_hash (
      .la_i       (AXL_LA_W'(off_sum[s][PageW-1:0])),
      .hash_mask_i(hash_mask_i),
      .bank_o     (off_bank),
      .set_o      (unused_set),
      .tag_o      (unused_tag)
    );

    assign bank[s]     = off_bank ^ phash_i[s];
    assign eligible[s] = wants[s] && pf_enable_i && bank_open[bank[s][BankW-1:0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pause_reg
    if (!rst_ni) begin
      pause_q <= '1;
    end else begin
      pause_q <= pause_i;
    end
  end

  assign bank_open = ~q_full & ~pause_q;

  axl_rr_arb #(
    .N(NS)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (eligible),
    .advance_i(gnt_any),
    .gnt_o    (grant_o),
    .gnt_idx_o(gnt_idx),
    .valid_o  (gnt_any)
  );

  always_comb begin : push_select
    push_req      = '0;
    push_req.la   = {last_i[gnt_idx][AXL_LA_W-1:PageW], off_sum[gnt_idx][PageW-1:0]};
    push_req.part = part_i[gnt_idx];
    push_bank     = bank[gnt_idx][BankW-1:0];
    for (int b = 0; b < NB; b++) begin
      push[b] = gnt_any && (push_bank == BankW'(b));
    end
  end

  for (genvar b = 0; b < NB; b++) begin : gen_queue
    axl_pf_queue u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      // from the issue choice
      .push_i (push[b]),
      .data_i (push_req),
      .full_o (q_full[b]),
      .flush_i(!pf_enable_i),
      // to the bank
      .valid_o(req_valid_o[b]),
      .data_o (req_o[b]),
      .ready_i(req_ready_i[b])
    );
  end

  // Bank bits above the configured banks are zero (the hash drives them zero); bits of the
  // hash module's set and tag outputs are not used.
  logic unused_bank;
  assign unused_bank = ^bank;

  `AXL_ASSERT_ONEHOT0(a_one_issue, grant_o, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_enabled, gnt_any |-> pf_enable_i, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_wanted, gnt_any |-> wants[gnt_idx], clk_i, rst_ni)
  `AXL_ASSERT(a_issue_open, gnt_any |-> !q_full[push_bank] && !pause_q[push_bank], clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_push_onehot, push, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_pause_known, pause_i, clk_i, rst_ni)

endmodule
