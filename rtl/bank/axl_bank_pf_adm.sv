// -----------------------------------------------------------------------------------------------
// axl_bank_pf_adm -- prefetch admission of a bank: what S0 takes from the prefetch input.
// Function : a prefetch is offered to the S0 arbiter only when the bank can keep it: an MSHR
//            above PF_MSHR_RESERVE remains after every allocation that S1 to S3 may still make
//            (an allocation decided in S3, and every demand or prefetch in S1 and S2 counted as
//            one), and the again queue can take every prefetch in S1 and S2 besides it. S2 gives
//            back a prefetch that it neither allocates nor may drop (hazard, tag error, no free
//            way, no eviction entry): it enters the again queue, whose head is offered before
//            the input, with the same MSHR test. So the input's ready (the S0 grant) means the
//            bank took the line: it allocates an MSHR for it, or drops it because the line is
//            resident or in flight. The offer is also held while an older operation in S1 or S2
//            may write the tags of its set (a demand, prefetch or maintenance operation of that
//            set, or a FILL, whose line S0 does not see) or S3 writes them, so that S2 rarely
//            finds a set hazard.
// Latency  : the offer is combinational from the input, the queue head and the S1 to S3 state;
//            a prefetch given back in S2 is offered again from the next cycle.
// Handshake: prefetch input valid/ready (ready is the S0 grant of an input offer); the offer to
//            S0 is not a handshake (it may fall without a grant); the again queue is pushed only
//            with room (its room is kept by the admission, checked).
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_pf_adm
  import axl_pkg::*;
  import axl_bank_pkg::*;
#(
  parameter int unsigned SetLsb = 2,  // set field of a line address
  parameter int unsigned SetW   = 8
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [AXL_MSHR_IDX_W:0]   reserve_i,       // PF_MSHR_RESERVE
  // prefetch input (valid/ready)
  input  logic                      pf_req_valid_i,
  input  axl_pf_req_t               pf_req_i,
  output logic                      pf_req_ready_o,
  // prefetch given back by S2
  input  logic                      again_i,
  input  axl_pf_req_t               again_req_i,
  // MSHRs and the operations ahead in S1 to S3
  input  logic [AXL_MSHR_IDX_W:0]   mshr_free_cnt_i, // registered free entries
  input  logic                      s3_alloc_i,      // S3 allocates an MSHR
  input  axl_bank_op_e              s1_kind_i,
  input  logic [AXL_LA_W-1:0]       s1_la_i,
  input  axl_bank_op_e              s2_kind_i,
  input  logic [AXL_LA_W-1:0]       s2_la_i,
  input  logic                      s3_tagw_i,       // S3 writes tags of set s3_tset_i
  input  logic [SetW-1:0]           s3_tset_i,
  // offer to the S0 arbiter and its grant
  output logic                      offer_o,
  output axl_pf_req_t               offer_req_o,
  input  logic                      gnt_i
);

  localparam int unsigned AgainDepth = 2;
  localparam int unsigned CntW = $clog2(AgainDepth + 1);

  logic              ag_full;
  logic              ag_empty;
  logic [CntW-1:0]   ag_count;
  axl_pf_req_t       ag_head;
  logic              from_again;    // the offer is the again queue's head
  logic              mshr_room;
  logic              again_room;    // the again queue could take the prefetches in S1 and S2
  logic              set_busy;
  logic              pf_s1;
  logic              pf_s2;
  int                ahead_alloc;   // allocations S1 to S3 may still make

  // verilator lint_off UNUSEDSIGNAL
  // Reason: the function selects the set field of a line address; the other bits are not used.
  function automatic logic [SetW-1:0] set_of(logic [AXL_LA_W-1:0] la);
    return la[SetLsb+:SetW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // An older operation that may write the tags of the set by the time the prefetch is in S2
  function automatic logic set_writer(axl_bank_op_e kind, logic [AXL_LA_W-1:0] la,
                                      logic [SetW-1:0] set);
    return (((kind == AXL_BANK_OP_REQ) || (kind == AXL_BANK_OP_PF) || (kind == AXL_BANK_OP_MNT))
            && (set_of(la) == set)) || (kind == AXL_BANK_OP_FILL);
  endfunction

  function automatic logic may_alloc(axl_bank_op_e kind);
    return (kind == AXL_BANK_OP_REQ) || (kind == AXL_BANK_OP_PF);
  endfunction

  axl_fifo #(
    .T    (axl_pf_req_t),
    .Depth(AgainDepth)
  ) u_again (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    // from S2
    .push_i (again_i),
    .data_i (again_req_i),
    .full_o (ag_full),
    // to the offer
    .pop_i  (gnt_i && from_again),
    .data_o (ag_head),
    .empty_o(ag_empty),
    .count_o(ag_count)
  );

  assign from_again  = !ag_empty;
  assign offer_req_o = from_again ? ag_head : pf_req_i;

  // MSHR room: free entries less the allocations ahead stay above the reserve.
  assign ahead_alloc = int'(s3_alloc_i) + int'(may_alloc(s1_kind_i)) + int'(may_alloc(s2_kind_i));
  assign mshr_room   = (int'(mshr_free_cnt_i) - ahead_alloc) > int'(reserve_i);

  // Every prefetch in S1 and S2 may be given back; the queue keeps room for them and the new one
  // (a prefetch from the queue frees its own entry).
  assign pf_s1      = (s1_kind_i == AXL_BANK_OP_PF);
  assign pf_s2      = (s2_kind_i == AXL_BANK_OP_PF);
  assign again_room = (int'(ag_count) + int'(pf_s1) + int'(pf_s2)) < int'(AgainDepth);

  assign set_busy = set_writer(s1_kind_i, s1_la_i, set_of(offer_req_o.la))
                 || set_writer(s2_kind_i, s2_la_i, set_of(offer_req_o.la))
                 || (s3_tagw_i && (s3_tset_i == set_of(offer_req_o.la)));

  assign offer_o        = (from_again || (pf_req_valid_i && again_room)) && mshr_room && !set_busy;
  assign pf_req_ready_o = gnt_i && !from_again;

  `AXL_ASSERT(a_again_room, again_i |-> !ag_full, clk_i, rst_ni)
  `AXL_ASSERT(a_gnt_offer, gnt_i |-> offer_o, clk_i, rst_ni)
  `AXL_ASSERT(a_again_bound, (int'(ag_count) + int'(pf_s1) + int'(pf_s2)) <= int'(AgainDepth),
              clk_i, rst_ni)
  // Valid/ready: the prefetch input holds valid and payload until ready.
  `AXL_ASSERT(a_pf_req_hold, pf_req_valid_i && !pf_req_ready_o |=> pf_req_valid_i && $stable
                             (pf_req_i), clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_ctrl_known, {pf_req_valid_i, again_i, gnt_i}, clk_i, rst_ni)

endmodule
