// -----------------------------------------------------------------------------------------------
// axl_resp_xbar -- response crossbar: banks to port front ends, read data (a half line per
//                  transfer) and write completions.
// Function : per port and per link (read data, write completion) a round-robin arbiter over
//            the banks whose presented item is addressed to this port (payload field port).
//            A bank's item names exactly one port, so at most one port grants a bank and the
//            bank's ready is the OR of the grants. A read data winner goes to its port in the
//            same cycle; a write completion winner is registered into the port's output
//            register.
// Latency  : read data: none, the granted bank's head (a response queue register) is on the
//            port output in its own cycle, and the front end registers it on R (the hit path's
//            response-crossbar cycle and R cycle are that one edge). Write completions: one
//            edge from the bank's presented head to the port output register.
// Handshake: bank side valid/ready, ready combinational from the valids (a grant); port side
//            always accepted: the output valid is high for one cycle per transfer, one half
//            line and one completion per port per cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_resp_xbar
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // from the banks (valid/ready; the port of a transfer is in its payload)
  input  logic       [Cfg.num_banks-1:0] bank_rdata_valid_i,
  input  axl_rdata_t [Cfg.num_banks-1:0] bank_rdata_i,
  output logic       [Cfg.num_banks-1:0] bank_rdata_ready_o,
  input  logic       [Cfg.num_banks-1:0] bank_wack_valid_i,
  input  axl_wack_t  [Cfg.num_banks-1:0] bank_wack_i,
  output logic       [Cfg.num_banks-1:0] bank_wack_ready_o,
  // to the port front ends (read data in the cycle of the grant, completions registered; always
  // accepted)
  output logic       [axl_num_reqs(Cfg)-1:0] port_rdata_valid_o,
  output axl_rdata_t [axl_num_reqs(Cfg)-1:0] port_rdata_o,
  output logic       [axl_num_reqs(Cfg)-1:0] port_wack_valid_o,
  output axl_wack_t  [axl_num_reqs(Cfg)-1:0] port_wack_o
);

  // Requesters: the subordinate ports, then the list prefetcher's internal requester
  localparam int unsigned NumPorts = axl_num_reqs(Cfg);
  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned BankIdxW = axl_w(NumBanks);

  `AXL_ELAB_CHECK(gen_chk_ports,
                  (NumPorts >= 1) && (NumPorts <= AXL_MAX_REQS) && (Cfg.num_ports <= AXL_MAX_PORTS),
                  "axl_resp_xbar: requester count out of range")
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_resp_xbar: bank count out of range")

  // Grants, indexed [port][bank]
  logic [NumPorts-1:0][NumBanks-1:0] rd_gnt;
  logic [NumPorts-1:0][NumBanks-1:0] wk_gnt;

  // Read data winners (to the ports in the same cycle) and completion output registers
  logic       [NumPorts-1:0] rd_valid_d;
  axl_rdata_t [NumPorts-1:0] rd_data_d;
  logic       [NumPorts-1:0] wk_valid_q;
  logic       [NumPorts-1:0] wk_valid_d;
  axl_wack_t  [NumPorts-1:0] wk_data_q;
  axl_wack_t  [NumPorts-1:0] wk_data_d;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [NumBanks-1:0] rd_req;
    logic [NumBanks-1:0] wk_req;
    logic [BankIdxW-1:0] rd_gnt_idx;
    logic [BankIdxW-1:0] wk_gnt_idx;

    always_comb begin
      for (int b = 0; b < NumBanks; b++) begin
        rd_req[b] = bank_rdata_valid_i[b] &&
                    (bank_rdata_i[b].port == AXL_PORT_IDX_W'(p));
        wk_req[b] = bank_wack_valid_i[b] && (bank_wack_i[b].port == AXL_PORT_IDX_W'(p));
      end
    end

    // Read data: the port always accepts, so every grant is taken.
    axl_rr_arb #(
      .N(NumBanks)
    ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req),
      .advance_i(rd_valid_d[p]),
      .gnt_o    (rd_gnt[p]),
      .gnt_idx_o(rd_gnt_idx),
      .valid_o  (rd_valid_d[p])
    );

    axl_rr_arb #(
      .N(NumBanks)
    ) u_wk_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wk_req),
      .advance_i(wk_valid_d[p]),
      .gnt_o    (wk_gnt[p]),
      .gnt_idx_o(wk_gnt_idx),
      .valid_o  (wk_valid_d[p])
    );

    // AND-OR selection of the granted bank (the grant is one-hot)
    always_comb begin
      rd_data_d[p] = '0;
      wk_data_d[p] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (rd_gnt[p][b]) begin
          rd_data_d[p] = rd_data_d[p] | bank_rdata_i[b];
        end
        if (wk_gnt[p][b]) begin
          wk_data_d[p] = wk_data_d[p] | bank_wack_i[b];
        end
      end
    end

    `AXL_ASSERT_ONEHOT0(a_rd_gnt_onehot, rd_gnt[p], clk_i, rst_ni)
    `AXL_ASSERT_ONEHOT0(a_wk_gnt_onehot, wk_gnt[p], clk_i, rst_ni)
    `AXL_ASSERT(a_rd_gnt_to_requester, (rd_gnt[p] & ~rd_req) == '0, clk_i, rst_ni)
    `AXL_ASSERT(a_wk_gnt_to_requester, (wk_gnt[p] & ~wk_req) == '0, clk_i, rst_ni)
    `AXL_ASSERT(a_rd_gnt_idx, rd_valid_d[p] |-> rd_gnt[p][rd_gnt_idx], clk_i, rst_ni)
    `AXL_ASSERT(a_wk_gnt_idx, wk_valid_d[p] |-> wk_gnt[p][wk_gnt_idx], clk_i, rst_ni)
    // Work conserving: a port with a requesting bank takes one this cycle.
    `AXL_ASSERT(a_rd_work_conserving, (rd_req != '0) |-> rd_valid_d[p], clk_i, rst_ni)
    `AXL_ASSERT(a_wk_work_conserving, (wk_req != '0) |-> wk_valid_d[p], clk_i, rst_ni)
  end

  // Bank ready: the OR over ports of the grants to that bank.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_rdata_ready_o[b] = 1'b0;
      bank_wack_ready_o[b]  = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        bank_rdata_ready_o[b] = bank_rdata_ready_o[b] | rd_gnt[p][b];
        bank_wack_ready_o[b]  = bank_wack_ready_o[b] | wk_gnt[p][b];
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Completion output registers: valids reset, payloads loaded only with a transfer
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wk_valid_q <= '0;
    end else begin
      wk_valid_q <= wk_valid_d;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_out_data
    always_ff @(posedge clk_i) begin
      if (wk_valid_d[p]) begin
        wk_data_q[p] <= wk_data_d[p];
      end
    end
  end

  assign port_rdata_valid_o = rd_valid_d;
  assign port_rdata_o       = rd_data_d;
  assign port_wack_valid_o  = wk_valid_q;
  assign port_wack_o        = wk_data_q;

  // A bank presents only items for existing ports; one of them would never be granted.
  for (genvar b = 0; b < NumBanks; b++) begin : gen_chk_bank
    `AXL_ASSERT(a_rd_port_legal, bank_rdata_valid_i[b] |-> (int'(bank_rdata_i[b].port) < NumPorts),
                clk_i, rst_ni)
    `AXL_ASSERT(a_wk_port_legal, bank_wack_valid_i[b] |-> (int'(bank_wack_i[b].port) < NumPorts),
                clk_i, rst_ni)
    `AXL_ASSERT(a_rd_hold,
                bank_rdata_valid_i[b] && !bank_rdata_ready_o[b] |=>
                bank_rdata_valid_i[b] && $stable(
                  bank_rdata_i[b]
                ),
                clk_i, rst_ni)
    `AXL_ASSERT(a_wk_hold,
                bank_wack_valid_i[b] && !bank_wack_ready_o[b] |=> bank_wack_valid_i[b] && $stable(
                  bank_wack_i[b]
                ),
                clk_i, rst_ni)
  end

endmodule
