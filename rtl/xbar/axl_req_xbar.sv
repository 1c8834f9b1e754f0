// -----------------------------------------------------------------------------------------------
// axl_req_xbar -- request crossbar: requesters (the subordinate ports and, with list contexts,
//                 the list prefetcher at axl_lpf_req_idx(Cfg), weight 1) to banks.
// Function : a line request (a write names its port's buffer slot) enters the queue of its
//            (port, bank) (axl_req_xbar_voq), so a busy bank never blocks other banks. Per bank
//            an arbiter picks among the queue heads (the oldest entry not of a stopped partition
//            whose line no older entry has) an aged head, else the highest key (boosted class,
//            not demoted, AxQOS), then weighted round-robin. A write head competes only with a
//            free landing slot and its port's buffer read port (one owner bank per port, held
//            by an aged write head, else rotated among the banks with its write heads); masked,
//            it still ages. Its line follows on the write-data path (axl_req_xbar_wdata).
// Latency  : one edge port to queue; the winner goes to the bank combinationally from the
//            heads in the next cycle and the bank registers it; a write's line two cycles
//            after its command.
// Handshake: credited both sides. A port holds AXL_VOQ_DEPTH credits per bank, returned as
//            register pulses when its entries leave. The crossbar holds AXL_BANK_IQ_DEPTH
//            credits per bank input queue (a returned one usable in the cycle it arrives) and
//            the bank's landing slots as credits with an index.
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
  input  logic       [axl_num_reqs(Cfg)-1:0]                     port_req_valid_i,
  input  logic       [axl_num_reqs(Cfg)-1:0][AXL_BANK_IDX_W-1:0] port_req_bank_i,
  input  axl_req_t   [axl_num_reqs(Cfg)-1:0]                     port_req_i,
  output logic       [axl_num_reqs(Cfg)-1:0][Cfg.num_banks-1:0]  port_req_credit_o,
  // write line buffer read ports of the front ends
  output logic       [axl_num_reqs(Cfg)-1:0]                     port_wlb_rd_valid_o,
  output logic       [axl_num_reqs(Cfg)-1:0][AXL_WLB_IDX_W-1:0]  port_wlb_rd_slot_o,
  input  axl_wline_t [axl_num_reqs(Cfg)-1:0]                     port_wlb_rdata_i,
  // to the banks (credited)
  output logic       [Cfg.num_banks-1:0]                     bank_req_valid_o,
  output axl_req_t   [Cfg.num_banks-1:0]                     bank_req_o,
  input  logic       [Cfg.num_banks-1:0]                     bank_req_credit_i,
  // write-data links to the banks, and the landing slots they free
  output logic       [Cfg.num_banks-1:0]                     bank_wdata_valid_o,
  output logic       [Cfg.num_banks-1:0][AXL_LAND_IDX_W-1:0] bank_wdata_land_o,
  output axl_wline_t [Cfg.num_banks-1:0]                     bank_wdata_o,
  input  logic       [Cfg.num_banks-1:0]                     bank_land_free_i,
  input  logic       [Cfg.num_banks-1:0][AXL_LAND_IDX_W-1:0] bank_land_free_idx_i,
  // bandwidth regulation: partitions a bank takes no further request of (registered there),
  // and the regulation state (priority classes of the partitions)
  input  logic       [Cfg.num_banks-1:0][AXL_MAX_PARTS-1:0]  bank_bw_stop_i,
  input  axl_bw_state_t                                      bw_state_i
);

  // Requesters: the subordinate ports, then the list prefetcher's internal requester
  localparam int unsigned NumPorts = axl_num_reqs(Cfg);
  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned VoqCntW = $clog2(AXL_VOQ_DEPTH + 1);
  localparam int unsigned IqCntW = $clog2(AXL_BANK_IQ_DEPTH + 1);
  localparam int unsigned PortIdxW = axl_w(NumPorts);
  localparam int unsigned BankIdxW = axl_w(NumBanks);
  localparam int unsigned LandSlots = axl_land_slots(Cfg);  // write credits of each bank
  localparam int unsigned LandW = axl_w(LandSlots);
  // Arbiter priority key {boosted, not demoted, AxQOS}; the boosted bit is a strict class
  localparam int unsigned ArbKeyW = AXL_QOS_W + 2;

  `AXL_ELAB_CHECK(gen_chk_ports,
                  (NumPorts >= 1) && (NumPorts <= AXL_MAX_REQS) && (Cfg.num_ports <= AXL_MAX_PORTS),
                  "axl_req_xbar: requester count out of range")
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= AXL_MAX_BANKS),
                  "axl_req_xbar: bank count out of range")
  `AXL_ELAB_CHECK(gen_chk_depth, (AXL_VOQ_DEPTH >= 2) && (AXL_BANK_IQ_DEPTH >= 2),
                  "axl_req_xbar: queues below two entries cannot sustain one request a cycle")

  // One queue entry: the command (a write's line stays in its port's buffer).
  typedef struct packed {axl_req_t req;} voq_entry_t;

  // Queue state, indexed [port][bank]
  logic       [NumPorts-1:0][NumBanks-1:0] voq_push;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_pop;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_full;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_empty;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_offer;   // the queue offers an entry
  logic       [NumPorts-1:0][NumBanks-1:0][AXL_PART_W-1:0] voq_offer_part;
  logic       [NumPorts-1:0][NumBanks-1:0][AXL_QOS_W-1:0]  voq_offer_qos;
  logic       [NumPorts-1:0][NumBanks-1:0] voq_offer_line;  // ... a write or atomic
  voq_entry_t [NumPorts-1:0][NumBanks-1:0] voq_head;    // the offered command
  voq_entry_t [NumPorts-1:0]               port_entry;
  logic       [NumPorts-1:0][NumBanks-1:0] wr_head;     // the head carries a line
  logic       [NumPorts-1:0][NumBanks-1:0] wr_taken;    // ... and its bank grants it now
  // the head has waited past the aging limit at its bank (the bank arbiter's registered age)
  logic       [NumPorts-1:0][NumBanks-1:0] head_old;
  // Buffer read port owner of each port: the one bank that may grant a write of the port
  logic       [NumPorts-1:0][BankIdxW-1:0] owner_q;
  logic       [NumPorts-1:0][BankIdxW-1:0] owner_d;
  // Landing slots of each bank that hold no line (the crossbar's credits, with their index)
  logic       [NumBanks-1:0][LandSlots-1:0] land_free_q;
  logic       [NumBanks-1:0][LandSlots-1:0] land_free_d;
  logic       [NumBanks-1:0]                land_avail;   // a slot is free (registered)
  logic       [NumBanks-1:0]                land_avail_d;
  logic       [NumBanks-1:0]                land_enc_valid;
  logic       [NumBanks-1:0][AXL_LAND_IDX_W-1:0] land_idx;
  logic       [NumBanks-1:0]                issue_wr;
  logic       [NumBanks-1:0][PortIdxW-1:0]  issue_port;
  logic       [NumBanks-1:0][AXL_WLB_IDX_W-1:0] issue_wslot;

  // QoS weights and aging limit, registered: the configuration is quasi-static, and a copy here
  // keeps the register block's output path out of the grant to the bank.
  logic [AXL_MAX_PORTS-1:0][AXL_QOS_WEIGHT_W-1:0] qos_weight_q;
  logic [AXL_AGING_W-1:0]                         aging_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : cfg_regs
    if (!rst_ni) begin
      qos_weight_q  <= {AXL_MAX_PORTS{AXL_QOS_WEIGHT_RST}};
      aging_limit_q <= AXL_AGING_RST;
    end else begin
      qos_weight_q  <= cfg_i.qos_weight;
      aging_limit_q <= cfg_i.aging_limit;
    end
  end

  // Weight of each requester; the internal requester has no weight register: weight 1.
  logic [NumPorts-1:0][AXL_QOS_WEIGHT_W-1:0] req_weight;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_weight
    if (p < AXL_MAX_PORTS) begin : gen_port_weight
      assign req_weight[p] = qos_weight_q[p];
    end else begin : gen_fixed_weight
      assign req_weight[p] = AXL_QOS_WEIGHT_RST;
    end
  end

  // Weights of ports a configuration does not have are not used.
  logic unused_weight;
  assign unused_weight = ^qos_weight_q;

  // Credit returns to the ports, one register per queue
  logic [NumPorts-1:0][NumBanks-1:0] port_credit_q;
  logic [NumPorts-1:0][NumBanks-1:0] port_credit_d;

  // -------------------------------------------------------------------------------------------
  // Virtual output queues
  // -------------------------------------------------------------------------------------------
  // Each port's request of the previous cycle, for the port's queues: an entry pushed behind a
  // queue's head in one cycle is read from here in the next (its RAM write is not readable
  // yet). A port pushes into at most one of its queues a cycle.
  voq_entry_t [NumPorts-1:0] port_last_q;

  always_ff @(posedge clk_i) begin : port_last_regs
    for (int p = 0; p < NumPorts; p++) begin
      if (port_req_valid_i[p]) begin
        port_last_q[p] <= port_entry[p];
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    // The queue of (p, b) knows its port, and the landing slot is set at the grant: neither is
    // stored.
    always_comb begin : queue_entry
      port_entry[p].req      = port_req_i[p];
      port_entry[p].req.port = '0;
      port_entry[p].req.land = '0;
    end

    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic [VoqCntW-1:0] voq_count;

      // A one-bank point ignores the bank index (it is zero by construction).
      if (NumBanks == 1) begin : gen_one_bank
        assign voq_push[p][b] = port_req_valid_i[p];
      end else begin : gen_multi_bank
        assign voq_push[p][b] = port_req_valid_i[p] && (port_req_bank_i[p] == AXL_BANK_IDX_W'(b));
      end

      axl_req_xbar_voq #(
        .Depth(AXL_VOQ_DEPTH)
      ) u_voq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (voq_push[p][b]),
        .data_i       (port_entry[p].req),
        .prev_data_i  (port_last_q[p].req),
        .full_o       (voq_full[p][b]),
        .stop_i       (bank_bw_stop_i[b]),
        .offer_valid_o(voq_offer[p][b]),
        .offer_part_o (voq_offer_part[p][b]),
        .offer_qos_o  (voq_offer_qos[p][b]),
        .offer_line_o (voq_offer_line[p][b]),
        .data_o       (voq_head[p][b].req),
        .pop_i        (voq_pop[p][b]),
        .empty_o      (voq_empty[p][b]),
        .count_o      (voq_count)
      );

      // The port spends a credit for every push, so a push into a full queue is a credit
      // protocol violation of the front end.
      `AXL_ASSERT(a_voq_no_overflow, voq_push[p][b] |-> !voq_full[p][b], clk_i, rst_ni)
      `AXL_ASSERT(a_voq_no_underflow, voq_pop[p][b] |-> voq_offer[p][b], clk_i, rst_ni)
      `AXL_ASSERT(a_voq_count_range, voq_count <= VoqCntW'(AXL_VOQ_DEPTH), clk_i, rst_ni)
      `AXL_ASSERT(a_voq_offer_held, voq_offer[p][b] |-> !voq_empty[p][b], clk_i, rst_ni)

      // The offered entry's line bit comes from a register of the queue.
      assign wr_head[p][b] = voq_offer[p][b] && voq_offer_line[p][b];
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
    logic [NumPorts-1:0]                head_pend;  // a head waits (competing or masked)
    logic [NumPorts-1:0]                head_valid; // ... and competes
    logic [NumPorts-1:0]                arb_old;
    logic [NumPorts-1:0]                head_req;   // ... the boosted ones if any
    logic [NumPorts-1:0]                head_normal; // ... its partition is not demoted
    logic [NumPorts-1:0][AXL_PART_W-1:0] head_part;
    logic [NumPorts-1:0][AXL_QOS_W-1:0] head_qos;
    logic [NumPorts-1:0][ArbKeyW-1:0]   head_key;   // {boosted, not demoted, AxQOS}
    logic [NumPorts-1:0][AXL_MAX_PARTS-1:0] head_part_oh; // partition of the head, one-hot
    logic [NumPorts-1:0]                head_stop;  // the bank stops the head's partition
    logic [NumPorts-1:0]                head_boost; // the head's partition is boosted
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
    logic [NumPorts-1:0]                wr_col;     // write heads of the ports to this bank

    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        wr_col[p] = wr_head[p][b];
      end
    end

    // A write head competes only with a landing slot of the bank and the read port of its
    // port's buffer, so a grant always has both; masked for either, it still waits (its age
    // counts), so that it ages and the owner register is held for it. A head of a partition
    // the bank has stopped (held or at its MSHR quota, its waits parked there) neither competes
    // nor waits; heads of other partitions are granted as usual.
    // The stops and the regulation state arrive late in the cycle (registers of the banks and of
    // the regulation unit, across the floorplan): each head's partition is decoded one-hot from
    // its register, so a stop or class bit passes one AND-OR to reach the arbitration.
    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        head_part[p]    = voq_offer_part[p][b];
        head_part_oh[p] = AXL_MAX_PARTS'(1) << head_part[p];
        head_stop[p]    = (bank_bw_stop_i[b] & head_part_oh[p]) != '0;
        head_boost[p]   = (bw_state_i.boost & head_part_oh[p]) != '0;
        // the stop, the latest term, is the last AND of each
        head_pend[p]    = voq_offer[p][b] && !head_stop[p];
        head_valid[p]   = voq_offer[p][b] && (!wr_head[p][b]
                          || (land_avail[b] && (owner_q[p] == BankIdxW'(b))))
                          && !head_stop[p];
        head_qos[p]     = voq_offer_qos[p][b];
        head_weight[p]  = req_weight[p];
      end
    end

    // Demand priority of bandwidth regulation. Heads of boosted partitions (under their
    // minimum) have strict priority: while one is present only boosted heads compete (the
    // arbiter's strict top key bit; axl_bw_prio gives the same set of competing heads, which
    // the assertions check). Among the others a demoted head (soft limit exceeded) ranks below
    // every normal head, whatever its QoS: the class bit sits above the AxQOS bits of the
    // arbiter's priority key. The key is below the arbiter's aging, so a demoted head that has
    // waited past the aging limit is granted like any aged head: a soft limit lowers priority
    // and never masks. With regulation off every head is normal and the key is AxQOS alone.
    axl_bw_prio #(
      .N(NumPorts)
    ) u_prio (
      .req_i   (head_valid),
      .part_i  (head_part),
      .boost_i (bw_state_i.boost),
      .demote_i(bw_state_i.demote),
      .req_o   (head_req),
      .normal_o(head_normal)
    );

    always_comb begin : arb_key
      for (int p = 0; p < NumPorts; p++) begin
        head_key[p] = {head_boost[p], head_normal[p], head_qos[p]};
      end
    end

    axl_wrr_arb #(
      .N        (NumPorts),
      .QosW     (ArbKeyW),
      .StrictTop(1'b1)
    ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (head_valid),
      .pend_i       (head_pend),
      .qos_i        (head_key),
      .weight_i     (head_weight),
      .aging_limit_i(aging_limit_q),
      .advance_i    (issue),
      .gnt_o        (gnt),
      .gnt_idx_o    (gnt_idx),
      .valid_o      (gnt_valid),
      .old_o        (arb_old)
    );

    for (genvar p = 0; p < NumPorts; p++) begin : gen_old
      assign head_old[p][b] = arb_old[p];
    end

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

    assign issue_wr[b] = issue && ((gnt & wr_col) != '0);
    for (genvar p = 0; p < NumPorts; p++) begin : gen_taken
      assign wr_taken[p][b] = issue && gnt[p] && wr_col[p];
    end
    assign issue_port[b]  = gnt_idx;
    assign issue_wslot[b] = sel_entry.req.wslot;

    // The bank does not use the buffer slot (the line comes on the write-data link).
    always_comb begin : bank_command
      bank_req_o[b]       = sel_entry.req;
      bank_req_o[b].port  = AXL_PORT_IDX_W'(gnt_idx);
      bank_req_o[b].wslot = '0;
      if ((gnt & wr_col) != '0) begin
        bank_req_o[b].land = land_idx[b];
      end
    end

    assign bank_req_valid_o[b] = issue;

    `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt, clk_i, rst_ni)
    `AXL_ASSERT(a_gnt_to_requester, (gnt & ~head_valid) == '0, clk_i, rst_ni)
    // a head of a partition that is not boosted is granted only while no boosted head competes
    `AXL_ASSERT(a_gnt_class, (gnt & ~head_req) == '0, clk_i, rst_ni)
    `AXL_ASSERT(a_gnt_valid, gnt_valid == (gnt != '0), clk_i, rst_ni)
    `AXL_ASSERT(a_gnt_idx, gnt_valid |-> gnt[gnt_idx], clk_i, rst_ni)
    `AXL_ASSERT(a_iq_credit_range, iq_credit_count <= IqCntW'(AXL_BANK_IQ_DEPTH), clk_i, rst_ni)
    // A bank never returns more credits than it holds entries sent by the crossbar.
    `AXL_ASSERT(a_iq_credit_no_overflow,
                bank_req_credit_i[b] |-> (iq_credit_count < IqCntW'(AXL_BANK_IQ_DEPTH)), clk_i,
                rst_ni)
  end

  // -------------------------------------------------------------------------------------------
  // Buffer read port owners. A port's write heads that wait (not granted in this cycle), and of
  // them the aged ones (waited past the aging limit at their bank), decide the next owner:
  // while the owner's own head is aged it stays; else it moves to the next bank after the
  // current one with an aged write head of the port; else to the next bank with a waiting one;
  // with none it stays. Among k banks with unaged writes of one port each gets the read port
  // every k cycles at least, so a port with writes for two or more banks can deliver a line a
  // cycle; an aged write head gets the read port one cycle after it ages (or after the aged
  // head that holds the owner is granted) and keeps it until its grant, so rotation never
  // keeps it from competing. The ages are registers of the arbiters; only the grant of this
  // cycle is added after the arbitration, into the owner register.
  // -------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : gen_owner
    if (NumBanks == 1) begin : gen_one_bank
      assign owner_d[p] = '0;
      logic unused_taken;
      assign unused_taken = ^{wr_taken[p], head_old[p]};
    end else begin : gen_rotate
      logic [NumBanks-1:0] wr_wait;  // write heads of the port not granted in this cycle
      logic [NumBanks-1:0] wr_aged;  // ... that have waited past the aging limit
      logic [NumBanks-1:0] wr_cand;  // banks the owner may move to

      always_comb begin : owner_cand
        for (int b = 0; b < NumBanks; b++) begin
          wr_wait[b] = wr_head[p][b] && !wr_taken[p][b];
          wr_aged[b] = wr_wait[b] && head_old[p][b];
        end
        wr_cand = (wr_aged != '0) ? wr_aged : wr_wait;
      end

      logic [BankIdxW-1:0] rot_next;  // the next candidate bank after the owner

      always_comb begin : owner_rotate
        rot_next = owner_q[p];
        for (int k = NumBanks; k >= 1; k--) begin
          logic [BankIdxW-1:0] cand;
          cand = BankIdxW'(owner_q[p] + BankIdxW'(k));
          if (wr_cand[cand]) begin
            rot_next = cand;
          end
        end
      end

      assign owner_d[p] = wr_aged[owner_q[p]] ? owner_q[p] : rot_next;

      // An aged write head keeps the owner until its grant, and an aged one gets it next.
      `AXL_ASSERT(a_owner_aged_stays, wr_aged[owner_q[p]] |-> (owner_d[p] == owner_q[p]), clk_i,
                  rst_ni)
      `AXL_ASSERT(a_owner_to_aged, (wr_aged != '0) |-> wr_aged[owner_d[p]], clk_i, rst_ni)
      `AXL_ASSERT(a_owner_range, int'(owner_q[p]) < NumBanks, clk_i, rst_ni)
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : owner_regs
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      owner_q <= owner_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Landing slots: the lowest free one goes with a write the bank grants; the bank frees it
  // with a registered pulse, usable from the next cycle.
  // -------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NumBanks; b++) begin : gen_land
    logic [LandSlots-1:0] take_oh;
    logic [LandSlots-1:0] give_oh;
    logic [LandW-1:0]     land_enc;
    logic [LandW-1:0]     give_idx;

    axl_prio_enc #(
      .N(LandSlots)
    ) u_land_enc (
      .req_i  (land_free_q[b]),
      .idx_o  (land_enc),
      .valid_o(land_enc_valid[b])
    );

    assign land_idx[b] = AXL_LAND_IDX_W'(land_enc);
    assign give_idx    = LandW'(bank_land_free_idx_i[b]);

    always_comb begin : land_next
      for (int s = 0; s < int'(LandSlots); s++) begin
        take_oh[s] = issue_wr[b] && (land_idx[b] == AXL_LAND_IDX_W'(s));
        give_oh[s] = bank_land_free_i[b] && (bank_land_free_idx_i[b] == AXL_LAND_IDX_W'(s));
      end
      land_free_d[b] = (land_free_q[b] & ~take_oh) | give_oh;
    end

    // Whether the bank has a free slot is registered from the next free mask, so the write
    // heads' eligibility starts at a flop instead of a reduction of the mask.
    assign land_avail_d[b] = |land_free_d[b];

    `AXL_ASSERT(a_land_take_free, issue_wr[b] |-> land_avail[b], clk_i, rst_ni)
    `AXL_ASSERT(a_land_avail, land_avail[b] == land_enc_valid[b], clk_i, rst_ni)
    `AXL_ASSERT(a_land_give_held, bank_land_free_i[b] |-> !land_free_q[b][give_idx], clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : land_regs
    if (!rst_ni) begin
      land_free_q <= '1;
      land_avail  <= '1;
    end else begin
      land_free_q <= land_free_d;
      land_avail  <= land_avail_d;
    end
  end

  axl_req_xbar_wdata #(
    .NumPorts(NumPorts),
    .NumBanks(NumBanks)
  ) u_wdata (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .issue_wr_i         (issue_wr),
    .issue_port_i       (issue_port),
    .issue_wslot_i      (issue_wslot),
    .issue_land_i       (land_idx),
    .port_wlb_rd_valid_o(port_wlb_rd_valid_o),
    .port_wlb_rd_slot_o (port_wlb_rd_slot_o),
    .port_wlb_rdata_i   (port_wlb_rdata_i),
    .bank_wdata_valid_o (bank_wdata_valid_o),
    .bank_wdata_land_o  (bank_wdata_land_o),
    .bank_wdata_o       (bank_wdata_o)
  );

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
                        cfg_i.sp_alloc_off, cfg_i.pf_boundary, cfg_i.bank_drop,
                        cfg_i.inj_sf_bits, cfg_i.sf_en};
  // Holds, quotas and the window start act in the banks; the stops carry what the bank needs.
  logic unused_bw_state;
  assign unused_bw_state = ^{bw_state_i.hold, bw_state_i.mshr_quota, bw_state_i.win_start};
  // A one-bank point does not look at the bank index.
  logic unused_bank_idx;
  assign unused_bank_idx = ^port_req_bank_i;

endmodule
