// -----------------------------------------------------------------------------------------------
// axl_pf_merge -- prefetch request merge in front of a bank's prefetch input.
// Function : round-robin arbiter between the stream prefetcher's request (input 0) and the
//            list prefetcher's (input 1). The granted request goes to the bank; the bank's
//            ready (it has taken the line, with an MSHR above the reserve) is passed to the
//            granted input. A request presented to the bank and not taken keeps the grant
//            (valid and payload toward the bank are held) unless its source withdraws it. Two
//            requests of the same line in one cycle are both answered by the bank's ready: one
//            prefetch serves both.
// Latency  : combinational; the grant state is registered.
// Handshake: valid/ready on both inputs and toward the bank; ready means the bank took the line.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_pf_merge
  import axl_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // stream prefetcher
  input  logic        stream_valid_i,
  input  axl_pf_req_t stream_i,
  output logic        stream_ready_o,
  // list prefetcher
  input  logic        list_valid_i,
  input  axl_pf_req_t list_i,
  output logic        list_ready_o,
  // bank prefetch input
  output logic        bank_valid_o,
  output axl_pf_req_t bank_o,
  input  logic        bank_ready_i
);

  logic lock_q;       // a request was presented and not taken: keep its grant
  logic lock_sel_q;   // ... that of input lock_sel_q (0 stream, 1 list)
  logic prio_q;       // input preferred when both request (round-robin)
  logic sel;          // granted input
  logic same;         // both present the same line

  always_comb begin : grant
    if (lock_q && (lock_sel_q ? list_valid_i : stream_valid_i)) begin
      sel = lock_sel_q;
    end else if (stream_valid_i && list_valid_i) begin
      sel = prio_q;
    end else begin
      sel = list_valid_i;
    end
  end

  assign same           = stream_valid_i && list_valid_i && (stream_i.la == list_i.la);
  assign bank_valid_o   = stream_valid_i || list_valid_i;
  assign bank_o         = sel ? list_i : stream_i;
  assign stream_ready_o = bank_ready_i && (!sel || same);
  assign list_ready_o   = bank_ready_i && (sel || same);

  always_ff @(posedge clk_i or negedge rst_ni) begin : grant_regs
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      lock_sel_q <= 1'b0;
      prio_q     <= 1'b0;
    end else begin
      lock_q     <= bank_valid_o && !bank_ready_i;
      lock_sel_q <= sel;
      if (bank_valid_o && bank_ready_i) begin
        prio_q <= !sel;
      end
    end
  end

  `AXL_ASSERT(a_ready_needs_valid, bank_ready_i |-> bank_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_stream_ready, stream_ready_o |-> stream_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_list_ready, list_ready_o |-> list_valid_i, clk_i, rst_ni)
  `AXL_ASSERT(a_hold,
              lock_q && (lock_sel_q ? list_valid_i : stream_valid_i) |-> (sel == lock_sel_q),
              clk_i, rst_ni)
  `AXL_ASSERT(a_same_both, same && bank_ready_i |-> stream_ready_o && list_ready_o, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_valid_known, {stream_valid_i, list_valid_i}, clk_i, rst_ni)

endmodule
