// -----------------------------------------------------------------------------------------------
// axl_mshr_refill -- refill requests of the MSHR file.
// Function : per entry a request flag, a sent flag and the mask of eviction tracker entries of
//            its line that its refill waits for (taken at allocation, cleared as those entries
//            free at their B). A round-robin over requesting entries with a clear mask loads the
//            output register; when none is waiting, a new allocation that needs a refill and
//            matches no tracker entry is loaded directly.
// Latency  : the request of an allocation is valid the cycle after it when nothing older
//            waits; a waiting entry is offered the cycle after its last tracker entry frees.
// Handshake: mem_rd valid/ready from the output register (payload stable until ready).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_mshr_refill
  import axl_pkg::*;
#(
  parameter int unsigned NumMshr = 16,
  parameter int unsigned NumTrk  = AXL_MAX_WB_TRK,  // eviction tracker entries in use
  // derived
  localparam int unsigned ArbW   = axl_w(NumMshr)
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // entries: valid, records, allocation in this cycle (one-hot) and its record
  input  logic [NumMshr-1:0]                      valid_i,
  input  axl_mshr_alloc_t [NumMshr-1:0]           entry_i,
  input  logic [NumMshr-1:0]                      alloc_oh_i,
  input  axl_mshr_alloc_t                         alloc_i,
  input  logic [AXL_MSHR_IDX_W-1:0]               alloc_idx_i,
  // eviction tracker state
  input  logic [AXL_MAX_WB_TRK-1:0]               wb_valid_i,
  input  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la_i,
  // refill requests to the memory-side manager (valid/ready)
  output logic                                    mem_rd_valid_o,
  output axl_mem_rd_t                             mem_rd_o,
  input  logic                                    mem_rd_ready_i,
  // entries whose refill went out (for the fill beat checks)
  output logic [NumMshr-1:0]                      sent_o
);

  typedef logic [NumMshr-1:0] mshr_vec_t;

  mshr_vec_t                              rd_req_q;   // refill still to be requested
  mshr_vec_t                              rd_req_d;
  mshr_vec_t                              rd_sent_q;  // refill handed to the output register
  mshr_vec_t                              rd_sent_d;
  logic [NumMshr-1:0][NumTrk-1:0]         wait_q;     // tracker entries the refill waits for
  logic [NumMshr-1:0][NumTrk-1:0]         wait_d;
  logic [NumTrk-1:0]                      alloc_wb_match;
  logic                                   alloc_needs_rd;
  logic                                   alloc_valid;
  logic                                   rd_valid_q;
  logic                                   rd_valid_d;
  axl_mem_rd_t                            rd_q;
  axl_mem_rd_t                            rd_d;
  mshr_vec_t                              rd_cand;
  mshr_vec_t                              rd_gnt;
  logic [ArbW-1:0]                        rd_gnt_idx;
  logic                                   rd_gnt_valid;
  logic                                   rd_load;
  logic                                   rd_take_entry;
  logic                                   rd_take_alloc;
  axl_mshr_alloc_t                        rd_gnt_entry;

  assign alloc_valid    = |alloc_oh_i;
  assign alloc_needs_rd = !alloc_i.full_line;

  always_comb begin : alloc_wb_compare
    for (int j = 0; j < int'(NumTrk); j++) begin
      alloc_wb_match[j] = wb_valid_i[j] && (wb_la_i[j] == alloc_i.la);
    end
  end

  always_comb begin : rd_candidates
    for (int i = 0; i < NumMshr; i++) begin
      rd_cand[i] = valid_i[i] && rd_req_q[i] && (wait_q[i] == '0);
    end
  end

  axl_rr_arb #(
    .N(NumMshr)
  ) u_rd_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (rd_cand),
    .advance_i(rd_take_entry),
    .gnt_o    (rd_gnt),
    .gnt_idx_o(rd_gnt_idx),
    .valid_o  (rd_gnt_valid)
  );

  assign rd_load       = !rd_valid_q || mem_rd_ready_i;
  assign rd_take_entry = rd_load && rd_gnt_valid;
  assign rd_take_alloc = rd_load && !rd_gnt_valid && alloc_valid && alloc_needs_rd &&
                         (alloc_wb_match == '0);
  assign rd_valid_d    = rd_take_entry || rd_take_alloc || (rd_valid_q && !mem_rd_ready_i);

  always_comb begin : rd_gnt_mux
    rd_gnt_entry = entry_i[0];
    for (int i = 0; i < NumMshr; i++) begin
      if (rd_gnt[i]) begin
        rd_gnt_entry = entry_i[i];
      end
    end
  end

  always_comb begin : rd_payload
    rd_d = rd_q;
    if (rd_take_entry) begin
      rd_d.mshr      = AXL_MSHR_IDX_W'(rd_gnt_idx);
      rd_d.la        = rd_gnt_entry.la;
      rd_d.crit_beat = rd_gnt_entry.crit_beat;
      rd_d.part      = rd_gnt_entry.part;
    end else if (rd_take_alloc) begin
      rd_d.mshr      = alloc_idx_i;
      rd_d.la        = alloc_i.la;
      rd_d.crit_beat = alloc_i.crit_beat;
      rd_d.part      = alloc_i.part;
    end
  end

  // Only the line, critical beat and partition of an entry go to the manager; tracker entries
  // above the configuration's are never valid.
  logic unused_entry;
  assign unused_entry = ^{rd_gnt_entry.way, rd_gnt_entry.allocate, rd_gnt_entry.prefetch,
                          rd_gnt_entry.full_line, rd_gnt_entry.tgt, alloc_i.way, alloc_i.allocate,
                          alloc_i.prefetch, alloc_i.tgt, wb_valid_i, wb_la_i};

  assign mem_rd_valid_o = rd_valid_q;
  assign mem_rd_o       = rd_q;
  assign sent_o         = rd_sent_q;

  always_comb begin : rd_state_next
    for (int i = 0; i < NumMshr; i++) begin
      rd_req_d[i]  = rd_req_q[i] && !(rd_take_entry && rd_gnt[i]);
      rd_sent_d[i] = rd_sent_q[i] || (rd_take_entry && rd_gnt[i]);
      // An eviction entry that is no longer valid has had its B response.
      wait_d[i]    = wait_q[i] & wb_valid_i[NumTrk-1:0];
      if (alloc_oh_i[i]) begin
        rd_req_d[i]  = alloc_needs_rd && !rd_take_alloc;
        rd_sent_d[i] = rd_take_alloc;
        wait_d[i]    = alloc_wb_match;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      rd_req_q   <= '0;
      rd_sent_q  <= '0;
      wait_q     <= '0;
      rd_valid_q <= 1'b0;
    end else begin
      rd_req_q   <= rd_req_d;
      rd_sent_q  <= rd_sent_d;
      wait_q     <= wait_d;
      rd_valid_q <= rd_valid_d;
    end
  end

  // Payload register: loaded only together with its valid.
  always_ff @(posedge clk_i) begin : out_reg
    if (rd_take_entry || rd_take_alloc) begin
      rd_q <= rd_d;
    end
  end

  `AXL_ASSERT(a_rd_gnt_req, rd_take_entry |-> ((rd_gnt & rd_cand) == rd_gnt), clk_i, rst_ni)
  `AXL_ASSERT(a_rd_stable, mem_rd_valid_o && !mem_rd_ready_i |=> $stable(mem_rd_o)
                           && mem_rd_valid_o, clk_i, rst_ni)
  `AXL_ASSERT_ONEHOT0(a_alloc_onehot, alloc_oh_i, clk_i, rst_ni)
  if (NumTrk < AXL_MAX_WB_TRK) begin : g_trk_check
    `AXL_ASSERT(a_trk_in_use, wb_valid_i[AXL_MAX_WB_TRK-1:NumTrk] == '0, clk_i, rst_ni)
  end

endmodule
