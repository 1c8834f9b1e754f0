// -----------------------------------------------------------------------------------------------
// axl_bank_hazard -- S2 hazard detection of the bank pipeline.
// Function : set hazard: an older operation in S3, S4 or one cycle past S4 writes tag state of
//            this set (the tag read of this operation was issued before that write took
//            effect). Line hazards: the line has a queued replay or a replayed operation in S1
//            (so a younger access never overtakes an older replaying one); an older operation
//            in S3 or S4 puts a partial write of the line into the write merge buffer or a
//            write-back of the line into the eviction buffer (not yet visible in their state);
//            an MSHR holds the line (a copy of the allocated line addresses is kept here, as the
//            MSHR file compares none). Also the eviction buffer entry match of the line.
// Latency  : combinational outputs; the MSHR line table is written at allocation (S3) and
//            cleared at the free of the FILL (S3).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_hazard
  import axl_pkg::*;
#(
  parameter int unsigned NumMshr = 16,
  parameter int unsigned NumWb   = 8,
  parameter int unsigned SetW    = 8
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
  input  logic                                rq_match_i,
  input  logic                                s1_replay_i,   // replayed and older than S2
  input  logic [AXL_LA_W-1:0]                 s1_la_i,
  // MSHR allocation and free (S3)
  input  logic                                alloc_i,
  input  logic [AXL_LA_W-1:0]                 alloc_la_i,
  input  logic [AXL_MSHR_IDX_W-1:0]           alloc_idx_i,
  input  logic                                free_i,
  input  logic [AXL_MSHR_IDX_W-1:0]           free_idx_i,
  // eviction buffer state
  input  logic [AXL_MAX_WB-1:0]               wb_valid_i,
  input  logic [AXL_MAX_WB-1:0][AXL_LA_W-1:0] wb_la_i,
  input  logic [AXL_MAX_WB-1:0]               wb_issued_i,
  // results
  output logic                                set_hazard_o,
  output logic                                line_hazard_o,
  output logic                                mshr_match_o,
  output logic                                wb_match_o,
  output logic                                wb_issued_o,
  output logic [AXL_WB_IDX_W-1:0]             wb_idx_o
);

  localparam int unsigned MshrW = axl_w(NumMshr);

  logic [NumMshr-1:0]               mshr_valid_q;
  logic [NumMshr-1:0][AXL_LA_W-1:0] mshr_la_q;
  logic [NumMshr-1:0]               mshr_hit;
  logic [NumWb-1:0]                 wb_hit;
  logic [axl_w(NumWb)-1:0]          wb_idx;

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
  assign mshr_match_o = (|mshr_hit) || (alloc_i && (alloc_la_i == s2_la_i));

  assign set_hazard_o = (s3_tagw_i && (s3_set_i == s2_set_i))
                     || (s4_tagw_i && (s4_set_i == s2_set_i))
                     || (s5_tagw_i && (s5_set_i == s2_set_i));

  assign line_hazard_o = rq_match_i
                      || (s1_replay_i && (s1_la_i == s2_la_i))
                      || (s3_bufw_i && (s3_la_i == s2_la_i))
                      || (s4_bufw_i && (s4_la_i == s2_la_i))
                      || mshr_match_o;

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
  assign wb_idx_o    = AXL_WB_IDX_W'(wb_idx);
  assign wb_issued_o = |(wb_hit & wb_issued_i[NumWb-1:0]);

  // Eviction entries a configuration does not have.
  logic unused_wb;
  assign unused_wb = ^{wb_valid_i, wb_la_i, wb_issued_i};

  `AXL_ASSERT(
    a_alloc_free_entry,
    alloc_i |-> !mshr_valid_q[alloc_idx_i[MshrW-1:0]] || (free_i && (free_idx_i == alloc_idx_i)),
    clk_i, rst_ni)
  `AXL_ASSERT(a_free_used_entry, free_i |-> mshr_valid_q[free_idx_i[MshrW-1:0]], clk_i, rst_ni)

endmodule
