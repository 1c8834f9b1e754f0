// -----------------------------------------------------------------------------------------------
// axl_bank_excl -- exclusive access slot table of a bank.
// Function : one entry per (port, reservation slot): a valid bit and the line. At S2, the
//            serialization point, a performed exclusive read records its slot's line, and one
//            answered with an error (poisoned line, uncorrectable tag) clears its slot's entry
//            instead, so that the exclusive write after it fails; any performed write to a line
//            clears every entry of that line; an exclusive write succeeds only if its slot's
//            entry is valid and holds its line. Deciding at S2 means two racing exclusive writes
//            to one line cannot both succeed. An exclusive read recorded at an MSHR of its line
//            (a miss, a read target, an answer from the line buffer) gets the refill's response,
//            known only at the FILL: its entry is marked pending, and the FILL of that line
//            clears the pending entries of the line if the refill failed (the reads were
//            answered with its error) and keeps them otherwise.
// Latency  : check combinational on the registered table; updates at the clock edge, so the
//            next operation in S2 sees them.
// Handshake: none.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_excl
  import axl_pkg::*;
#(
  parameter int unsigned NumPorts = 4
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // check of an exclusive write in S2
  input  logic [AXL_PORT_IDX_W-1:0] port_i,
  input  logic [AXL_EXCL_IDX_W-1:0] slot_i,
  input  logic [AXL_LA_W-1:0]       la_i,
  output logic                      ok_o,
  // updates by the operation performed in S2
  input  logic                      set_i,     // exclusive read: record (port_i, slot_i, la_i)
  input  logic                      set_err_i, // ... answered with an error: clear that entry
  input  logic                      set_pend_i, // ... answered with its MSHR's refill response
  input  logic                      clr_i,     // write: clear every entry of la_i
  // FILL performed in S3: its line and whether its refill failed downstream
  input  logic                      fill_i,
  input  logic                      fill_err_i,
  input  logic [AXL_LA_W-1:0]       fill_la_i
);

  localparam int unsigned Entries = NumPorts * AXL_EXCL_SLOTS;

  logic [Entries-1:0]               valid_q;
  logic [Entries-1:0]               valid_d;
  logic [Entries-1:0][AXL_LA_W-1:0] la_q;
  logic [Entries-1:0]               la_hit;
  logic [Entries-1:0]               pend_q;    // answered by a refill not yet performed
  logic [Entries-1:0]               pend_d;
  logic [Entries-1:0]               fill_hit;  // pending entries of the FILL's line
  int unsigned                      sel;

  assign sel = int'(port_i) * AXL_EXCL_SLOTS + int'(slot_i);

  always_comb begin : match
    for (int e = 0; e < int'(Entries); e++) begin
      la_hit[e] = valid_q[e] && (la_q[e] == la_i);
    end
  end
  assign ok_o = (sel < Entries) && la_hit[sel];

  always_comb begin : fill_match
    for (int e = 0; e < int'(Entries); e++) begin
      fill_hit[e] = fill_i && valid_q[e] && pend_q[e] && (la_q[e] == fill_la_i);
    end
  end

  // The FILL, the write and the read of one cycle are of different lines: an access of the
  // FILL's line in S2 during the FILL's S3 replays (its MSHR is busy).
  always_comb begin : valid_next
    valid_d = valid_q & ~(fill_err_i ? fill_hit : '0);
    pend_d  = pend_q & ~fill_hit;
    if (clr_i) begin
      valid_d = valid_d & ~la_hit;
    end
    if (set_i && (sel < Entries)) begin
      valid_d[sel] = !set_err_i;
      pend_d[sel]  = !set_err_i && set_pend_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_reg
    if (!rst_ni) begin
      valid_q <= '0;
      pend_q  <= '0;
    end else begin
      valid_q <= valid_d;
      pend_q  <= pend_d;
    end
  end

  always_ff @(posedge clk_i) begin : la_regs
    if (set_i && !set_err_i && (sel < Entries)) begin
      la_q[sel] <= la_i;
    end
  end

  `AXL_ASSERT(a_set_clr_exclusive, !(set_i && clr_i), clk_i, rst_ni)
  `AXL_ASSERT(a_fill_not_s2_line, fill_i && (set_i || clr_i) |-> (fill_la_i != la_i), clk_i, rst_ni)
  `AXL_ASSERT(a_fill_err_performed, fill_err_i |-> fill_i, clk_i, rst_ni)

endmodule
