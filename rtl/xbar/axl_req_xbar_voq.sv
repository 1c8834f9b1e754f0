// -----------------------------------------------------------------------------------------------
// axl_req_xbar_voq -- one virtual output queue of the request crossbar, head in a register.
// Function : FIFO of Depth commands: the head entry in its own register and the Depth-1 entries
//            behind it in an axl_ram_1r1w (on register file macros), so the arbiter and the
//            bank's command see the head straight from a flop (the head starts the crossbar's
//            longest path, through QoS compare and grant to the bank). A push into a queue
//            whose head is free (empty, or popped in that cycle with nothing behind it) goes to
//            the head register; otherwise it goes behind. The RAM is read every cycle at the
//            address of the next cycle's first entry behind the head, so that entry is at the
//            RAM output when the head is popped. An entry pushed in the cycle before cannot come
//            from the RAM then (a read in the cycle of the write returns the old word): it comes
//            from prev_data_i, the port's register of its previous push. The port field and the
//            landing slot are not stored (the crossbar sets both at the grant): they read zero.
// Latency  : a push is at the head the cycle after it (into an empty queue); a pop shows the
//            next entry the cycle after it.
// Handshake: push_i only while full_o is low (credits), pop_i only while empty_o is low. After a
//            push, prev_data_i equals that push's data_i for the whole next cycle (asserted).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_req_xbar_voq
  import axl_pkg::*;
#(
  parameter int unsigned Depth       = 4,
  // The RAM wrapper's macro threshold: the entries behind the head (Depth-1 commands of 83
  // bits) go onto a register file macro.
  parameter int unsigned FlopMaxBits = 128
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // write side
  input  logic                       push_i,
  input  axl_req_t                   data_i,
  input  axl_req_t                   prev_data_i,  // the port's request of the previous cycle
  output logic                       full_o,
  // read side
  input  logic                       pop_i,
  output axl_req_t                   data_o,
  output logic                       empty_o,
  // fill level
  output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned TailDepth = Depth - 1;
  localparam int unsigned PtrW = axl_w(TailDepth);
  localparam int unsigned TailCntW = $clog2(TailDepth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(TailDepth - 1);

  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 3, "axl_req_xbar_voq: Depth must be at least 3")

  // The stored command: every field but the port and the landing slot.
  typedef struct packed {
    axl_req_op_e               op;
    logic [AXL_LA_W-1:0]       la;
    logic [AXL_ROB_IDX_W-1:0]  rob_slot;
    logic [AXL_WTRK_IDX_W-1:0] wtrk;
    logic [AXL_OFFSET_W-1:0]   offset;
    logic [AXL_SIZE_W-1:0]     size;
    logic [AXL_ATOP_W-1:0]     atop;
    logic [AXL_QOS_W-1:0]      qos;
    logic [AXL_PART_W-1:0]     part;
    axl_hint_e                 hint;
    logic                      alloc;
    logic                      excl;
    logic [AXL_EXCL_IDX_W-1:0] excl_slot;
    logic                      scratch;
    logic [AXL_WAY_IDX_W-1:0]  sp_way;
    logic [AXL_WLB_IDX_W-1:0]  wslot;
  } entry_t;

  // verilator lint_off UNUSEDSIGNAL
  // Reason: the function drops the port and the landing slot, which the queue does not store.
  function automatic entry_t entry_of(axl_req_t r);
    entry_t e;
    e.op        = r.op;
    e.la        = r.la;
    e.rob_slot  = r.rob_slot;
    e.wtrk      = r.wtrk;
    e.offset    = r.offset;
    e.size      = r.size;
    e.atop      = r.atop;
    e.qos       = r.qos;
    e.part      = r.part;
    e.hint      = r.hint;
    e.alloc     = r.alloc;
    e.excl      = r.excl;
    e.excl_slot = r.excl_slot;
    e.scratch   = r.scratch;
    e.sp_way    = r.sp_way;
    e.wslot     = r.wslot;
    return e;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic axl_req_t req_of(entry_t e);
    axl_req_t r;
    r           = '0;
    r.op        = e.op;
    r.la        = e.la;
    r.rob_slot  = e.rob_slot;
    r.wtrk      = e.wtrk;
    r.offset    = e.offset;
    r.size      = e.size;
    r.atop      = e.atop;
    r.qos       = e.qos;
    r.part      = e.part;
    r.hint      = e.hint;
    r.alloc     = e.alloc;
    r.excl      = e.excl;
    r.excl_slot = e.excl_slot;
    r.scratch   = e.scratch;
    r.sp_way    = e.sp_way;
    r.wslot     = e.wslot;
    return r;
  endfunction

  logic                head_valid_q;
  entry_t              head_q;
  entry_t              head_next;
  logic                head_free;     // the head register can take an entry at this edge
  logic                head_load;
  logic                tail_push;
  logic                tail_pop;
  logic                tail_empty;
  logic                tail_full;
  logic [PtrW-1:0]     wr_ptr_q;
  logic [PtrW-1:0]     wr_ptr_d;
  logic [PtrW-1:0]     rd_ptr_q;
  logic [PtrW-1:0]     rd_ptr_d;
  logic [TailCntW-1:0] tail_cnt_q;
  logic [TailCntW-1:0] tail_cnt_d;
  logic                from_prev_q;   // the first entry behind the head was pushed a cycle ago
  logic                from_prev_d;
  entry_t              tail_head;
  logic [$bits(entry_t)-1:0] ram_rdata;

  assign tail_empty = (tail_cnt_q == '0);
  assign tail_full  = (tail_cnt_q == TailCntW'(TailDepth));

  assign head_free = !head_valid_q || pop_i;
  assign tail_pop  = head_free && !tail_empty;
  assign head_load = head_free && (!tail_empty || push_i);
  // Behind the head unless the head register takes the push itself.
  assign tail_push = push_i && !(head_free && tail_empty);

  always_comb begin : tail_next
    wr_ptr_d   = wr_ptr_q;
    rd_ptr_d   = rd_ptr_q;
    tail_cnt_d = tail_cnt_q;
    if (tail_push) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
    if (tail_pop) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
    if (tail_push && !tail_pop) begin
      tail_cnt_d = tail_cnt_q + 1'b1;
    end else if (tail_pop && !tail_push) begin
      tail_cnt_d = tail_cnt_q - 1'b1;
    end
  end

  // The pushed entry is first behind the head in the next cycle when it is alone there.
  assign from_prev_d = tail_push && (tail_cnt_d == TailCntW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      tail_cnt_q   <= '0;
      from_prev_q  <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_q <= head_load;
      end
      wr_ptr_q    <= wr_ptr_d;
      rd_ptr_q    <= rd_ptr_d;
      tail_cnt_q  <= tail_cnt_d;
      from_prev_q <= from_prev_d;
    end
  end

  // Entries behind the head. The word read at an edge is used in the next cycle only.
  axl_ram_1r1w #(
    .Width      ($bits(entry_t)),
    .Depth      (TailDepth),
    .ColW       ($bits(entry_t)),
    .Hold       (1'b0),
    .FlopMaxBits(FlopMaxBits)
  ) u_tail (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (tail_cnt_d != '0),
    .raddr_i(rd_ptr_d),
    .rdata_o(ram_rdata),
    .we_i   (tail_push),
    .wbe_i  (1'b1),
    .waddr_i(wr_ptr_q),
    .wdata_i(entry_of(data_i))
  );

  assign tail_head = from_prev_q ? entry_of(prev_data_i) : entry_t'(ram_rdata);
  assign head_next = tail_empty ? entry_of(data_i) : tail_head;

  always_ff @(posedge clk_i) begin : head_data
    if (head_load) begin
      head_q <= head_next;
    end
  end

  assign data_o  = req_of(head_q);
  assign empty_o = !head_valid_q;
  assign full_o  = head_valid_q && tail_full;
  assign count_o = ($clog2(Depth + 1))'(head_valid_q) + ($clog2(Depth + 1))'(tail_cnt_q);

  `AXL_ASSERT(a_no_push_full, push_i |-> !full_o, clk_i, rst_ni)
  `AXL_ASSERT(a_no_pop_empty, pop_i |-> !empty_o, clk_i, rst_ni)
  `AXL_ASSERT(a_tail_behind_head, !tail_empty |-> head_valid_q, clk_i, rst_ni)
  // The tail is never pushed while full (credits keep a full queue from a push).
  `AXL_ASSERT(a_tail_push_room, tail_push |-> !tail_full, clk_i, rst_ni)
  `AXL_ASSERT(a_prev_data, push_i |=> (entry_of(prev_data_i) == $past(entry_of(data_i))), clk_i,
              rst_ni)
  // Order: the head changes only with a pop, and a push into an empty queue is the next head.
  `AXL_ASSERT(a_head_held, !empty_o && !pop_i |=> data_o == $past(data_o), clk_i, rst_ni)
  `AXL_ASSERT(a_head_first, push_i && empty_o |=> data_o == req_of(entry_of($past(data_i))), clk_i,
              rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i}, clk_i, rst_ni)

endmodule
