// -----------------------------------------------------------------------------------------------
// axl_port_issue -- line request output of the port front end.
// Function : one credit counter per bank, reset to the depth of the (port, bank) queue of the
//            request crossbar; a request takes a credit of its bank and req_credit_i returns
//            one. Each cycle the current read item and the head of the write line queue compete
//            for the one request output; each needs a credit of its own bank, and when both can
//            go the one that did not win last time is granted (alternating priority).
// Latency  : combinational from the requesters' registers and the credit counters; a credit
//            returned at an edge can be spent in the cycle after it.
// Handshake: credited link toward the request crossbar (no ready). rd_grant_o and wr_grant_o
//            tell the requesters their request left in this cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_port_issue
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // read line request
  input  logic                        rd_want_i,
  input  logic [AXL_BANK_IDX_W-1:0]   rd_bank_i,
  input  axl_req_t                    rd_req_i,
  output logic                        rd_grant_o,
  // write line request (its line waits in the write line buffer, named by wr_req_i.wslot)
  input  logic                        wr_want_i,
  input  logic [AXL_BANK_IDX_W-1:0]   wr_bank_i,
  input  axl_req_t                    wr_req_i,
  output logic                        wr_grant_o,
  // line requests to the request crossbar (credited per bank)
  output logic                        req_valid_o,
  output logic [AXL_BANK_IDX_W-1:0]   req_bank_o,
  output axl_req_t                    req_o,
  input  logic [Cfg.num_banks-1:0]    req_credit_i
);

  localparam int unsigned Banks = Cfg.num_banks;

  logic [Banks-1:0] avail;
  logic [Banks-1:0] avail_now;           // a counted credit, or one returning this cycle
  logic [AXL_MAX_BANKS-1:0] avail_all;   // indexed by the bank field, unused banks zero
  logic [Banks-1:0] send;
  logic [Banks-1:0] take;
  logic [Banks-1:0] give;
  logic [Banks-1:0][$clog2(AXL_VOQ_DEPTH+1)-1:0] credit_count;
  logic             rd_ok;
  logic             wr_ok;
  logic             last_wr_q;   // the last request granted with both competing was a write

  for (genvar b = 0; b < Banks; b++) begin : g_credit
    axl_credit_cnt #(
      .Max(AXL_VOQ_DEPTH)
    ) u_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take[b]),
      .give_i (give[b]),
      .avail_o(avail[b]),
      .count_o(credit_count[b])
    );
    // A credit returned this cycle (a register pulse of the crossbar) is spent at once, so one
    // port streaming to one bank issues every cycle with AXL_VOQ_DEPTH credits; a send and a
    // return in the same cycle leave the counter alone.
    assign send[b]      = req_valid_o && (req_bank_o == AXL_BANK_IDX_W'(b));
    assign take[b]      = send[b] && !req_credit_i[b];
    assign give[b]      = req_credit_i[b] && !send[b];
    assign avail_now[b] = avail[b] || req_credit_i[b];
  end

  assign avail_all  = AXL_MAX_BANKS'(avail_now);
  assign rd_ok      = rd_want_i && avail_all[rd_bank_i];
  assign wr_ok      = wr_want_i && avail_all[wr_bank_i];
  assign rd_grant_o = rd_ok && (!wr_ok || last_wr_q);
  assign wr_grant_o = wr_ok && !rd_grant_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin : prio_reg
    if (!rst_ni) begin
      last_wr_q <= 1'b0;
    end else if (rd_ok && wr_ok) begin
      last_wr_q <= wr_grant_o;
    end
  end

  assign req_valid_o = rd_grant_o || wr_grant_o;
  assign req_bank_o  = req_valid_o ? (rd_grant_o ? rd_bank_i : wr_bank_i) : '0;
  assign req_o       = req_valid_o ? (rd_grant_o ? rd_req_i : wr_req_i) : '0;

  // The counts are checked inside the counters; the arbiter needs only avail.
  logic unused_count;
  assign unused_count = ^credit_count;

  `AXL_ASSERT(a_grant_onehot, !(rd_grant_o && wr_grant_o), clk_i, rst_ni)
  `AXL_ASSERT(a_rd_bank, rd_want_i |-> (int'(rd_bank_i) < int'(Banks)), clk_i, rst_ni)
  `AXL_ASSERT(a_wr_bank, wr_want_i |-> (int'(wr_bank_i) < int'(Banks)), clk_i, rst_ni)
  `AXL_ASSERT(a_credit_spent, req_valid_o |-> avail_all[req_bank_o], clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_req_valid_known, req_valid_o, clk_i, rst_ni)
  `AXL_ASSERT(a_req_known, req_valid_o |-> !$isunknown({req_bank_o, req_o}), clk_i, rst_ni)

endmodule
