// -----------------------------------------------------------------------------------------------
// axl_port_lq -- write line queue of the port front end: commands of complete lines in a RAM.
// Function : FIFO of Depth entries of type T in an axl_ram_1r1w (on register file macros from
//            FlopMaxBits on). The RAM is read every cycle at the address of the next cycle's
//            head, so the head is the RAM output and no entry is held in flops. An entry pushed
//            in the cycle before it becomes the head cannot come from the RAM then (a read in
//            the cycle of the write returns the old word): the head comes from prev_data_i, the
//            caller's registers that hold the entry pushed in the previous cycle.
// Latency  : a push into an empty queue is at data_o the next cycle; one push and one pop a
//            cycle.
// Handshake: push_i only while full_o is low, pop_i only while empty_o is low (asserted). After
//            a push, prev_data_i equals that push's data_i for the whole next cycle (asserted).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_lq
  import axl_pkg::*;
#(
  parameter type         T           = logic,
  parameter int unsigned Depth       = 16,
  parameter int unsigned FlopMaxBits = 1024  // the RAM wrapper's macro threshold
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // write side
  input  logic                       push_i,
  input  T                           data_i,
  input  T                           prev_data_i,  // data_i of the previous cycle's push
  output logic                       full_o,
  // read side
  input  logic                       pop_i,
  output T                           data_o,
  output logic                       empty_o,
  // fill level
  output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = axl_w(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned Width = $bits(T);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(Depth);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 2, "axl_port_lq: Depth must be at least 2")

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;
  logic            push_ok;
  logic            pop_ok;
  logic            from_prev_q;  // the head was pushed in the previous cycle
  logic            from_prev_d;
  logic [Width-1:0] ram_rdata;

  assign full_o  = (count_q == FullCnt);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  assign push_ok = push_i && !full_o;
  assign pop_ok  = pop_i && !empty_o;

  always_comb begin : ptr_next
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    if (push_ok) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop_ok) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_comb begin : count_next
    count_d = count_q;
    if (push_ok && !pop_ok) begin
      count_d = count_q + 1'b1;
    end else if (pop_ok && !push_ok) begin
      count_d = count_q - 1'b1;
    end
  end

  // The pushed entry is the next cycle's head when nothing else stays in the queue.
  assign from_prev_d = push_ok && (count_d == CntW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      from_prev_q <= 1'b0;
    end else begin
      wr_ptr_q    <= wr_ptr_d;
      rd_ptr_q    <= rd_ptr_d;
      count_q     <= count_d;
      from_prev_q <= from_prev_d;
    end
  end

  // Read at the next head's address whenever the queue holds an entry in the next cycle; the
  // word is used in that cycle only.
  axl_ram_1r1w #(
    .Width      (Width),
    .Depth      (Depth),
    .ColW       (Width),
    .Hold       (1'b0),
    .FlopMaxBits(FlopMaxBits)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (count_d != '0),
    .raddr_i(rd_ptr_d),
    .rdata_o(ram_rdata),
    .we_i   (push_ok),
    .wbe_i  (1'b1),
    .waddr_i(wr_ptr_q),
    .wdata_i(data_i)
  );

  assign data_o = from_prev_q ? prev_data_i : T'(ram_rdata);

  `AXL_ASSERT(a_no_push_full, push_i |-> !full_o, clk_i, rst_ni)
  `AXL_ASSERT(a_no_pop_empty, pop_i |-> !empty_o, clk_i, rst_ni)
  if (((1 << CntW) - 1) > Depth) begin : g_count_range
    `AXL_ASSERT(a_count_range, count_q <= FullCnt, clk_i, rst_ni)
  end
  `AXL_ASSERT(a_prev_data, push_ok |=> (prev_data_i == $past(data_i)), clk_i, rst_ni)
  // Order: the head changes only with a pop, and a push into an empty queue is the next head.
  `AXL_ASSERT(a_head_held, !empty_o && !pop_i |=> data_o == $past(data_o), clk_i, rst_ni)
  `AXL_ASSERT(a_head_first, push_ok && empty_o |=> data_o == $past(data_i), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i}, clk_i, rst_ni)

endmodule
