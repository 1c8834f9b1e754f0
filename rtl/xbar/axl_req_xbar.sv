// -----------------------------------------------------------------------------------------------
// axl_req_xbar -- request crossbar: port front ends to banks, one virtual output queue per
//                 (port, bank), one weighted round-robin arbiter per bank.
// Function : a line request (command and its write line) is written at the edge after the port
//            presents it into the queue of its (port, bank); a busy bank never blocks a port's
//            requests to other banks. Per bank, the arbiter picks among the queue heads: an
//            aged head first, then the highest QoS, then weighted round-robin (cfg_i weights).
// Latency  : one edge port to queue; the winner is presented to the bank combinationally from
//            the queue heads in the next cycle (the arbitration cycle) and the bank registers
//            it. A head may issue the cycle after it was written.
// Handshake: credited on both sides. A port holds AXL_VOQ_DEPTH credits per bank and gets one
//            back as a one-cycle pulse from a register when its entry leaves the queue. The
//            crossbar holds AXL_BANK_IQ_DEPTH credits per bank input queue; a credit returned
//            by a bank is usable in the cycle it arrives, so a depth of two sustains one request
//            per cycle per bank and per port.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_req_xbar
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
) (
  input  logic clk_i,
  input  logic rst_ni,
  // configuration: QoS weights and aging limit
  input  axl_reg_cfg_t                                      cfg_i,
  // from the port front ends (credited per bank)
  input  logic       [Cfg.num_ports-1:0]                     port_req_valid_i,
  input  logic       [Cfg.num_ports-1:0][AXL_BANK_IDX_W-1:0] port_req_bank_i,
  input  axl_req_t   [Cfg.num_ports-1:0]                     port_req_i,
  input  axl_wline_t [Cfg.num_ports-1:0]                     port_req_wline_i,
  output logic       [Cfg.num_ports-1:0][Cfg.num_banks-1:0]  port_req_credit_o,
  // to the banks (credited)
  output logic       [Cfg.num_banks-1:0]                     bank_req_valid_o,
  output axl_req_t   [Cfg.num_banks-1:0]                     bank_req_o,
  output axl_wline_t [Cfg.num_banks-1:0]                     bank_req_wline_o,
  input  logic       [Cfg.num_banks-1:0]                     bank_req_credit_i
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned VoqCntW = $clog2(AXL_VOQ_DEPTH + 1);
  localparam int unsigned IqCntW = $clog2(AXL_BANK_IQ_DEPTH + 1);
  localparam int unsigned PortIdxW = axl_w(NumPorts);

  `AXL_ELAB_CHECK(gen_chk_ports, (NumPorts >= 1) && (NumPorts <= AXL_MAX_PORTS),
                  "axl_req_xbar: port count out of range")
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_req_xbar: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_depth, (AXL_VOQ_DEPTH >= 2) && (AXL_BANK_IQ_DEPTH >= 2),
                  "axl_req_xbar: queues below two entries cannot sustain one request a cycle")

  // One queue entry: the command and its write line travel together.
  typedef struct packed {
    axl_req_t   req;
    axl_wline_t wline;
  } voq_entry_t;

  // Queue state, indexed [port][bank]
  logic       [NumPorts-1:0][NumBanks-1:0] voq_push;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_pop;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_full;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_empty;
  voq_entry_t [NumPorts-1:0][NumBanks-1:0] voq_head;
  voq_entry_t [NumPorts-1:0]               port_entry;

  // Credit returns to the ports, one register per queue
  logic [NumPorts-1:0][NumBanks-1:0] port_credit_q;
  logic [NumPorts-1:0][NumBanks-1:0] port_credit_d;

  // -------------------------------------------------------------------------------------------
  // Virtual output queues
  // -------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign port_entry[p].req   = port_req_i[p];
    assign port_entry[p].wline = port_req_wline_i[p];

    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic [VoqCntW-1:0] voq_count;

      // A one-bank point ignores the bank index (it is zero by construction).
      if (NumBanks == 1) begin : gen_one_bank
        assign voq_push[p][b] = port_req_valid_i[p];
      end else begin : gen_multi_bank
        assign voq_push[p][b] = port_req_valid_i[p] && (port_req_bank_i[p] == AXL_BANK_IDX_W'(b));
      end

      axl_fifo #(
        .T    (voq_entry_t),
        .Depth(AXL_VOQ_DEPTH)
      ) u_voq (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (voq_push[p][b]),
        .data_i (port_entry[p]),
        .full_o (voq_full[p][b]),
        .pop_i  (voq_pop[p][b]),
        .data_o (voq_head[p][b]),
        .empty_o(voq_empty[p][b]),
        .count_o(voq_count)
      );

      // The port spends a credit for every push, so a push into a full queue is a credit
      // protocol violation of the front end.
      `AXL_ASSERT(a_voq_no_overflow, voq_push[p][b] |-> !voq_full[p][b], clk_i, rst_ni)
      `AXL_ASSERT(a_voq_no_underflow, voq_pop[p][b] |-> !voq_empty[p][b], clk_i, rst_ni)
      `AXL_ASSERT(a_voq_count_range, voq_count <= VoqCntW'(AXL_VOQ_DEPTH), clk_i, rst_ni)
    end

    if (NumBanks > 1) begin : gen_chk_bank_idx
      `AXL_ASSERT(a_port_bank_legal, port_req_valid_i[p] |-> (int'(port_req_bank_i[p]) < NumBanks),
                  clk_i, rst_ni)
    end
    `AXL_ASSERT_KNOWN(a_port_valid_known, port_req_valid_i[p], clk_i, rst_ni)
  end

  // -------------------------------------------------------------------------------------------
  // Per-bank arbitration, credit to the bank input queue, output selection
  // -------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NumBanks; b++) begin : gen_arb
    logic [NumPorts-1:0]                head_valid;
    logic [NumPorts-1:0][AXL_QOS_W-1:0] head_qos;
    logic [NumPorts-1:0][AXL_QOS_WEIGHT_W-1:0] head_weight;
    logic [NumPorts-1:0]                gnt;
    logic [PortIdxW-1:0]                gnt_idx;
    logic                               gnt_valid;
    logic                               iq_credit_avail;
    logic                               iq_credit_ok;
    logic [IqCntW-1:0]                  iq_credit_count;
    logic                               issue;
    logic                               iq_take;
    logic                               iq_give;
    voq_entry_t                         sel_entry;

    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        head_valid[p]  = !voq_empty[p][b];
        head_qos[p]    = voq_head[p][b].req.qos;
        head_weight[p] = cfg_i.qos_weight[p];
      end
    end

    axl_wrr_arb #(
      .N(NumPorts)
    ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (head_valid),
      .qos_i        (head_qos),
      .weight_i     (head_weight),
      .aging_limit_i(cfg_i.aging_limit),
      .advance_i    (issue),
      .gnt_o        (gnt),
      .gnt_idx_o    (gnt_idx),
      .valid_o      (gnt_valid)
    );

    // A credit arriving this cycle is usable at once: the bank popped the entry a cycle ago,
    // so its queue has room at the next edge. This closes the credit loop in two cycles. A send
    // and a return in the same cycle leave the count unchanged and are not passed on, so the
    // counter only sees a take while it holds a credit.
    assign iq_credit_ok = iq_credit_avail || bank_req_credit_i[b];
    assign issue        = gnt_valid && iq_credit_ok;
    assign iq_take      = issue && !bank_req_credit_i[b];
    assign iq_give      = bank_req_credit_i[b] && !issue;

    axl_credit_cnt #(
      .Max(AXL_BANK_IQ_DEPTH)
    ) u_iq_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (iq_take),
      .give_i (iq_give),
      .avail_o(iq_credit_avail),
      .count_o(iq_credit_count)
    );

    // AND-OR selection of the granted head (the grant is one-hot). Written with masks, not as a
    // conditional per port, which would chain one multiplexer per port between the grant and
    // the bank's request.
    always_comb begin
      sel_entry = '0;
      for (int p = 0; p < NumPorts; p++) begin
        sel_entry = voq_entry_t'(sel_entry | ({$bits(voq_entry_t) {gnt[p]}} & voq_head[p][b]));
      end
    end

    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        voq_pop[p][b] = issue && gnt[p];
      end
    end

    assign bank_req_valid_o[b] = issue;
    assign bank_req_o[b]       = sel_entry.req;
    assign bank_req_wline_o[b] = sel_entry.wline;

    `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt, clk_i, rst_ni)
    `AXL_ASSERT(a_gnt_to_requester, (gnt & ~head_valid) == '0, clk_i, rst_ni)
    `AXL_ASSERT(a_gnt_valid, gnt_valid == (gnt != '0), clk_i, rst_ni)
    `AXL_ASSERT(a_gnt_idx, gnt_valid |-> gnt[gnt_idx], clk_i, rst_ni)
    `AXL_ASSERT(a_iq_credit_range, iq_credit_count <= IqCntW'(AXL_BANK_IQ_DEPTH), clk_i, rst_ni)
    // A bank never returns more credits than it holds entries sent by the crossbar.
    `AXL_ASSERT(a_iq_credit_no_overflow,
                bank_req_credit_i[b] |-> (iq_credit_count < IqCntW'(AXL_BANK_IQ_DEPTH)), clk_i,
                rst_ni)
  end

  // -------------------------------------------------------------------------------------------
  // Credit returns: one register per queue, pulsed the cycle after the pop
  // -------------------------------------------------------------------------------------------
  assign port_credit_d = voq_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_credit_q <= '0;
    end else begin
      port_credit_q <= port_credit_d;
    end
  end

  assign port_req_credit_o = port_credit_q;

  // Only the QoS weights and the aging limit of the configuration are used here.
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.hash_mask, cfg_i.part_way_mask, cfg_i.sp_base, cfg_i.sp_ways,
                        cfg_i.pf_mshr_reserve, cfg_i.pf_enable, cfg_i.scrub_interval,
                        cfg_i.inj_tag_bits, cfg_i.inj_data_bits, cfg_i.inj_bank,
                        cfg_i.sp_alloc_off, cfg_i.pf_boundary};
  // A one-bank point does not look at the bank index.
  logic unused_bank_idx;
  assign unused_bank_idx = ^port_req_bank_i;

endmodule
