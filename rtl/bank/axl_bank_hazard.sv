// -----------------------------------------------------------------------------------------------
// axl_bank_hazard -- S2 hazard detection of the bank pipeline.
// Function : set hazard: an older operation in S3, S4 or one cycle past S4 writes tag state of
//            this set (the tag read of this operation was issued before that write took
//            effect). Order hazard: the line has an older replay in the queue. Line hazards: an
//            older replayed operation of the line is in S1; an older operation in S3 or S4 puts
//            a partial write of the line into the write merge buffer or a write-back of the line
//            into the eviction buffer (not yet visible in their state). MSHR match: the entry
//            that holds the line (a copy of the allocated line addresses is kept here, as the
//            MSHR file compares none), with its state for a secondary access corrected for a
//            target added in S3; busy when the entry is allocated or in its FILL in S3. Also the
//            eviction tracker entry match of the line.
// Latency  : combinational outputs; the MSHR line table is written at allocation (S3) and
//            cleared at the free of the FILL (S3).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_hazard
  import axl_pkg::*;
#(
  parameter int unsigned NumMshr = 16,
  parameter int unsigned NumWb   = 16,  // eviction tracker entries
  parameter int unsigned SetW    = 8,
  parameter int unsigned SetLsb  = 2    // set field of a line address
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // operation in S2
  input  logic [AXL_LA_W-1:0]                 s2_la_i,
  input  logic [SetW-1:0]                     s2_set_i,
  // older tag writers
  input  logic                                s3_tagw_i,
  input  logic [SetW-1:0]                     s3_set_i,
  input  logic                                s4_tagw_i,
  input  logic [SetW-1:0]                     s4_set_i,
  input  logic                                s5_tagw_i,
  input  logic [SetW-1:0]                     s5_set_i,
  // older buffer writers of a line in S3 and S4
  input  logic                                s3_bufw_i,
  input  logic [AXL_LA_W-1:0]                 s3_la_i,
  input  logic                                s4_bufw_i,
  input  logic [AXL_LA_W-1:0]                 s4_la_i,
  // replays
  input  logic                                rq_match_i,     // older replay of the line
  input  logic                                s1_replay_i,   // replayed and older than S2
  input  logic [AXL_LA_W-1:0]                 s1_la_i,
  // MSHR allocation and free (S3)
  input  logic                                alloc_i,
  input  logic [AXL_LA_W-1:0]                 alloc_la_i,
  input  logic [AXL_MSHR_IDX_W-1:0]           alloc_idx_i,
  input  logic                                fill_i,         // FILL in S3 (free or retry)
  input  logic                                free_i,         // ... performed: entry freed
  input  logic [AXL_MSHR_IDX_W-1:0]           free_idx_i,
  // MSHR entry state and a read target added in S3
  input  axl_mshr_stat_t [AXL_MAX_MSHR-1:0]   mshr_stat_i,
  input  logic                                s3_tgt_add_i,
  input  logic [AXL_MSHR_IDX_W-1:0]           s3_tgt_idx_i,
  // eviction tracker state
  input  logic [AXL_MAX_WB_TRK-1:0]               wb_valid_i,
  input  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la_i,
  input  logic [AXL_MAX_WB_TRK-1:0]               wb_issued_i,
  // results
  output logic                                set_hazard_o,
  output logic                                order_hazard_o,
  output logic                                line_hazard_o,
  output logic                                mshr_match_o,   // an MSHR holds the line
  output logic                                mshr_busy_o,    // ... allocated or filled in S3
  output logic                                mshr_set_o,     // an MSHR holds a line of the set
  output logic [AXL_MSHR_IDX_W-1:0]           mshr_idx_o,
  output axl_mshr_stat_t                      mshr_stat_o,    // its state after S3's target
  output logic                                wb_match_o,
  output logic                                wb_issued_o,
  output logic [AXL_WB_TRK_IDX_W-1:0]         wb_idx_o
);

  localparam int unsigned MshrW = axl_w(NumMshr);

  logic [NumMshr-1:0]               mshr_valid_q;
  logic [NumMshr-1:0][AXL_LA_W-1:0] mshr_la_q;
  logic [NumMshr-1:0]               mshr_hit;
  logic [NumWb-1:0]                 wb_hit;
  logic [axl_w(NumWb)-1:0]          wb_idx;
  logic [MshrW-1:0]                 hit_idx;
  logic                             hit_any;
  logic                             alloc_hit;
  axl_mshr_stat_t                   stat;

  always_ff @(posedge clk_i or negedge rst_ni) begin : mshr_table_valid
    if (!rst_ni) begin
      mshr_valid_q <= '0;
    end else begin
      for (int m = 0; m < int'(NumMshr); m++) begin
        if (free_i && (free_idx_i == AXL_MSHR_IDX_W'(m))) begin
          mshr_valid_q[m] <= 1'b0;
        end
        if (alloc_i && (alloc_idx_i == AXL_MSHR_IDX_W'(m))) begin
          mshr_valid_q[m] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : mshr_table_la
    for (int m = 0; m < int'(NumMshr); m++) begin
      if (alloc_i && (alloc_idx_i == AXL_MSHR_IDX_W'(m))) begin
        mshr_la_q[m] <= alloc_la_i;
      end
    end
  end

  always_comb begin : mshr_compare
    for (int m = 0; m < int'(NumMshr); m++) begin
      mshr_hit[m] = mshr_valid_q[m] && (mshr_la_q[m] == s2_la_i);
    end
  end
  axl_prio_enc #(
    .N(NumMshr)
  ) u_mshr_enc (
    .req_i  (mshr_hit),
    .idx_o  (hit_idx),
    .valid_o(hit_any)
  );

  // A maintenance operation on a set waits for every refill of the set (its merged write bytes
  // may still have to be written back by the FILL).
  always_comb begin : mshr_set_compare
    mshr_set_o = 1'b0;
    for (int m = 0; m < int'(NumMshr); m++) begin
      if (mshr_valid_q[m] && (mshr_la_q[m][SetLsb+:SetW] == s2_set_i)) begin
        mshr_set_o = 1'b1;
      end
    end
  end

  // An entry allocated in S3 is not in the table yet, and its state is not valid until the next
  // cycle; an entry in its FILL in S3 may be freed in this cycle. Both make the access retry.
  assign alloc_hit    = alloc_i && (alloc_la_i == s2_la_i);
  assign mshr_match_o = hit_any || alloc_hit;
  assign mshr_idx_o   = alloc_hit ? alloc_idx_i : AXL_MSHR_IDX_W'(hit_idx);
  assign mshr_busy_o  = alloc_hit || (fill_i && (free_idx_i == AXL_MSHR_IDX_W'(hit_idx)));

  always_comb begin : mshr_state
    stat = mshr_stat_i[hit_idx];
    if (s3_tgt_add_i && (s3_tgt_idx_i == AXL_MSHR_IDX_W'(hit_idx))) begin
      stat.rd_pend    = 1'b1;
      stat.slots_free = (stat.slots_free == '0) ? '0 : stat.slots_free - 1'b1;
    end
  end
  assign mshr_stat_o = stat;

  assign set_hazard_o = (s3_tagw_i && (s3_set_i == s2_set_i))
                     || (s4_tagw_i && (s4_set_i == s2_set_i))
                     || (s5_tagw_i && (s5_set_i == s2_set_i));

  assign order_hazard_o = rq_match_i;

  assign line_hazard_o = (s1_replay_i && (s1_la_i == s2_la_i))
                      || (s3_bufw_i && (s3_la_i == s2_la_i))
                      || (s4_bufw_i && (s4_la_i == s2_la_i));

  always_comb begin : wb_compare
    for (int e = 0; e < int'(NumWb); e++) begin
      wb_hit[e] = wb_valid_i[e] && (wb_la_i[e] == s2_la_i);
    end
  end

  axl_prio_enc #(
    .N(NumWb)
  ) u_wb_enc (
    .req_i  (wb_hit),
    .idx_o  (wb_idx),
    .valid_o(wb_match_o)
  );
  assign wb_idx_o    = AXL_WB_TRK_IDX_W'(wb_idx);
  assign wb_issued_o = |(wb_hit & wb_issued_i[NumWb-1:0]);

  // Eviction tracker entries and MSHRs a configuration does not have.
  logic unused_wb;
  assign unused_wb = ^{wb_valid_i, wb_la_i, wb_issued_i, mshr_stat_i};

  `AXL_ASSERT(
    a_alloc_free_entry,
    alloc_i |-> !mshr_valid_q[alloc_idx_i[MshrW-1:0]] || (free_i && (free_idx_i == alloc_idx_i)),
    clk_i, rst_ni)
  `AXL_ASSERT(a_free_used_entry, free_i |-> mshr_valid_q[free_idx_i[MshrW-1:0]], clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_mshr_line_unique, mshr_hit, clk_i, rst_ni)

endmodule
