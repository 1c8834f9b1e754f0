// -----------------------------------------------------------------------------------------------
// axl_pf_issue -- prefetch issue of the stream prefetcher and its per-bank queues.
// Function : a stream wants to issue while its next line (last + ahead) is within its depth
//            and in the stop region of its last line (boundary 4 KiB << pf_boundary), or, for a
//            stream that may cross it (hint 3), in the 2 MiB region of its last line. Its bank
//            is the region part of the hash (kept per stream) XOR the hash of the line within
//            the 2 MiB region. Each bank has its own round-robin choice among the streams
//            that want to issue into it; while prefetching is enabled, its queue has room and
//            the bank is not paused, the chosen stream's request enters the bank's two-entry
//            queue and its ahead count is advanced by the caller. So up to one prefetch per bank
//            issues a cycle, each stream at most one. With prefetching disabled the queues
//            discard what the banks have not been shown yet.
// Latency  : the choice is combinational from registered stream state, queue state and pause;
//            a request reaches the bank the cycle after it is chosen. pause_i is registered.
// Handshake: toward each bank valid/ready, valid and payload held until ready. grant_o has
//            one bit per issuing stream (at most one per bank).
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
  input  logic [AXL_PF_BOUND_W-1:0]                      boundary_i,  // 4 KiB << boundary_i
  input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
  // stream state (registered in the stream table)
  input  logic [NS-1:0]                                  valid_i,
  input  logic [NS-1:0][AXL_LA_W-1:0]                    last_i,
  input  logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              ahead_i,   // next - last
  input  logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              depth_i,
  input  logic [NS-1:0][AXL_BANK_IDX_W-1:0]              phash_i,   // bank hash of the page
  input  logic [NS-1:0][AXL_PART_W-1:0]                  part_i,
  input  logic [NS-1:0]                                  cross_i,   // may cross the boundary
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
  localparam int unsigned RegionW = AXL_PF_REGION_W;
  localparam int unsigned OffSumW = RegionW + 1;  // offset in the 2 MiB region plus ahead, carry

  `AXL_ELAB_CHECK(gen_chk_streams, (NS >= 1) && (NS <= AXL_MAX_STREAMS),
                  "axl_pf_issue: stream count out of range")
  `AXL_ELAB_CHECK(gen_chk_banks, (NB >= 1) && (NB <= AXL_MAX_BANKS),
                  "axl_pf_issue: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_ahead, AXL_PF_DEPTH_W < OffSumW, "axl_pf_issue: ahead count too wide")

  logic [OffSumW-1:0]                stop_mask;  // offset bits at and above the boundary
  logic [NS-1:0][OffSumW-1:0]        off_sum;    // line in region of next, carry above
  logic [NS-1:0]                     stop_cross; // next is past the stop boundary
  logic [NS-1:0]                     wants;
  logic [NS-1:0][AXL_BANK_IDX_W-1:0] bank;       // bank of each stream's next line
  logic [NS-1:0]                     eligible;
  logic [NB-1:0]                     q_full;
  logic [NB-1:0]                     pause_q;
  logic [NB-1:0]                     bank_open;  // queue has room and bank not paused
  logic [NB-1:0][NS-1:0]             elig_b;     // eligible streams of each bank
  logic [NB-1:0][NS-1:0]             gnt_b;      // stream chosen by each bank (one-hot)
  logic [NB-1:0][StreamW-1:0]        gnt_idx;
  logic [NB-1:0]                     push;
  axl_pf_req_t [NB-1:0]              push_req;

  // Per stream: next line, its page test and its bank.
  for (genvar s = 0; s < NS; s++) begin : gen_stream
    logic [AXL_BANK_IDX_W-1:0] off_bank;  // hash of the line-in-page bits alone
    logic [AXL_SET_IDX_W-1:0]  unused_set;
    logic [AXL_MAX_TAG_W-1:0]  unused_tag;

    assign off_sum[s]    = OffSumW'(last_i[s][RegionW-1:0]) + OffSumW'(ahead_i[s]);
    assign stop_cross[s] = (((off_sum[s] ^ OffSumW'(last_i[s][RegionW-1:0])) & stop_mask) != '0);
    assign wants[s]      = valid_i[s] && (ahead_i[s] <= depth_i[s]) && !off_sum[s][RegionW] &&
                           (cross_i[s] || !stop_cross[s]);

    // The hash is linear: hash(region | line) = hash(region) ^ hash(line), and the region part
    // is kept per stream.
    axl_bank_hash #(
      .Cfg(Cfg)
    ) u_off_hash (
      .la_i       (AXL_LA_W'(off_sum[s][RegionW-1:0])),
      .hash_mask_i(hash_mask_i),
      .bank_o     (off_bank),
      .set_o      (unused_set),
      .tag_o      (unused_tag)
    );

    assign bank[s]     = off_bank ^ phash_i[s];
    assign eligible[s] = wants[s] && pf_enable_i && bank_open[bank[s][BankW-1:0]];
    for (genvar b = 0; b < NB; b++) begin : gen_bank_elig
      assign elig_b[b][s] = eligible[s] && (bank[s][BankW-1:0] == BankW'(b));
    end
  end

  // Offset bits at and above bit 6 + boundary_i: a carry into them leaves the stop region.
  always_comb begin : stop_bits
    for (int i = 0; i < OffSumW; i++) begin
      stop_mask[i] = (i >= AXL_PAGE_LINES_W + int'(boundary_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pause_reg
    if (!rst_ni) begin
      pause_q <= '1;
    end else begin
      pause_q <= pause_i;
    end
  end

  assign bank_open = ~q_full & ~pause_q;

  // One choice per bank; a stream's next line is in one bank, so it is chosen at most once.
  for (genvar b = 0; b < NB; b++) begin : gen_choice
    axl_rr_arb #(
      .N(NS)
    ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (elig_b[b]),
      .advance_i(push[b]),
      .gnt_o    (gnt_b[b]),
      .gnt_idx_o(gnt_idx[b]),
      .valid_o  (push[b])
    );

    always_comb begin : push_select
      push_req[b]      = '0;
      push_req[b].la   = {last_i[gnt_idx[b]][AXL_LA_W-1:RegionW],
                          off_sum[gnt_idx[b]][RegionW-1:0]};
      push_req[b].part = part_i[gnt_idx[b]];
    end
  end

  always_comb begin : grant_merge
    grant_o = '0;
    for (int b = 0; b < NB; b++) begin
      grant_o = grant_o | gnt_b[b];
    end
  end

  for (genvar b = 0; b < NB; b++) begin : gen_queue
    axl_pf_queue u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      // from the issue choice
      .push_i (push[b]),
      .data_i (push_req[b]),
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

  `AXL_ASSERT(a_issue_enabled, (grant_o != '0) |-> pf_enable_i, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_wanted, (grant_o & ~wants) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_open, (push & (q_full | pause_q)) == '0, clk_i, rst_ni)
  for (genvar b = 0; b < NB; b++) begin : gen_chk_choice
    `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt_b[b], clk_i, rst_ni)
    for (genvar c = b + 1; c < NB; c++) begin : gen_chk_pair
      `AXL_ASSERT(a_gnt_disjoint, (gnt_b[b] & gnt_b[c]) == '0, clk_i, rst_ni)
    end
  end
  `AXL_ASSERT_KNOWN(a_pause_known, pause_i, clk_i, rst_ni)
  `AXL_ASSERT(a_boundary_range, boundary_i <= AXL_PF_BOUND_W'(AXL_PF_BOUND_MAX), clk_i, rst_ni)

endmodule
