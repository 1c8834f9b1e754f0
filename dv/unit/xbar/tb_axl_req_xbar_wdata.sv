// -----------------------------------------------------------------------------------------------
// tb_axl_req_xbar_wdata -- unit test of the request crossbar's write-data path.
// Function : port models keep a write line buffer (random lines, slots reused once read) and
//            send write and read commands with credits; bank models pop their input queues at
//            a set rate and hold each landing slot a set number of cycles. An independent
//            model of the Interfaces chapter checks every cycle: a granted write names a slot
//            the bank does not hold; its port's buffer is read the next cycle at the command's
//            slot; the line reaches the bank two cycles after the command with its slot and
//            data; no other read or transfer; every command once, in order per (port, bank); a
//            write granted only at its port's buffer read port owner, kept by the Crossbars
//            chapter (Read port conflicts) from the model's own head wait counters. Phases:
//            one port to two and four banks (at least half a line a cycle), all ports to random
//            banks, long slot holds, slot reuse, reset under traffic, drain; write aging (port
//            0 at QoS 0 to banks 0 and 1, the others higher on a slow bank 0, small limits): an
//            aged write head at its owner passed by at most N - 1 taken grants of others, and
//            such heads must occur after waits masked by the owner register.
// Latency  : the model follows the specification (Interfaces: request crossbar to bank).
// Handshake: prints one TEST PASSED / TEST FAILED line; a cycle watchdog fails on a hang.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_req_xbar_wdata;
  import axl_pkg::*;

  parameter string Preset = "gateway";
  localparam axl_cfg_t Cfg = axl_preset(Preset);
  // Requesters: the subordinate ports, then the list prefetcher's internal requester
  localparam int NP = axl_num_reqs(Cfg);
  localparam int NB = Cfg.num_banks;
  localparam int VoqDepth = AXL_VOQ_DEPTH;
  localparam int IqDepth = AXL_BANK_IQ_DEPTH;
  localparam int Slots = AXL_WLB_SLOTS;
  localparam int Land = axl_land_slots(Cfg);  // the landing slots of a bank
  localparam int Lag = 2;  // Interfaces: the line follows its command by two cycles
  localparam int WatchdogCycles = 200000;
  localparam logic [AXL_AGING_W-1:0] AgingLimits[3] = '{8'd0, 8'd2, 8'd6};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  axl_reg_cfg_t                              cfg;
  logic       [NP-1:0]                       port_req_valid;
  logic       [NP-1:0][AXL_BANK_IDX_W-1:0]   port_req_bank;
  axl_req_t   [NP-1:0]                       port_req;
  logic       [NP-1:0][NB-1:0]               port_req_credit;
  logic       [NP-1:0]                       wlb_rd_valid;
  logic       [NP-1:0][AXL_WLB_IDX_W-1:0]    wlb_rd_slot;
  axl_wline_t [NP-1:0]                       wlb_rdata;
  logic       [NB-1:0]                       bank_req_valid;
  axl_req_t   [NB-1:0]                       bank_req;
  logic       [NB-1:0]                       bank_req_credit;
  logic       [NB-1:0]                       wdata_valid;
  logic       [NB-1:0][AXL_LAND_IDX_W-1:0]   wdata_land;
  axl_wline_t [NB-1:0]                       wdata;
  logic       [NB-1:0]                       land_free;
  logic       [NB-1:0][AXL_LAND_IDX_W-1:0]   land_free_idx;

  always #1.0 clk = ~clk;

  axl_req_xbar #(
    .Cfg(Cfg)
  ) dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .cfg_i               (cfg),
    .port_req_valid_i    (port_req_valid),
    .port_req_bank_i     (port_req_bank),
    .port_req_i          (port_req),
    .port_req_credit_o   (port_req_credit),
    .port_wlb_rd_valid_o (wlb_rd_valid),
    .port_wlb_rd_slot_o  (wlb_rd_slot),
    .port_wlb_rdata_i    (wlb_rdata),
    .bank_req_valid_o    (bank_req_valid),
    .bank_req_o          (bank_req),
    .bank_req_credit_i   (bank_req_credit),
    .bank_wdata_valid_o  (wdata_valid),
    .bank_wdata_land_o   (wdata_land),
    .bank_wdata_o        (wdata),
    .bank_land_free_i    (land_free),
    .bank_land_free_idx_i(land_free_idx),
    .bank_bw_stop_i      ('0),
    .bw_state_i          (axl_bw_pkg::axl_bw_state_off(Cfg.num_mshr))
  );

  // ---------------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    axl_req_t req;
    longint   sent;
  } item_t;

  typedef struct {
    longint     due;    // cycle of the expected event
    int         port;
    int         slot;   // buffer slot (read) or landing slot (line)
    axl_wline_t line;
  } exp_t;

  item_t      voq_model[NP][NB][$];
  int         port_credit[NP][NB];
  axl_wline_t wlb_line[NP][Slots];
  bit         wlb_used[NP][Slots];    // holds a line named by a command not yet read
  int         wlb_free_list[NP][$];
  axl_wline_t rdata_q[NP];            // RAM output register of each port's buffer
  int         bank_occ[NB];
  logic [NB-1:0] bank_pop_prev;
  bit         land_held[NB][Land];
  longint     land_until[NB][Land];
  exp_t       exp_rd[NP][$];          // buffer reads expected, per port
  exp_t       exp_line[NB][$];        // lines expected, per bank

  longint cyc = 0;
  int     errors = 0;
  int     n_wr_sent = 0;
  int     n_lines = 0;
  int     n_multi = 0;                // cycles in which two or more banks had a write of port 0
  int     phase_lines = 0;
  // Buffer read port owners and head waits (the model's, from the chapter text)
  int     owner_m[NP];
  int     age_m[NP][NB];              // cycles the queue head waited without a taken grant
  int     passed_m[NP][NB];           // taken grants of others while the head is aged at owner
  bit     masked_m[NP][NB];           // the head's wait had a cycle with the owner elsewhere
  bit     check_pass = 0;             // landing slots never short: passing is bounded
  int     n_aged_masked = 0;          // aged write heads whose wait was masked by the owner
  int     n_owner_checks = 0;

  // Phase knobs
  int  send_pct[NP];
  int  wr_pct;
  int  bank_lo[NP];
  int  bank_hi[NP];
  int  pop_pct[NB];
  int  hold_min;
  int  hold_max;
  int  qos_of[NP];
  int  wr_pct_of[NP];  // -1: wr_pct

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cyc, msg);
  endfunction

  function automatic axl_wline_t rand_line();
    axl_wline_t w;
    for (int i = 0; i < $bits(axl_wline_t) / 32; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < NP; p++) begin
      wlb_free_list[p].delete();
      for (int s = 0; s < Slots; s++) begin
        wlb_used[p][s] = 0;
        wlb_free_list[p].push_back(s);
      end
      for (int b = 0; b < NB; b++) begin
        voq_model[p][b].delete();
        port_credit[p][b] = VoqDepth;
      end
      exp_rd[p].delete();
      owner_m[p] = 0;
      for (int b = 0; b < NB; b++) begin
        age_m[p][b]    = 0;
        passed_m[p][b] = 0;
        masked_m[p][b] = 0;
      end
    end
    for (int b = 0; b < NB; b++) begin
      bank_occ[b] = 0;
      exp_line[b].delete();
      for (int s = 0; s < Land; s++) land_held[b][s] = 0;
    end
    bank_pop_prev = '0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // One cycle: drive the inputs of cycle cyc, then check its outputs.
  // ---------------------------------------------------------------------------------------------
  task automatic step();
    logic [NP-1:0] send;
    int            send_bank[NP];
    item_t         sent_item[NP];
    logic [NB-1:0] pop;
    int            granted[NB];

    @(posedge clk);
    #0.2;
    cyc++;
    bank_req_credit = bank_pop_prev;

    // Buffer RAM outputs: the line of the read of the previous cycle (held otherwise).
    for (int p = 0; p < NP; p++) wlb_rdata[p] = rdata_q[p];

    // Landing slot frees: at most one per bank a cycle, from a register in the bank.
    land_free = '0;
    land_free_idx = '0;
    for (int b = 0; b < NB; b++) begin
      for (int s = 0; s < Land; s++) begin
        if (land_held[b][s] && land_until[b][s] <= cyc && !land_free[b]) begin
          land_free[b]     = 1'b1;
          land_free_idx[b] = AXL_LAND_IDX_W'(s);
          land_held[b][s]  = 0;
        end
      end
    end

    // Port credits and commands
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (port_req_credit[p][b] === 1'b1) begin
          if (port_credit[p][b] >= VoqDepth) fail($sformatf("credit overflow %0d/%0d", p, b));
          port_credit[p][b]++;
        end
      end
    end
    for (int p = 0; p < NP; p++) begin
      int  b;
      bit  wr;
      b  = $urandom_range(bank_lo[p], bank_hi[p]);
      wr = ($urandom_range(1, 100) <= ((wr_pct_of[p] < 0) ? wr_pct : wr_pct_of[p]));
      send[p] = ($urandom_range(1, 100) <= send_pct[p]) && (port_credit[p][b] > 0)
             && (!wr || wlb_free_list[p].size() > 0);
      send_bank[p]      = b;
      port_req_valid[p] = send[p];
      port_req_bank[p]  = AXL_BANK_IDX_W'(b);
      port_req[p]       = $bits(axl_req_t)'({$urandom, $urandom, $urandom});
      port_req[p].port  = AXL_PORT_IDX_W'(p);
      port_req[p].qos   = AXL_QOS_W'(qos_of[p]);
      port_req[p].op    = wr ? (($urandom_range(0, 3) == 0) ? AXL_OP_ATOMIC : AXL_OP_WRITE)
                             : AXL_OP_READ;
      if (send[p]) begin
        if (wr) begin
          int s;
          // the most recently freed slot first: slots are reused at once
          s = wlb_free_list[p].pop_back();
          wlb_used[p][s]    = 1;
          wlb_line[p][s]    = rand_line();
          port_req[p].wslot = AXL_WLB_IDX_W'(s);
          n_wr_sent++;
        end
        port_credit[p][b]--;
        sent_item[p].req  = port_req[p];
        sent_item[p].sent = cyc;
      end
    end

    #0.5;

    // Buffer reads of this cycle: exactly the expected ones
    for (int p = 0; p < NP; p++) begin
      bit want;
      want = (exp_rd[p].size() > 0) && (exp_rd[p][0].due == cyc);
      if (wlb_rd_valid[p] !== want) begin
        fail($sformatf("port %0d buffer read %b, expected %b", p, wlb_rd_valid[p], want));
      end
      if (want) begin
        exp_t e;
        e = exp_rd[p].pop_front();
        if (exp_rd[p].size() > 0 && exp_rd[p][0].due == cyc) begin
          fail($sformatf("two banks took lines of port %0d in one cycle", p));
          while (exp_rd[p].size() > 0 && exp_rd[p][0].due == cyc) void'(exp_rd[p].pop_front());
        end
        if (int'(wlb_rd_slot[p]) != e.slot) begin
          fail($sformatf("port %0d read slot %0d, expected %0d", p, wlb_rd_slot[p], e.slot));
        end
        if (!wlb_used[p][e.slot]) fail($sformatf("port %0d slot %0d read twice", p, e.slot));
        rdata_q[p]          = wlb_line[p][e.slot];
        wlb_used[p][e.slot] = 0;
        wlb_free_list[p].push_back(e.slot);
      end
    end

    // Lines of this cycle
    for (int b = 0; b < NB; b++) begin
      bit want;
      want = (exp_line[b].size() > 0) && (exp_line[b][0].due == cyc);
      if (wdata_valid[b] !== want) begin
        fail($sformatf("bank %0d line valid %b, expected %b", b, wdata_valid[b], want));
      end
      if (want) begin
        exp_t e;
        e = exp_line[b].pop_front();
        if (int'(wdata_land[b]) != e.slot) fail($sformatf("bank %0d landing slot differs", b));
        if (wdata[b] !== e.line) begin
          fail($sformatf("bank %0d: line of port %0d differs from its buffer slot", b, e.port));
        end
        n_lines++;
        phase_lines++;
      end
    end

    // Commands granted this cycle
    for (int b = 0; b < NB; b++) granted[b] = -1;
    begin
      int nwr;
      nwr = 0;
      for (int b = 0; b < NB; b++) begin
        if (voq_model[0][b].size() > 0 && axl_op_has_line(voq_model[0][b][0].req.op)) nwr++;
      end
      if (nwr >= 2) n_multi++;
    end
    for (int b = 0; b < NB; b++) begin
      if (bank_req_valid[b] === 1'b1) begin
        int g;
        g = int'(bank_req[b].port);
        if (g >= NP || voq_model[g][b].size() == 0 || voq_model[g][b][0].sent >= cyc) begin
          fail($sformatf("bank %0d got a command of port %0d that has none", b, g));
        end else begin
          item_t it;
          axl_req_t want_req;
          it = voq_model[g][b].pop_front();
          granted[b] = g;
          if (axl_op_has_line(it.req.op)) begin
            n_owner_checks++;
            if (NB > 1 && owner_m[g] != b) begin
              fail($sformatf(
                   "bank %0d granted a write of port %0d whose owner is bank %0d", b, g, owner_m[g]
                   ));
            end
          end
          // Interfaces: wslot is not passed on; land names the slot for a line, else zero
          want_req = it.req;
          want_req.wslot = '0;
          want_req.land  = axl_op_has_line(it.req.op) ? bank_req[b].land : '0;
          if (bank_req[b] !== want_req) fail($sformatf("bank %0d: command differs", b));
          if (axl_op_has_line(it.req.op)) begin
            exp_t r;
            exp_t l;
            int   ls;
            ls = int'(bank_req[b].land);
            if (land_held[b][ls]) fail($sformatf("bank %0d: landing slot %0d in use", b, ls));
            land_held[b][ls]  = 1;
            land_until[b][ls] = cyc + Lag + longint'($urandom_range(hold_min, hold_max));
            r.due  = cyc + 1;
            r.port = g;
            r.slot = int'(it.req.wslot);
            exp_rd[g].push_back(r);
            l.due  = cyc + Lag;
            l.port = g;
            l.slot = ls;
            l.line = wlb_line[g][it.req.wslot];
            exp_line[b].push_back(l);
          end
        end
      end
      if (bank_occ[b] + ((bank_req_valid[b] === 1'b1) ? 1 : 0) > IqDepth) begin
        fail($sformatf("bank %0d input queue overflow", b));
      end
    end

    owner_model(granted);

    for (int b = 0; b < NB; b++) begin
      pop[b] = (bank_occ[b] > 0) && ($urandom_range(1, 100) <= pop_pct[b]);
      bank_occ[b] += ((bank_req_valid[b] === 1'b1) ? 1 : 0) - (pop[b] ? 1 : 0);
    end
    bank_pop_prev = pop;
    for (int p = 0; p < NP; p++) if (send[p]) voq_model[p][send_bank[p]].push_back(sent_item[p]);
  endtask

  // Head waits and buffer read port owners at the end of a cycle, from this cycle's heads
  // (entries sent before it, popped this cycle or not) and taken grants.
  function automatic void owner_model(int granted[NB]);
    bit head[NP][NB];
    bit wr[NP][NB];
    bit old[NP][NB];
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        // the head of this cycle: popped now (granted) or still first
        head[p][b] = (granted[b] == p)
                     || (voq_model[p][b].size() > 0 && voq_model[p][b][0].sent < cyc);
        wr[p][b]   = 0;
        old[p][b]  = age_m[p][b] > int'(cfg.aging_limit);
      end
    end
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (granted[b] == p) wr[p][b] = 0;
        else if (head[p][b]) wr[p][b] = axl_op_has_line(voq_model[p][b][0].req.op);
      end
    end
    // passing of aged write heads at their owner bank
    for (int b = 0; b < NB; b++) begin
      if (granted[b] >= 0) begin
        for (int p = 0; p < NP; p++) begin
          if (p != granted[b] && wr[p][b] && old[p][b] && (NB == 1 || owner_m[p] == b)) begin
            passed_m[p][b]++;
            if (check_pass && passed_m[p][b] > NP - 1) begin
              fail(
                $sformatf(
                "bank %0d: aged write head of port %0d passed by %0d grants", b, p, passed_m[p][b]
                ));
            end
          end
        end
      end
    end
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (wr[p][b] && old[p][b] && masked_m[p][b] && age_m[p][b] == int'(cfg.aging_limit) + 1)
          n_aged_masked++;
        if (wr[p][b] && NB > 1 && owner_m[p] != b) masked_m[p][b] = 1;
        if (!head[p][b] || granted[b] == p) begin
          age_m[p][b]    = 0;
          passed_m[p][b] = 0;
          masked_m[p][b] = 0;
        end else begin
          age_m[p][b]++;
        end
      end
    end
    // next owner: stay with an aged write head; else the next bank after the owner with an
    // aged write head; else with a waiting one; else stay
    if (NB > 1) begin
      for (int p = 0; p < NP; p++) begin
        bit any_aged;
        any_aged = 0;
        for (int b = 0; b < NB; b++) if (wr[p][b] && old[p][b]) any_aged = 1;
        if (!(wr[p][owner_m[p]] && old[p][owner_m[p]])) begin
          for (int k = 1; k <= NB; k++) begin
            int c;
            c = (owner_m[p] + k) % NB;
            if (wr[p][c] && (old[p][c] || !any_aged)) begin
              owner_m[p] = c;
              break;
            end
          end
        end
      end
    end
  endfunction

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) step();
  endtask

  function automatic void phase_reset();
    for (int p = 0; p < NP; p++) begin
      send_pct[p] = 0;
      bank_lo[p]  = 0;
      bank_hi[p]  = NB - 1;
    end
    for (int b = 0; b < NB; b++) pop_pct[b] = 100;
    for (int p = 0; p < NP; p++) qos_of[p] = 0;
    for (int p = 0; p < NP; p++) wr_pct_of[p] = -1;
    check_pass  = 0;
    wr_pct      = 100;
    hold_min    = 0;
    hold_max    = 0;
    phase_lines = 0;
  endfunction

  function automatic bit all_done();
    for (int p = 0; p < NP; p++) begin
      if (exp_rd[p].size() != 0) return 0;
      for (int b = 0; b < NB; b++) if (voq_model[p][b].size() != 0) return 0;
    end
    for (int b = 0; b < NB; b++) begin
      if (exp_line[b].size() != 0 || bank_occ[b] != 0) return 0;
      for (int s = 0; s < Land; s++) if (land_held[b][s]) return 0;
    end
    return 1;
  endfunction

  task automatic drain();
    int n;
    phase_reset();
    n = 0;
    while (!all_done() && n < 2000) begin
      step();
      n++;
    end
    run(4);
    if (!all_done()) fail("commands or lines left after drain");
  endtask

  // One port writes to banks lo..hi only, the others idle: the share of the buffer read port.
  task automatic one_port_phase(int hi, int cycles, real min_rate);
    real rate;
    phase_reset();
    send_pct[0] = 100;
    bank_hi[0]  = hi;
    run(20);
    phase_lines = 0;
    run(cycles);
    rate = real'(phase_lines) / real'(cycles);
    $display("one port to %0d banks: %0.3f lines per cycle", hi + 1, rate);
    if (rate < min_rate)
      fail($sformatf(
           "one port to %0d banks: %0.3f lines per cycle, below %0.2f", hi + 1, rate, min_rate));
    drain();
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED tb_axl_req_xbar_wdata (%s): watchdog after %0d cycles", Preset,
             WatchdogCycles);
    $finish;
  end

  initial begin
    cfg = '0;
    for (int p = 0; p < AXL_MAX_PORTS; p++) cfg.qos_weight[p] = AXL_QOS_WEIGHT_RST;
    cfg.aging_limit = AXL_AGING_RST;
    port_req_valid  = '0;
    port_req_bank   = '0;
    port_req        = '0;
    wlb_rdata       = '0;
    bank_req_credit = '0;
    land_free       = '0;
    land_free_idx   = '0;
    model_reset();
    phase_reset();
    repeat (5) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // Phase 1 and 2: one port's writes for two and four banks at once.
    if (NB >= 2) one_port_phase(1, 400, 0.5);
    if (NB >= 4) one_port_phase(3, 400, 0.5);
    if (NB >= 2 && n_multi == 0) fail("no cycle had writes of one port for two banks");

    // Phase 3: every port to random banks, mixed reads and writes.
    phase_reset();
    for (int p = 0; p < NP; p++) send_pct[p] = 80;
    wr_pct = 60;
    run(2000);
    drain();

    // Phase 4: landing slots held long and slow input queues (bank back-pressure).
    phase_reset();
    for (int p = 0; p < NP; p++) send_pct[p] = 90;
    for (int b = 0; b < NB; b++) pop_pct[b] = 40;
    hold_min = 5;
    hold_max = 60;
    run(3000);
    drain();

    // Phase 5: write aging. Port 0 at QoS 0 writes to banks 0 and 1 (its buffer read port
    // wanted by both); the other ports keep a slow bank 0 busy at higher QoS. The limit is
    // changed while the queues are empty (the crossbar registers it).
    if (NB >= 2) begin
      foreach (AgingLimits[i]) begin
        cfg.aging_limit = AgingLimits[i];
        phase_reset();
        send_pct[0]  = 60;
        bank_hi[0]   = 1;
        wr_pct_of[0] = 100;
        for (int p = 1; p < NP; p++) begin
          send_pct[p] = 90;
          bank_hi[p]  = 0;
          qos_of[p]   = 15 - p;
        end
        wr_pct     = 50;
        pop_pct[0] = 50;
        check_pass = 1;
        run(3000);
        drain();
      end
      cfg.aging_limit = AXL_AGING_RST;
      run(2);
      $display("write aging: %0d aged write heads after waits masked by the owner", n_aged_masked);
      if (n_aged_masked == 0) fail("write aging: no write head aged after a masked wait");
    end

    // Phase 6: reset under traffic, then traffic again.
    phase_reset();
    for (int p = 0; p < NP; p++) send_pct[p] = 90;
    wr_pct   = 70;
    hold_max = 10;
    run(500);
    @(posedge clk);
    #0.1 rst_n = 1'b0;
    port_req_valid = '0;
    land_free = '0;
    bank_req_credit = '0;
    repeat (3) @(posedge clk);
    model_reset();
    #0.3 rst_n = 1'b1;
    run(1500);
    drain();

    if (n_lines == 0) fail("no line was moved");
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_req_xbar_wdata (%s): %0d writes sent, %0d lines moved, %s",
               Preset, n_wr_sent, n_lines, $sformatf("%0d write grants at their owner",
                                                     n_owner_checks));
    end else begin
      $display("TEST FAILED tb_axl_req_xbar_wdata (%s): %0d errors", Preset, errors);
    end
    $finish;
  end

endmodule
