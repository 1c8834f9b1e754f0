// -----------------------------------------------------------------------------------------------
// tb_axl_req_xbar -- unit test of the request crossbar.
// Function : port models with credit counters (AXL_VOQ_DEPTH per bank, a returned credit usable
//            in the cycle it arrives) and bank models with an input queue of AXL_BANK_IQ_DEPTH
//            entries and registered credit returns. An independent model of the queues checks
//            every cycle: credits never over- or underflow, every request arrives once at its
//            bank with its payload, order per (port, bank) is kept, a bank gets a request
//            exactly when some head is eligible and the bank has room, the winner is an aged
//            head if any (waited more than the aging limit) else a head of the highest QoS.
//            Phases: one port streaming to one bank (full rate), ports to distinct banks,
//            weighted round-robin shares, QoS with aging, long random traffic, drain.
// Latency  : the model follows the specification: a request is eligible the cycle after it is
//            sent; a bank credit returns the cycle after the pop.
// Handshake: prints one TEST PASSED / TEST FAILED line; a cycle watchdog fails on a hang.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_req_xbar;
  import axl_pkg::*;

  parameter string Preset = "gateway";
  localparam axl_cfg_t Cfg = axl_preset(Preset);
  // Requesters: the subordinate ports, then the list prefetcher's internal requester, whose
  // arbitration weight is fixed at 1 (Interfaces, Next-release links; List prefetcher chapter)
  localparam int NP = axl_num_reqs(Cfg);
  localparam int NB = Cfg.num_banks;

  // Phase 3 weight of requester p: p + 1 for a port, 1 for the internal requester
  function automatic int weight_of(int p);
    return (p < AXL_MAX_PORTS) ? p + 1 : 1;
  endfunction
  localparam int VoqDepth = AXL_VOQ_DEPTH;
  localparam int IqDepth = AXL_BANK_IQ_DEPTH;
  localparam int WatchdogCycles = 200000;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  axl_reg_cfg_t                         cfg;
  axl_reg_cfg_t                         cfg_next;  // phase settings, applied at a cycle start
  axl_reg_cfg_t                         cfg_used;  // the settings the crossbar uses this cycle
  logic       [NP-1:0]                  port_req_valid;
  logic       [NP-1:0][AXL_BANK_IDX_W-1:0] port_req_bank;
  axl_req_t   [NP-1:0]                  port_req;
  axl_wline_t [NP-1:0]                  port_req_wline;
  logic       [NP-1:0][NB-1:0]          port_req_credit;
  logic       [NB-1:0]                  bank_req_valid;
  axl_req_t   [NB-1:0]                  bank_req;
  logic       [NB-1:0]                  bank_wdata_valid;  // reads only: never set
  logic       [NB-1:0]                  bank_req_credit;

  always #1.0 clk = ~clk;  // 2.0 ns core clock

  axl_req_xbar #(
    .Cfg(Cfg)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .port_req_valid_i (port_req_valid),
    .port_req_bank_i  (port_req_bank),
    .port_req_i       (port_req),
    .port_req_credit_o(port_req_credit),
    .bank_req_valid_o (bank_req_valid),
    .bank_req_o       (bank_req),
    .bank_req_credit_i(bank_req_credit),
    .port_wlb_rd_valid_o(),
    .port_wlb_rd_slot_o (),
    .port_wlb_rdata_i   (port_req_wline),
    .bank_wdata_valid_o (bank_wdata_valid),
    .bank_wdata_land_o  (),
    .bank_wdata_o       (),
    .bank_land_free_i   ('0),
    .bank_land_free_idx_i('0)
  );

  // ---------------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    axl_req_t   req;
    axl_wline_t wline;
    longint     sent;
  } item_t;

  item_t  voq_model[NP][NB][$];   // requests sent, not yet seen at the bank, in order
  longint last_pop[NP][NB];       // cycle the previous head left the queue
  int     port_credit[NP][NB];    // credits the port holds
  int     bank_occ[NB];           // entries in the bank input queue
  logic [NB-1:0] bank_pop_prev;   // pops of the previous cycle: this cycle's credit pulses

  longint cyc = 0;
  int     errors = 0;
  int     n_sent = 0;
  int     n_recv = 0;
  int     n_aged_wins = 0;

  // Phase knobs
  typedef enum {
    BANK_RANDOM,
    BANK_FIXED,
    BANK_ZERO
  } bank_mode_e;
  int         send_pct [NP];
  bank_mode_e bank_mode;
  int         fixed_bank [NP];
  int         qos_fixed [NP];
  bit         qos_random;
  int         pop_pct [NB];
  int         sends_phase [NP];
  int         grants_phase [NP];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cyc, msg);
  endfunction

  function automatic axl_req_t rand_req(int p);
    axl_req_t r;
    r = $bits(axl_req_t)'({$urandom, $urandom, $urandom});
    r.port = AXL_PORT_IDX_W'(p);
    // The command path is tested with reads; writes wait for a landing slot and their port's
    // buffer read port, which tb_axl_req_xbar_wdata covers.
    r.op   = AXL_OP_READ;
    r.qos  = qos_random ? AXL_QOS_W'($urandom_range(0, 3)) : AXL_QOS_W'(qos_fixed[p]);
    return r;
  endfunction

  function automatic axl_wline_t rand_wline();
    axl_wline_t w;
    for (int i = 0; i < $bits(axl_wline_t) / 32; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  function automatic longint head_since(int p, int b);
    longint s;
    s = voq_model[p][b][0].sent + 1;
    if (last_pop[p][b] + 1 > s) s = last_pop[p][b] + 1;
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle: drive the inputs of cycle cyc, then check the outputs of cycle cyc.
  // ---------------------------------------------------------------------------------------------
  task automatic step();
    logic [NP-1:0] send;
    int            send_bank [NP];
    item_t         sent_item [NP];
    logic [NB-1:0] pop;

    @(posedge clk);
    #0.2;
    cyc++;

    // Configuration changes take effect at a cycle boundary; the crossbar registers the QoS
    // weights and the aging limit, so it arbitrates with the values of the cycle before.
    cfg_used = cfg;
    cfg = cfg_next;

    // Bank credit pulses: registered, from the pops of the previous cycle.
    bank_req_credit = bank_pop_prev;

    // Port models: a credit returned this cycle is usable now.
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (port_req_credit[p][b] === 1'b1) begin
          if (port_credit[p][b] >= VoqDepth)
            fail($sformatf("credit overflow port %0d bank %0d", p, b));
          port_credit[p][b]++;
        end else if (port_req_credit[p][b] !== 1'b0) begin
          fail("credit output unknown");
        end
      end
    end
    for (int p = 0; p < NP; p++) begin
      int b;
      case (bank_mode)
        BANK_RANDOM: b = $urandom_range(0, NB - 1);
        BANK_FIXED:  b = fixed_bank[p];
        default:     b = 0;
      endcase
      send[p]      = ($urandom_range(1, 100) <= send_pct[p]) && (port_credit[p][b] > 0);
      send_bank[p] = b;
      port_req_valid[p] = send[p];
      port_req_bank[p]  = send[p] ? AXL_BANK_IDX_W'(b) : AXL_BANK_IDX_W'($urandom);
      port_req[p]       = rand_req(p);
      port_req_wline[p] = rand_wline();
      if (send[p]) begin
        port_credit[p][b]--;
        sent_item[p].req   = port_req[p];
        sent_item[p].wline = port_req_wline[p];
        sent_item[p].sent  = cyc;
        sends_phase[p]++;
      end
    end

    #0.5;

    // Bank side checks for this cycle.
    for (int b = 0; b < NB; b++) begin
      bit     any_elig;
      bit     any_aged;
      int     max_qos;
      bit     expect_issue;
      any_elig = 0;
      any_aged = 0;
      max_qos  = -1;
      for (int p = 0; p < NP; p++) begin
        if (voq_model[p][b].size() > 0 && voq_model[p][b][0].sent < cyc) begin
          any_elig = 1;
          if (int'(voq_model[p][b][0].req.qos) > max_qos)
            max_qos = int'(voq_model[p][b][0].req.qos);
          if (cyc - head_since(p, b) > longint'(cfg_used.aging_limit)) any_aged = 1;
        end
      end
      expect_issue = any_elig && (bank_occ[b] < IqDepth);
      if (bank_req_valid[b] !== expect_issue) begin
        fail($sformatf(
             "bank %0d valid %b, model expects %b (occ %0d)",
             b,
             bank_req_valid[b],
             expect_issue,
             bank_occ[b]
             ));
      end
      if (bank_wdata_valid[b] !== 1'b0) fail($sformatf("bank %0d: write data for reads", b));
      if (bank_req_valid[b] === 1'b1) begin
        int g;
        g = int'(bank_req[b].port);
        if (g >= NP || voq_model[g][b].size() == 0 || voq_model[g][b][0].sent >= cyc) begin
          fail($sformatf("bank %0d got a request of port %0d that has none eligible", b, g));
        end else begin
          item_t exp_item;
          exp_item = voq_model[g][b][0];
          // Interfaces: a read reaches the bank with wslot and land zero
          exp_item.req.wslot = '0;
          exp_item.req.land  = '0;
          if (bank_req[b] !== exp_item.req) begin
            fail($sformatf("bank %0d port %0d: payload differs from the oldest request", b, g));
          end
          if (any_aged) begin
            if (!(cyc - head_since(g, b) > longint'(cfg_used.aging_limit))) begin
              fail($sformatf("bank %0d: an aged head waits but port %0d won", b, g));
            end else begin
              n_aged_wins++;
            end
          end else if (int'(exp_item.req.qos) != max_qos) begin
            fail($sformatf(
                 "bank %0d: port %0d qos %0d won over qos %0d", b, g, exp_item.req.qos, max_qos));
          end
          void'(voq_model[g][b].pop_front());
          last_pop[g][b] = cyc;
          grants_phase[g]++;
          n_recv++;
        end
      end
    end

    // Bank input queues: pop from what was there at the start of the cycle.
    for (int b = 0; b < NB; b++) begin
      pop[b] = (bank_occ[b] > 0) && ($urandom_range(1, 100) <= pop_pct[b]);
      bank_occ[b] += ((bank_req_valid[b] === 1'b1) ? 1 : 0) - (pop[b] ? 1 : 0);
      if (bank_occ[b] > IqDepth) fail($sformatf("bank %0d input queue overflow", b));
    end
    bank_pop_prev = pop;

    for (int p = 0; p < NP; p++) begin
      if (send[p]) begin
        voq_model[p][send_bank[p]].push_back(sent_item[p]);
        n_sent++;
      end
    end
  endtask

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) step();
  endtask

  function automatic void phase_reset();
    for (int p = 0; p < NP; p++) begin
      send_pct[p]     = 0;
      fixed_bank[p]   = 0;
      qos_fixed[p]    = 0;
      sends_phase[p]  = 0;
      grants_phase[p] = 0;
    end
    for (int b = 0; b < NB; b++) pop_pct[b] = 100;
    bank_mode  = BANK_ZERO;
    qos_random = 0;
  endfunction

  function automatic bit all_empty();
    for (int p = 0; p < NP; p++)
    for (int b = 0; b < NB; b++) if (voq_model[p][b].size() != 0) return 0;
    for (int b = 0; b < NB; b++) if (bank_occ[b] != 0) return 0;
    return 1;
  endfunction

  task automatic drain();
    int n;
    phase_reset();
    n = 0;
    while (!all_empty() && n < 1000) begin
      step();
      n++;
    end
    run(4);  // credits of the last pops come back
    if (!all_empty()) fail("requests left after drain");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------------------------
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED tb_axl_req_xbar (%s): watchdog after %0d cycles", Preset, WatchdogCycles);
    $finish;
  end

  // ---------------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------------
  initial begin
    cfg_next = '0;
    for (int p = 0; p < AXL_MAX_PORTS; p++) cfg_next.qos_weight[p] = AXL_QOS_WEIGHT_RST;
    cfg_next.aging_limit = AXL_AGING_RST;
    cfg = cfg_next;
    cfg_used = cfg_next;
    port_req_valid  = '0;
    port_req_bank   = '0;
    port_req        = '0;
    port_req_wline  = '0;
    bank_req_credit = '0;
    bank_pop_prev   = '0;
    for (int p = 0; p < NP; p++)
    for (int b = 0; b < NB; b++) begin
      port_credit[p][b] = VoqDepth;
      last_pop[p][b]    = -10;
    end
    for (int b = 0; b < NB; b++) bank_occ[b] = 0;
    phase_reset();

    repeat (5) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // Phase 1: one port streaming to one bank at full rate.
    begin
      int first_recv;
      phase_reset();
      send_pct[0] = 100;
      run(10);
      first_recv = n_recv;
      for (int p = 0; p < NP; p++) sends_phase[p] = 0;
      run(300);
      if (sends_phase[0] != 300)
        fail($sformatf("stream: port 0 sent %0d of 300 cycles", sends_phase[0]));
      if (n_recv - first_recv != 300)
        fail($sformatf("stream: bank 0 took %0d in 300 cycles", n_recv - first_recv));
      $display("stream 1 port -> 1 bank: %0d requests in 300 cycles", sends_phase[0]);
      drain();
    end

    // Phase 2: every port to its own bank (shared when there are fewer banks).
    begin
      int recv_start;
      int expect_n;
      phase_reset();
      bank_mode = BANK_FIXED;
      for (int p = 0; p < NP; p++) begin
        send_pct[p]   = 100;
        fixed_bank[p] = p % NB;
      end
      run(10);
      recv_start = n_recv;
      run(300);
      expect_n = 300 * ((NP < NB) ? NP : NB);
      if (n_recv - recv_start < expect_n)
        fail($sformatf("parallel: %0d of %0d requests", n_recv - recv_start, expect_n));
      $display("parallel ports -> banks: %0d requests in 300 cycles", n_recv - recv_start);
      drain();
    end

    // Phase 3: weighted round-robin shares, all ports backlogged on bank 0, equal QoS.
    begin
      int wsum;
      phase_reset();
      cfg_next.aging_limit = 8'd255;
      wsum = 0;
      for (int p = 0; p < NP; p++) begin
        if (p < AXL_MAX_PORTS) cfg_next.qos_weight[p] = 4'(p + 1);
        wsum += weight_of(p);
        send_pct[p] = 100;
      end
      run(20);
      for (int p = 0; p < NP; p++) grants_phase[p] = 0;
      run(50 * wsum);
      for (int p = 0; p < NP; p++) begin
        int expect_n;
        expect_n = 50 * weight_of(p);
        if (grants_phase[p] < expect_n - 4 || grants_phase[p] > expect_n + 4) begin
          fail($sformatf(
               "wrr: port %0d weight %0d got %0d grants, expected about %0d",
               p,
               weight_of(
                 p
               ),
               grants_phase[p],
               expect_n
               ));
        end
      end
      drain();
    end

    // Phase 4: strict QoS with aging: the low-QoS ports must still be served.
    begin
      int aged_before;
      phase_reset();
      cfg_next.aging_limit = 8'd20;
      for (int p = 0; p < NP; p++) begin
        if (p < AXL_MAX_PORTS) cfg_next.qos_weight[p] = 4'd1;
        qos_fixed[p] = 4 * p + 1;
        send_pct[p]  = 100;
      end
      pop_pct[0] = 60;
      aged_before = n_aged_wins;
      run(3000);
      for (int p = 0; p < NP; p++) begin
        if (grants_phase[p] == 0) fail($sformatf("qos: port %0d never served", p));
      end
      if (NP > 1 && n_aged_wins == aged_before) fail("qos: no grant by aging seen");
      $display("qos + aging: grants per port %p, aged wins %0d", grants_phase,
               n_aged_wins - aged_before);
      drain();
    end

    // Phase 5: long random traffic with changing knobs.
    for (int round = 0; round < 20; round++) begin
      phase_reset();
      bank_mode  = BANK_RANDOM;
      qos_random = 1;
      case (round % 3)
        0: cfg_next.aging_limit = 8'd4;
        1: cfg_next.aging_limit = 8'd16;
        default: cfg_next.aging_limit = 8'd64;
      endcase
      for (int p = 0; p < NP; p++) begin
        if (p < AXL_MAX_PORTS) cfg_next.qos_weight[p] = 4'($urandom_range(0, 15));
        send_pct[p] = $urandom_range(30, 100);
      end
      for (int b = 0; b < NB; b++) pop_pct[b] = $urandom_range(20, 100);
      run(1000);
    end
    drain();

    // Every credit is back with its owner.
    for (int p = 0; p < NP; p++)
    for (int b = 0; b < NB; b++)
    if (port_credit[p][b] != VoqDepth)
      fail($sformatf("port %0d bank %0d holds %0d credits", p, b, port_credit[p][b]));
    if (n_sent != n_recv) fail($sformatf("sent %0d, received %0d", n_sent, n_recv));

    if (errors == 0) begin
      $display("TEST PASSED tb_axl_req_xbar (%s): %0d requests, %0d aged wins", Preset, n_sent,
               n_aged_wins);
    end else begin
      $display("TEST FAILED tb_axl_req_xbar (%s): %0d errors", Preset, errors);
    end
    $finish;
  end

endmodule
