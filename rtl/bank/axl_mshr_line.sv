// -----------------------------------------------------------------------------------------------
// axl_mshr_line -- line buffer of the MSHR file: fill beats and merged write bytes per entry.
// Function : two 1R1W RAMs of one line an entry behind the common wrapper: the fill line (a
//            column per manager beat, written by fill beats) and the write line (a column per
//            byte, written under the byte mask by the allocation of a write primary and by
//            merges). Each writer has its own RAM, so a fill beat and a merge never compete for
//            a write port and no read-modify-write is needed. Read on rd_idx_i every cycle; the
//            word is merged per byte on rdata_o the next cycle: bytes written to the read entry
//            in the read cycle (held one cycle, as the RAM returns the old word), else the
//            write line where merged_i (the merged mask, kept in flops by the MSHR file), else
//            the fill line. The RAMs are read every cycle and the word is used in the cycle
//            after, so they have no hold register; the bank's line storage threshold puts them
//            onto macros.
// Latency  : rdata_o one cycle after rd_idx_i; a write is visible to a read the cycle after it
//            (and to a read in its own cycle through the held bytes, write line only).
// Handshake: none; one fill write, one byte write and one read a cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_mshr_line
  import axl_pkg::*;
#(
  parameter int unsigned NumMshr  = 16,
  parameter int unsigned MemDataW = 128,
  // derived
  localparam int unsigned IdxW    = $clog2(NumMshr),
  localparam int unsigned Beats   = AXL_LINE_W / MemDataW
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // fill beat: entry fill_idx_i, line beat position fill_beat_i
  input  logic                      fill_we_i,
  input  logic [IdxW-1:0]           fill_idx_i,
  input  logic [$clog2(Beats)-1:0]  fill_beat_i,
  input  logic [MemDataW-1:0]       fill_data_i,
  // write bytes (write primary or merge) into entry wr_idx_i under wr_mask_i
  input  logic                      wr_we_i,
  input  logic [IdxW-1:0]           wr_idx_i,
  input  logic [AXL_LINE_BYTES-1:0] wr_mask_i,
  input  logic [AXL_LINE_W-1:0]     wr_data_i,
  // read: entry in this cycle, word in the next with the merged mask of that cycle
  input  logic [IdxW-1:0]           rd_idx_i,
  input  logic [AXL_LINE_BYTES-1:0] merged_i,
  output logic [AXL_LINE_W-1:0]     rdata_o
);

  `AXL_ELAB_CHECK(g_chk_mshr, NumMshr >= 2, "axl_mshr_line: at least two entries")
  `AXL_ELAB_CHECK(g_chk_mdw, (MemDataW == 64) || (MemDataW == 128),
                  "axl_mshr_line: MemDataW must be 64 or 128")

  logic [AXL_LINE_W-1:0]     fill_wdata;
  logic [Beats-1:0]          fill_wbe;
  logic [AXL_LINE_W-1:0]     fill_rdata;
  logic [AXL_LINE_W-1:0]     wr_rdata;
  logic                      ovl_hit;
  logic                      ovl_valid_q;
  logic [AXL_LINE_BYTES-1:0] ovl_mask_q;
  logic [AXL_LINE_W-1:0]     ovl_data_q;

  assign fill_wbe = Beats'(1) << fill_beat_i;

  always_comb begin : fill_replicate
    for (int k = 0; k < Beats; k++) begin
      fill_wdata[k*MemDataW+:MemDataW] = fill_data_i;
    end
  end

  axl_ram_1r1w #(
    .Width      (AXL_LINE_W),
    .Depth      (NumMshr),
    .ColW       (MemDataW),
    .Hold       (1'b0),
    .FlopMaxBits(AXL_BANK_FLOP_MAX_BITS)
  ) u_fill_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (1'b1),
    .raddr_i(rd_idx_i),
    .rdata_o(fill_rdata),
    .we_i   (fill_we_i),
    .wbe_i  (fill_wbe),
    .waddr_i(fill_idx_i),
    .wdata_i(fill_wdata)
  );

  axl_ram_1r1w #(
    .Width      (AXL_LINE_W),
    .Depth      (NumMshr),
    .ColW       (8),
    .Hold       (1'b0),
    .FlopMaxBits(AXL_BANK_FLOP_MAX_BITS)
  ) u_wr_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (1'b1),
    .raddr_i(rd_idx_i),
    .rdata_o(wr_rdata),
    .we_i   (wr_we_i),
    .wbe_i  (wr_mask_i),
    .waddr_i(wr_idx_i),
    .wdata_i(wr_data_i)
  );

  // Bytes written to the entry read in the same cycle, applied on top of the old word.
  assign ovl_hit = wr_we_i && (wr_idx_i == rd_idx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : ovl_ctrl
    if (!rst_ni) begin
      ovl_valid_q <= 1'b0;
    end else begin
      ovl_valid_q <= ovl_hit;
    end
  end

  always_ff @(posedge clk_i) begin : ovl_regs
    if (ovl_hit) begin
      ovl_mask_q <= wr_mask_i;
      ovl_data_q <= wr_data_i;
    end
  end

  always_comb begin : read_merge
    for (int b = 0; b < AXL_LINE_BYTES; b++) begin
      if (ovl_valid_q && ovl_mask_q[b]) begin
        rdata_o[8*b+:8] = ovl_data_q[8*b+:8];
      end else if (merged_i[b]) begin
        rdata_o[8*b+:8] = wr_rdata[8*b+:8];
      end else begin
        rdata_o[8*b+:8] = fill_rdata[8*b+:8];
      end
    end
  end

  // Depth need not be a power of two.
  `AXL_ASSERT(a_fill_idx_range, fill_we_i |-> (32'(fill_idx_i) < NumMshr), clk_i, rst_ni)
  `AXL_ASSERT(a_wr_idx_range, wr_we_i |-> (32'(wr_idx_i) < NumMshr), clk_i, rst_ni)

endmodule
