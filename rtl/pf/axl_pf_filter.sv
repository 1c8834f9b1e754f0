// -----------------------------------------------------------------------------------------------
// axl_pf_filter -- recent-miss filter of the stream prefetcher.
// Function : a FIFO of the last Depth demand misses (twice the stream count, at least eight).
//            Each entry holds the fold (axl_pf_fold) of its line plus one, so that "line L - 1
//            missed recently" is an equality test of fold(L) against every entry in parallel; a
//            fold may rarely match for another line, which only allocates a stream (a hint).
//            The entry that a push of this cycle overwrites (the oldest, once the filter is
//            full) is left out of the test, so that the test sees the filter as it is after that
//            push; the pushed entry itself is compared by the caller.
// Latency  : hit_o is combinational from tag_i and the entries; a push is visible the next cycle.
// Handshake: none; push_i is a one-cycle pulse, always accepted (the oldest entry is replaced).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_pf_filter
  import axl_pkg::*;
#(
  parameter int unsigned Depth = 8,
  localparam int unsigned TagW = AXL_PF_FILTER_TAG_W
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // push of a demand miss: the fold of its line plus one (the oldest entry is replaced)
  input  logic            push_i,
  input  logic [TagW-1:0] push_tag_i,
  // test: fold of L, against the entries that remain after this cycle's push
  input  logic [TagW-1:0] tag_i,
  output logic            hit_o
);

  localparam int unsigned PtrW = axl_w(Depth);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  `AXL_ELAB_CHECK(gen_chk_depth, (Depth >= 2) && (Depth <= 2 * AXL_MAX_STREAMS),
                  "axl_pf_filter: depth out of range")

  logic [Depth-1:0]           valid_q;
  logic [Depth-1:0][TagW-1:0] tag_q;
  logic [PtrW-1:0]            wr_ptr_q;
  logic [Depth-1:0]           match;
  logic [Depth-1:0]           keep;       // entries not overwritten this cycle

  always_comb begin : compare
    for (int i = 0; i < Depth; i++) begin
      keep[i]  = !(push_i && (wr_ptr_q == PtrW'(i)));
      match[i] = valid_q[i] && keep[i] && (tag_q[i] == tag_i);
    end
  end

  assign hit_o = |match;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q  <= '0;
      wr_ptr_q <= '0;
    end else if (push_i) begin
      valid_q[wr_ptr_q] <= 1'b1;
      wr_ptr_q          <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (push_i) begin
      tag_q[wr_ptr_q] <= push_tag_i;
    end
  end

  `AXL_ASSERT_KNOWN(a_push_known, push_i, clk_i, rst_ni)
  // Entries fill in pointer order and are never emptied: the pushed entry is valid afterwards.
  `AXL_ASSERT(a_push_fills, push_i |=> valid_q[$past(wr_ptr_q)], clk_i, rst_ni)

endmodule
