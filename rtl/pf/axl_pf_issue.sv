// -----------------------------------------------------------------------------------------------
// axl_pf_issue -- prefetch issue of the stream prefetcher: the choice and the per-bank slots.
// Function : a stream wants to issue while its next line (last + ahead) is within its depth
//            and in the stop region of its last line (boundary 4 KiB << pf_boundary), or, for a
//            stream that may cross it (hint 3), in the 2 MiB region of its last line. Its bank
//            is the region part of the hash (kept per stream) XOR the hash of the line within
//            the 2 MiB region; want and bank are registered (candidates). Per pair of banks (one
//            bank with fewer than two) one stream is chosen a cycle among the candidates that are
//            not busy (a request of theirs waits in a slot or its take is not yet applied) and
//            whose bank's slot is free and not paused: the most urgent, that is the one with the
//            smallest ahead (its next line nearest its last demand line), round-robin among
//            equals. Its request is loaded into its bank's slot (axl_pf_slot) and presented to
//            the bank until taken; the stream's next line advances only when the bank takes it.
// Latency  : a stream whose state changed at an edge is a candidate again the cycle after
//            (chosen at the earliest then) and presented at the edge after its choice; a take is
//            applied to the stream table the cycle after the handshake. pause_i is registered.
// Handshake: toward each bank valid/ready, valid and payload held until ready. grant_o has one
//            bit per stream whose take is applied this cycle (at most one per bank).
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
  input  logic [AXL_BANK_DROP_W-1:0]                     bank_drop_i,  // bank bits not in use
  // stream state (registered in the stream table)
  input  logic [NS-1:0]                                  valid_i,
  input  logic [NS-1:0][AXL_LA_W-1:0]                    last_i,
  input  logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              ahead_i,   // next - last
  input  logic [NS-1:0][AXL_PF_DEPTH_W-1:0]              depth_i,
  input  logic [NS-1:0][AXL_BANK_IDX_W-1:0]              phash_i,   // bank hash of the page
  input  logic [NS-1:0][AXL_PART_W-1:0]                  part_i,
  input  logic [NS-1:0]                                  cross_i,   // may cross the boundary
  input  logic [NS-1:0]                                  skip_i,    // next moved, or new entry
  input  logic [NS-1:0]                                  upd_i,     // state changes at this edge
  // streams whose take is applied this cycle (their next line advances)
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
  // Urgency key: ahead, compared up to KeyMax lines (a stream that far ahead of its demand has
  // KeyMax demand periods before it needs its next line; farther streams count as equal)
  localparam int unsigned KeyW = 4;
  localparam int unsigned KeyMax = (1 << KeyW) - 1;
  localparam int unsigned KeyPairs = (KeyW + 1) / 2;
  // Choosers: one a cycle per pair of banks (chooser c serves the banks b with b % NC = c)
  localparam int unsigned NC = (NB >= 2) ? 2 : 1;
  localparam int unsigned ChW = axl_w(NC);

  `AXL_ELAB_CHECK(gen_chk_streams, (NS >= 1) && (NS <= AXL_MAX_STREAMS),
                  "axl_pf_issue: stream count out of range")
  `AXL_ELAB_CHECK(gen_chk_banks, (NB >= 1) && (NB <= AXL_MAX_BANKS),
                  "axl_pf_issue: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_ahead, AXL_PF_DEPTH_W < OffSumW, "axl_pf_issue: ahead count too wide")
  `AXL_ELAB_CHECK(gen_chk_key, KeyW <= AXL_PF_DEPTH_W, "axl_pf_issue: urgency key too wide")

  logic [OffSumW-1:0]                stop_mask;  // offset bits at and above the boundary
  logic [NS-1:0][OffSumW-1:0]        off_sum;    // line in region of next, carry above
  logic [NS-1:0]                     stop_cross; // next is past the stop boundary
  logic [NS-1:0]                     wants;
  logic [NS-1:0][AXL_BANK_IDX_W-1:0] bank;       // bank of each stream's next line
  logic [NS-1:0]                     busy;       // a request of the stream is in a slot
  logic [NS-1:0]                     cand_q;     // wanted to issue, from last cycle's state
  logic [NS-1:0][AXL_BANK_IDX_W-1:0] cand_bank_q;
  logic [NS-1:0]                     upd_q;      // state changed since cand_q was computed
  logic [AXL_PF_BOUND_W-1:0]         boundary_q; // the boundary cand_q was computed with
  logic                              bound_same; // boundary_i is the one of cand_q
  logic [NS-1:0]                     eligible;
  logic [NS-1:0][2*KeyPairs-1:0]     key;        // urgency key: ahead
  logic [NB-1:0][NS-1:0]             at_bank;    // candidates by bank (from registers)
  logic [NC-1:0]                     take_choice; // the choice is loaded (prefetching enabled)
  logic [NC-1:0][NS-1:0]             urgent;     // eligible with the smallest ahead, by chooser
  logic [NB-1:0]                     slot_valid;
  logic [NB-1:0]                     pause_q;
  logic [NB-1:0]                     bank_open;  // slot free and bank not paused
  logic [NC-1:0][NS-1:0]             gnt;        // stream chosen by each chooser (one-hot)
  logic [NC-1:0][StreamW-1:0]        gnt_idx;
  logic [NC-1:0]                     choose;
  logic [NC-1:0][BankW-1:0]          push_bank;
  axl_pf_req_t [NC-1:0]              push_req;
  logic [NS-1:0]                     gnt_any;
  logic [NB-1:0]                     load;
  logic [NB-1:0][NS-1:0]             slot_busy;
  logic [NB-1:0][NS-1:0]             slot_grant;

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
      .bank_drop_i(bank_drop_i),
      .bank_o     (off_bank),
      .set_o      (unused_set),
      .tag_o      (unused_tag)
    );

    assign bank[s]     = off_bank ^ phash_i[s];
    // The candidate of the last cycle stands while the stream's state and the boundary did not
    // change since.
    assign eligible[s] = cand_q[s] && !upd_q[s] && bound_same && !busy[s] &&
                         bank_open[cand_bank_q[s][BankW-1:0]];
    for (genvar b = 0; b < NB; b++) begin : gen_at_bank
      assign at_bank[b][s] = (cand_bank_q[s][BankW-1:0] == BankW'(b));
    end
  end

  // Candidates, registered: the want test, the offset add and the bank hash of every stream
  // take a cycle of their own, and the choice starts from flops. A stream whose state changed
  // at the edge (training, allocation, take, depth change, flush) waits for its new candidate;
  // the line presented is computed from the current state, which for an eligible stream is the
  // state the candidate was computed from. A boundary change: in the cycle the new boundary_i
  // arrives, every candidate was computed with the old one (kept in boundary_q), so none is
  // eligible until the candidates of the new boundary are in, the cycle after.
  always_ff @(posedge clk_i or negedge rst_ni) begin : cand_regs
    if (!rst_ni) begin
      cand_q      <= '0;
      cand_bank_q <= '0;
      upd_q       <= '0;
      boundary_q  <= '0;
    end else begin
      cand_q      <= wants;
      cand_bank_q <= bank;
      upd_q       <= upd_i;
      boundary_q  <= boundary_i;
    end
  end

  assign bound_same = (boundary_i == boundary_q);

  always_comb begin : keys
    for (int s = 0; s < NS; s++) begin
      key[s] = (ahead_i[s] >= AXL_PF_DEPTH_W'(KeyMax)) ? (2 * KeyPairs)'(KeyMax) :
               (2 * KeyPairs)'(ahead_i[s][KeyW-1:0]);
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

  assign bank_open = ~slot_valid & ~pause_q;

  // Per chooser: urgency, then round-robin, then the request of the chosen stream. Urgency: the
  // eligible streams with the smallest ahead, found two key bits a step from the most
  // significant: of the remaining streams only those with the lowest value of the pair stay.
  // The keys come from registers, so only the eligible set is late.
  for (genvar c = 0; c < NC; c++) begin : gen_chooser
    logic [NS-1:0] elig_c;

    for (genvar s = 0; s < NS; s++) begin : gen_elig
      if (NC == 1) begin : gen_one
        assign elig_c[s] = eligible[s];
      end else begin : gen_pair
        assign elig_c[s] = eligible[s] && (cand_bank_q[s][ChW-1:0] == ChW'(c));
      end
    end

    // two key bits a step: the lowest value of the pair held by a remaining stream stays
    always_comb begin : urgency
      logic [NS-1:0]      keep;
      logic [3:0][NS-1:0] grp;   // remaining streams by the value of the key pair
      logic [2:0]         any;   // some remaining stream has the value (3: the rest)
      keep = elig_c;
      for (int i = KeyPairs - 1; i >= 0; i--) begin
        for (int v = 0; v < 4; v++) begin
          for (int s = 0; s < NS; s++) begin
            grp[v][s] = keep[s] && (key[s][2*i+:2] == 2'(v));
          end
        end
        for (int v = 0; v < 3; v++) begin
          any[v] = (grp[v] != '0);
        end
        keep = any[0] ? grp[0] : (any[1] ? grp[1] : (any[2] ? grp[2] : grp[3]));
      end
      urgent[c] = keep;
    end

    axl_rr_arb #(
      .N(NS)
    ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (urgent[c]),
      .advance_i(take_choice[c]),
      .gnt_o    (gnt[c]),
      .gnt_idx_o(gnt_idx[c]),
      .valid_o  (choose[c])
    );

    assign take_choice[c] = choose[c] && pf_enable_i;

    // Request and bank of the chosen stream (one-hot AND-OR select)
    always_comb begin : push_select
      push_req[c]  = '0;
      push_bank[c] = '0;
      for (int s = 0; s < NS; s++) begin
        if (gnt[c][s]) begin
          push_req[c].la   = push_req[c].la
                           | {last_i[s][AXL_LA_W-1:RegionW], off_sum[s][RegionW-1:0]};
          push_req[c].part = push_req[c].part | part_i[s];
          push_bank[c]     = push_bank[c] | cand_bank_q[s][BankW-1:0];
        end
      end
    end
  end

  always_comb begin : grant_merge
    gnt_any = '0;
    for (int c = 0; c < NC; c++) begin
      gnt_any = gnt_any | gnt[c];
    end
  end

  for (genvar b = 0; b < NB; b++) begin : gen_slot
    localparam int unsigned C = b % NC;  // the chooser of this bank

    // the chosen stream's bank, from the registered candidate banks
    assign load[b] = pf_enable_i && ((gnt[C] & at_bank[b]) != '0);

    axl_pf_slot #(
      .NS(NS)
    ) u_slot (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      // from the issue choice
      .load_i       (load[b]),
      .load_req_i   (push_req[C]),
      .load_stream_i(gnt[C] & at_bank[b] & {NS{pf_enable_i}}),
      .skip_i       (skip_i),
      // to the bank
      .valid_o      (slot_valid[b]),
      .req_o        (req_o[b]),
      .ready_i      (req_ready_i[b]),
      // to the table
      .busy_o       (slot_busy[b]),
      .grant_o      (slot_grant[b])
    );
  end

  assign req_valid_o = slot_valid;

  always_comb begin : slot_merge
    busy    = '0;
    grant_o = '0;
    for (int b = 0; b < NB; b++) begin
      busy    = busy | slot_busy[b];
      grant_o = grant_o | slot_grant[b];
    end
  end

  // Bank bits above the configured banks are zero (the hash drives them zero); bits of the
  // hash module's set and tag outputs are not used; ahead bits above the key are zero.
  logic unused_bank;
  assign unused_bank = ^bank;

  `AXL_ASSERT(a_issue_enabled, (load != '0) |-> pf_enable_i, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_wanted, (gnt_any & ~wants) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_not_busy, (gnt_any & busy) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_fresh, (gnt_any & upd_q) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_issue_bound, (gnt_any != '0) |-> bound_same, clk_i, rst_ni)
  for (genvar c = 0; c < NC; c++) begin : gen_chk_chooser
    `AXL_ASSERT(a_issue_bank, choose[c] |-> (push_bank[c] == bank[gnt_idx[c]][BankW-1:0]), clk_i,
                rst_ni)
    `AXL_ASSERT(a_load_bank, take_choice[c] |-> load[push_bank[c]], clk_i, rst_ni)
    for (genvar d = c + 1; d < NC; d++) begin : gen_chk_pair
      `AXL_ASSERT(a_gnt_disjoint, (gnt[c] & gnt[d]) == '0, clk_i, rst_ni)
    end
  end
  `AXL_ASSERT(a_issue_open, (load & (slot_valid | pause_q)) == '0, clk_i, rst_ni)
  `AXL_ASSERT(a_load_per_chooser, $countones(load) <= NC, clk_i, rst_ni)
  for (genvar s = 0; s < NS; s++) begin : gen_chk_stream
    // the chosen stream is as urgent as every eligible one of the banks its chooser serves
    for (genvar t = 0; t < NS; t++) begin : gen_chk_pair
      `AXL_ASSERT(a_nearest_first,
                  gnt_any[s] && eligible[t] && (cand_bank_q[s][ChW-1:0] ==
                  cand_bank_q[t][ChW-1:0] || NC == 1) |-> key[s] <= key[t],
                  clk_i, rst_ni)
    end
  end
  // A stream has at most one request in the slots.
  for (genvar b = 0; b < NB; b++) begin : gen_chk_slot
    for (genvar c = b + 1; c < NB; c++) begin : gen_chk_pair
      `AXL_ASSERT(a_busy_disjoint, (slot_busy[b] & slot_busy[c]) == '0, clk_i, rst_ni)
    end
  end
  `AXL_ASSERT_KNOWN(a_pause_known, pause_i, clk_i, rst_ni)
  `AXL_ASSERT(a_boundary_range, boundary_i <= AXL_PF_BOUND_W'(AXL_PF_BOUND_MAX), clk_i, rst_ni)

endmodule
