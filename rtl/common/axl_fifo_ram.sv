// -----------------------------------------------------------------------------------------------
// axl_fifo_ram -- FIFO of Depth words of Width bits, stored in an axl_ram_1r1w, prefetched head.
// Function : a RAM ring plus a two-entry output register stage. A push goes straight to the
//            output stage while the RAM holds nothing and the stage has room, else into the
//            RAM; the RAM is read ahead whenever the stage (with a read in flight) would have
//            room, so the head is always in a register. While the RAM holds words the stage
//            holds two (one may be in flight), so pops at full rate never see a bubble.
// Latency  : a push into an empty FIFO is visible at data_o the next cycle; one push and one
//            pop per cycle.
// Handshake: as axl_fifo: push_i only while full_o is low, pop_i only while empty_o is low
//            (illegal operations are ignored and asserted). count_o counts every word held.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_fifo_ram #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 16
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // write side
  input  logic                       push_i,
  input  logic [Width-1:0]           data_i,
  output logic                       full_o,
  // read side
  input  logic                       pop_i,
  output logic [Width-1:0]           data_o,
  output logic                       empty_o,
  // fill level
  output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned StageW = 2;  // output stage fill, 0 to 2
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(Depth);
  localparam logic [StageW-1:0] StageFull = StageW'(2);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 4, "axl_fifo_ram: Depth must be at least 4")

  logic [CntW-1:0]   count_q;
  logic [CntW-1:0]   count_d;
  logic [CntW-1:0]   ram_cnt_q;    // words in the RAM not yet read
  logic [CntW-1:0]   ram_cnt_d;
  logic [AddrW-1:0]  ram_wptr_q;
  logic [AddrW-1:0]  ram_wptr_d;
  logic [AddrW-1:0]  ram_rptr_q;
  logic [AddrW-1:0]  ram_rptr_d;
  logic              rd_pend_q;    // RAM read issued last cycle: its word lands this cycle
  logic              rd_pend_d;
  logic [StageW-1:0] stage_cnt_q;
  logic [StageW-1:0] stage_cnt_d;
  logic [Width-1:0]  stage0_q;     // head
  logic [Width-1:0]  stage1_q;
  logic [Width-1:0]  stage0_d;
  logic [Width-1:0]  stage1_d;
  logic              stage_en;

  logic              push_ok;
  logic              pop_ok;
  logic [StageW-1:0] committed;    // stage words after this cycle's pop, plus the one in flight
  logic              ram_rd;
  logic              bypass;
  logic              ram_wr;
  logic [Width-1:0]  ram_rdata;

  assign full_o  = (count_q == FullCnt);
  assign empty_o = (stage_cnt_q == '0);
  assign count_o = count_q;
  assign data_o  = stage0_q;

  assign push_ok = push_i && !full_o;
  assign pop_ok  = pop_i && !empty_o;

  // Steering: the stage can take one more word when committed < 2.
  assign committed = stage_cnt_q + StageW'(rd_pend_q) - StageW'(pop_ok);
  assign ram_rd    = (ram_cnt_q != '0) && (committed < StageFull);
  assign bypass    = push_ok && (ram_cnt_q == '0) && (committed < StageFull);
  assign ram_wr    = push_ok && !bypass;

  always_comb begin : ram_next
    ram_wptr_d = ram_wptr_q;
    ram_rptr_d = ram_rptr_q;
    ram_cnt_d  = ram_cnt_q;
    if (ram_wr) begin
      ram_wptr_d = (ram_wptr_q == LastAddr) ? '0 : ram_wptr_q + 1'b1;
    end
    if (ram_rd) begin
      ram_rptr_d = (ram_rptr_q == LastAddr) ? '0 : ram_rptr_q + 1'b1;
    end
    if (ram_wr && !ram_rd) begin
      ram_cnt_d = ram_cnt_q + 1'b1;
    end else if (ram_rd && !ram_wr) begin
      ram_cnt_d = ram_cnt_q - 1'b1;
    end
    rd_pend_d = ram_rd;
  end

  always_comb begin : count_next
    count_d = count_q;
    if (push_ok && !pop_ok) begin
      count_d = count_q + 1'b1;
    end else if (pop_ok && !push_ok) begin
      count_d = count_q - 1'b1;
    end
  end

  // Output stage: shift out the popped head, then append the landing RAM word (older) and
  // then the bypassed push.
  always_comb begin : stage_next
    logic [StageW-1:0] fill;
    stage0_d = stage0_q;
    stage1_d = stage1_q;
    fill     = stage_cnt_q;
    if (pop_ok) begin
      stage0_d = stage1_q;
      fill     = stage_cnt_q - 1'b1;
    end
    if (rd_pend_q) begin
      if (fill == '0) begin
        stage0_d = ram_rdata;
      end else begin
        stage1_d = ram_rdata;
      end
      fill = fill + 1'b1;
    end
    if (bypass) begin
      if (fill == '0) begin
        stage0_d = data_i;
      end else begin
        stage1_d = data_i;
      end
      fill = fill + 1'b1;
    end
    stage_cnt_d = fill;
  end

  assign stage_en = pop_ok || rd_pend_q || bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      count_q     <= '0;
      ram_cnt_q   <= '0;
      ram_wptr_q  <= '0;
      ram_rptr_q  <= '0;
      rd_pend_q   <= 1'b0;
      stage_cnt_q <= '0;
    end else begin
      count_q     <= count_d;
      ram_cnt_q   <= ram_cnt_d;
      ram_wptr_q  <= ram_wptr_d;
      ram_rptr_q  <= ram_rptr_d;
      rd_pend_q   <= rd_pend_d;
      stage_cnt_q <= stage_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin : stage_regs
    if (stage_en) begin
      stage0_q <= stage0_d;
      stage1_q <= stage1_d;
    end
  end

  axl_ram_1r1w #(
    .Width(Width),
    .Depth(Depth),
    .ColW (Width)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (ram_rd),
    .raddr_i(ram_rptr_q),
    .rdata_o(ram_rdata),
    .we_i   (ram_wr),
    .wbe_i  (1'b1),
    .waddr_i(ram_wptr_q),
    .wdata_i(data_i)
  );

  `AXL_ASSERT(a_no_push_full, push_i |-> !full_o, clk_i, rst_ni)
  `AXL_ASSERT(a_no_pop_empty, pop_i |-> !empty_o, clk_i, rst_ni)
  // The range check only exists where the counter can encode values above Depth.
  if (((1 << CntW) - 1) > Depth) begin : g_count_range
    `AXL_ASSERT(a_count_range, count_q <= FullCnt, clk_i, rst_ni)
  end
  `AXL_ASSERT(a_empty_consistent, empty_o == (count_q == '0), clk_i, rst_ni)
  `AXL_ASSERT(a_stage_range, (stage_cnt_q + StageW'(rd_pend_q)) <= StageFull, clk_i, rst_ni)
  `AXL_ASSERT(a_ram_implies_stage, (ram_cnt_q != '0) |-> (stage_cnt_q != '0), clk_i, rst_ni)
  `AXL_ASSERT(a_flags, (full_o == (count_q == FullCnt)) && (empty_o == (count_q == '0)), clk_i,
              rst_ni)
  // count_o is accepted pushes minus accepted pops: each moves it by one.
  `AXL_ASSERT(a_count_push, push_ok && !pop_ok |=> count_q == $past(count_q) + 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_count_pop, pop_ok && !push_ok |=> count_q == $past(count_q) - 1'b1, clk_i, rst_ni)
  `AXL_ASSERT(a_count_keep, push_ok == pop_ok |=> count_q == $past(count_q), clk_i, rst_ni)
  // Order: the head changes only with a pop, and a push into an empty FIFO is the next head.
  `AXL_ASSERT(a_head_held, !empty_o && !pop_i |=> data_o == $past(data_o), clk_i, rst_ni)
  `AXL_ASSERT(a_head_first, push_ok && empty_o |=> data_o == $past(data_i), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i}, clk_i, rst_ni)

endmodule
