// -----------------------------------------------------------------------------------------------
// tb_axl_bw_xbar -- unit test of the regulation priority in the request crossbar's arbiters.
// Function : axl_req_xbar with port models (credits per bank) sending reads, bank models with
//            an input queue of AXL_BANK_IQ_DEPTH entries popped at a set rate (a bank short of
//            MSHRs), and a regulation state and bank stops driven by the test. An independent
//            model of the queues and of the rule (Bandwidth regulation chapter, Priority;
//            Crossbars chapter) checks every cycle: each queue offers its oldest entry not of a
//            partition its bank stopped in the previous cycle and whose line differs from every
//            older entry; an offer of a partition stopped in this cycle never competes; while a
//            boosted offer competes only boosted ones do; an aged offer (cycles competing without
//            a grant) wins first (longest waiting, ties by lowest port), else one of the highest
//            key {not demoted, AxQOS}; every request arrives once, with its payload, in the order
//            of the passing rule; a bank gets a request exactly when an offer competes and it has
//            room. The phases are listed before the stimulus below.
// Latency  : a request competes the cycle after it is sent; a bank credit returns the cycle
//            after its pop; the aging limit register is used a cycle after it is written.
// Handshake: one TEST PASSED / TEST FAILED line; a cycle watchdog fails on a hang. Gateway,
//            Controller (+define+AXL_CONTROLLER) or Midpoint (+define+AXL_MIDPOINT).
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps

module tb_axl_bw_xbar;
  import axl_pkg::*;
  import axl_bw_pkg::*;

`ifdef AXL_CONTROLLER
  parameter string Preset = "controller";
`elsif AXL_MIDPOINT
  parameter string Preset = "midpoint";
`else
  parameter string Preset = "gateway";
`endif

  localparam axl_cfg_t Cfg = axl_preset(Preset);
  localparam int NP = axl_num_reqs(Cfg);
  localparam int NB = Cfg.num_banks;
  localparam int VoqDepth = AXL_VOQ_DEPTH;
  localparam int IqDepth = AXL_BANK_IQ_DEPTH;
  localparam int AgeSat = (1 << (AXL_AGING_W + 1)) - 1;  // the arbiter's age counter saturates
  localparam int Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.0 clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  axl_reg_cfg_t                               cfg;
  logic          [NP-1:0]                     port_req_valid;
  logic          [NP-1:0][AXL_BANK_IDX_W-1:0] port_req_bank;
  axl_req_t      [NP-1:0]                     port_req;
  logic          [NP-1:0][NB-1:0]             port_req_credit;
  logic          [NB-1:0]                     bank_req_valid;
  axl_req_t      [NB-1:0]                     bank_req;
  logic          [NB-1:0]                     bank_req_credit;
  logic          [NB-1:0]                     bank_wdata_valid;
  logic          [NB-1:0][AXL_MAX_PARTS-1:0]  bank_stop;
  axl_bw_state_t                              bw_state;
  // the state and stops of the next cycle, applied at its start like every other input
  axl_bw_state_t                              bw_next;
  logic          [NB-1:0][AXL_MAX_PARTS-1:0]  stop_next;

  axl_req_xbar #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .cfg_i               (cfg),
    .port_req_valid_i    (port_req_valid),
    .port_req_bank_i     (port_req_bank),
    .port_req_i          (port_req),
    .port_req_credit_o   (port_req_credit),
    .port_wlb_rd_valid_o (),
    .port_wlb_rd_slot_o  (),
    .port_wlb_rdata_i    ('0),
    .bank_req_valid_o    (bank_req_valid),
    .bank_req_o          (bank_req),
    .bank_req_credit_i   (bank_req_credit),
    .bank_wdata_valid_o  (bank_wdata_valid),
    .bank_wdata_land_o   (),
    .bank_wdata_o        (),
    .bank_land_free_i    ('0),
    .bank_land_free_idx_i('0),
    .bank_bw_stop_i      (bank_stop),
    .bw_state_i          (bw_state)
  );

  // ---------------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    axl_req_t req;
    longint   sent;
  } item_t;

  item_t  q_model[NP][NB][$];  // requests sent and not yet granted, oldest first
  int     offer[NP][NB];       // index in q_model of the entry the queue offers, -1: none
  logic   [NB-1:0][AXL_MAX_PARTS-1:0] stop_prev;  // the stops of the previous cycle
  int     age[NP][NB];         // cycles the head competed without a grant (the arbiter's age)
  longint head_at[NP][NB];     // first cycle the current head was present
  int     port_crd[NP][NB];    // credits the port model holds
  int     xbar_crd[NB];        // input queue credits the crossbar holds (start of the cycle)
  int     iq_occ[NB];          // entries in the bank model's input queue
  logic   [NB-1:0] pop_prev;   // pops of the previous cycle: this cycle's credit pulses
  int     aging_used;          // aging limit the crossbar uses this cycle
  int     aging_next;

  longint cyc = 0;
  int     errors = 0;
  int     n_sent = 0;
  int     n_recv = 0;
  int     n_aged_demoted = 0;  // grants to an aged demoted head while a normal head competed
  int     n_pass = 0;          // grants of an entry that passed an older one
  int     n_pass_other = 0;    // ... of another partition than a stopped older entry
  int     n_line_block = 0;    // cycles an entry of a partition not stopped was kept back by
                               // an older entry of its line

  // Phase knobs and measurements
  int     send_pct[NP];
  int     part_of[NP];
  int     qos_of[NP];
  bit     qos_rand;
  int     part_mix[NP];        // above 0: each request's partition random below this count
  int     la_range;            // above 0: line addresses drawn from this many lines
  bit     bank_rand;
  int     pop_every[NB];       // the bank pops its input queue once every pop_every cycles
  int     grants[NP];
  int     max_wait[NP];        // cycles from a head's first presence to its grant, largest

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cyc, msg);
  endfunction

  function automatic int part_at(int p, int b);
    return int'(q_model[p][b][offer[p][b]].req.part);
  endfunction

  // The entry a queue offers (Crossbars chapter, passing): the oldest present entry that is
  // not of a partition its bank stopped in the previous cycle and whose line differs from
  // every older entry (all of which it passes). Counts the entries of partitions not stopped
  // that an older entry of their line keeps back.
  function automatic int offer_of(int p, int b);
    for (int i = 0; i < q_model[p][b].size(); i++) begin
      bit line_hit;
      if (q_model[p][b][i].sent >= cyc) break;
      line_hit = 0;
      for (int j = 0; j < i; j++) begin
        if (q_model[p][b][j].req.la == q_model[p][b][i].req.la) line_hit = 1;
      end
      if (stop_prev[b][q_model[p][b][i].req.part]) continue;
      if (line_hit) begin
        n_line_block++;
        continue;
      end
      return i;
    end
    return -1;
  endfunction

  // The heads that compete in bank b this cycle: offered, partition not stopped by the bank in
  // this cycle, and boosted while any boosted head competes.
  function automatic void competing(int b, output bit c[NP]);
    bit any_boost;
    bit cand[NP];
    any_boost = 0;
    for (int p = 0; p < NP; p++) begin
      cand[p] = (offer[p][b] >= 0) && !bank_stop[b][part_at(p, b)];
      if (cand[p] && bw_state.boost[part_at(p, b)]) any_boost = 1;
    end
    for (int p = 0; p < NP; p++) begin
      c[p] = cand[p] && (!any_boost || bw_state.boost[part_at(p, b)]);
    end
  endfunction

  function automatic int key_of(int p, int b);
    int k;
    k = int'(q_model[p][b][offer[p][b]].req.qos);
    if (!bw_state.demote[part_at(p, b)]) k += 1 << AXL_QOS_W;
    return k;
  endfunction

  function automatic axl_req_t mk_req(int p);
    axl_req_t r;
    r       = $bits(axl_req_t)'({$urandom, $urandom, $urandom, $urandom});
    r.op    = AXL_OP_READ;  // writes also wait for landing slots (the crossbar's own test)
    r.part  = AXL_PART_W'(part_of[p]);
    if (part_mix[p] > 0) r.part = AXL_PART_W'($urandom_range(part_mix[p] - 1, 0));
    if (la_range > 0) r.la = AXL_LA_W'($urandom_range(la_range - 1, 0));
    r.qos   = qos_rand ? AXL_QOS_W'($urandom) : AXL_QOS_W'(qos_of[p]);
    r.wslot = '0;
    r.land  = '0;
    r.port  = '0;
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle: drive the inputs of cycle cyc, then check its outputs and advance the model.
  // ---------------------------------------------------------------------------------------------
  task automatic step();
    bit    send[NP];
    int    sbank[NP];
    item_t sitem[NP];
    bit    pop[NB];

    @(posedge clk);
    #0.2;
    cyc++;
    aging_used = int'(cfg.aging_limit);
    cfg.aging_limit = AXL_AGING_W'(aging_next);
    bank_req_credit = pop_prev;
    bw_state = bw_next;
    stop_prev = bank_stop;
    bank_stop = stop_next;
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) offer[p][b] = offer_of(p, b);
    end

    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (port_req_credit[p][b] === 1'b1) begin
          port_crd[p][b]++;
          if (port_crd[p][b] > VoqDepth) fail($sformatf("port %0d bank %0d credit overflow", p, b));
        end else if (port_req_credit[p][b] !== 1'b0) begin
          fail("credit return unknown");
        end
      end
    end
    for (int p = 0; p < NP; p++) begin
      int b;
      b = bank_rand ? $urandom_range(NB - 1, 0) : 0;
      send[p] = (port_crd[p][b] > 0) && ($urandom_range(99, 0) < send_pct[p]);
      sbank[p] = b;
      port_req_valid[p] = send[p];
      port_req_bank[p] = AXL_BANK_IDX_W'(b);
      port_req[p] = mk_req(p);
      if (send[p]) begin
        port_crd[p][b]--;
        sitem[p].req = port_req[p];
        sitem[p].sent = cyc;
      end
    end

    #0.5;

    for (int b = 0; b < NB; b++) begin
      bit c[NP];
      bit any_c;
      int aged_old;
      int best_key;
      bit can_issue;
      competing(b, c);
      any_c = 0;
      aged_old = -1;
      best_key = -1;
      for (int p = 0; p < NP; p++) begin
        if (!c[p]) continue;
        any_c = 1;
        if (age[p][b] > aging_used && (aged_old < 0 || age[p][b] > age[aged_old][b])) aged_old = p;
        if (key_of(p, b) > best_key) best_key = key_of(p, b);
      end
      can_issue = (xbar_crd[b] + int'(bank_req_credit[b])) > 0;
      if (bank_req_valid[b] !== (any_c && can_issue)) begin
        fail($sformatf(
             "bank %0d: valid %b, model %b (a head competes %0d, credit %0d)",
             b,
             bank_req_valid[b],
             any_c && can_issue,
             any_c,
             can_issue
             ));
      end
      if (bank_wdata_valid[b] !== 1'b0) fail($sformatf("bank %0d: write data for reads", b));
      if (bank_req_valid[b] === 1'b1) begin
        int g;
        g = int'(bank_req[b].port);
        if (g >= NP || offer[g][b] < 0) begin
          fail($sformatf("bank %0d: a request of port %0d, which offers none", b, g));
        end else begin
          axl_req_t exp;
          bit       normal_c;
          int       gpart;
          int       gkey;
          gpart = part_at(g, b);
          gkey = key_of(g, b);
          exp = q_model[g][b][offer[g][b]].req;
          exp.port = AXL_PORT_IDX_W'(g);
          if (bank_req[b] !== exp) fail($sformatf("bank %0d port %0d: payload differs", b, g));
          if (!c[g]) begin
            fail($sformatf(
                 "bank %0d: port %0d granted, its head does not compete (partition %0d, stop %0b)",
                 b,
                 g,
                 gpart,
                 bank_stop[b][gpart]
                 ));
          end else if (aged_old >= 0) begin
            if (g != aged_old) begin
              fail($sformatf(
                   "bank %0d: port %0d granted, port %0d is aged (%0d > %0d)",
                   b,
                   g,
                   aged_old,
                   age[aged_old][b],
                   aging_used
                   ));
            end
          end else if (gkey != best_key) begin
            fail($sformatf(
                 "bank %0d: port %0d key 0x%0h granted, a head has key 0x%0h", b, g, gkey, best_key
                 ));
          end
          normal_c = 0;
          for (int p = 0; p < NP; p++) begin
            if (c[p] && !bw_state.demote[part_at(p, b)]) normal_c = 1;
          end
          if (bw_state.demote[part_at(g, b)] && normal_c) n_aged_demoted++;
          grants[g]++;
          if (cyc - head_at[g][b] > longint'(max_wait[g])) max_wait[g] = int'(cyc - head_at[g][b]);
          if (offer[g][b] > 0) begin
            n_pass++;
            for (int j = 0; j < offer[g][b]; j++) begin
              if (q_model[g][b][j].req.part != exp.part && stop_prev[b][q_model[g][b][j].req.part])
                n_pass_other++;
            end
          end
          q_model[g][b].delete(offer[g][b]);
          head_at[g][b] = -1;
          n_recv++;
        end
      end
      // the arbiter's age: cycles competing without a taken grant (saturating)
      for (int p = 0; p < NP; p++) begin
        if (!c[p] || (bank_req_valid[b] === 1'b1 && int'(bank_req[b].port) == p)) begin
          age[p][b] = 0;
        end else if (age[p][b] < AgeSat) begin
          age[p][b]++;
        end
      end
      xbar_crd[b] += int'(bank_req_credit[b]) - int'(bank_req_valid[b] === 1'b1);
    end

    // bank models: pop at their rate from what was queued at the start of the cycle
    for (int b = 0; b < NB; b++) begin
      pop[b] = (iq_occ[b] > 0) && ((cyc % longint'(pop_every[b])) == 0);
      pop_prev[b] = pop[b];
      iq_occ[b] += int'(bank_req_valid[b] === 1'b1) - int'(pop[b]);
      if (iq_occ[b] > IqDepth) fail($sformatf("bank %0d input queue overflow", b));
    end
    for (int p = 0; p < NP; p++) begin
      if (send[p]) begin
        q_model[p][sbank[p]].push_back(sitem[p]);
        n_sent++;
      end
    end
    // a new head (after a grant, or pushed into an empty queue) is present from the next cycle
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (q_model[p][b].size() > 0 && head_at[p][b] < 0) head_at[p][b] = cyc + 1;
      end
    end
  endtask

  task automatic run(int n);
    for (int i = 0; i < n; i++) step();
  endtask

  function automatic void phase(string name);
    $display("phase: %s", name);
    for (int p = 0; p < NP; p++) begin
      send_pct[p] = 0;
      part_of[p]  = 0;
      qos_of[p]   = 0;
      part_mix[p] = 0;
      grants[p]   = 0;
      max_wait[p] = 0;
    end
    for (int b = 0; b < NB; b++) pop_every[b] = 1;
    qos_rand = 0;
    bank_rand = 0;
    la_range = 0;
    n_aged_demoted = 0;
    n_pass = 0;
    n_pass_other = 0;
    n_line_block = 0;
    bw_next = axl_bw_state_off(Cfg.num_mshr);
    stop_next = '0;
  endfunction

  function automatic bit idle();
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (q_model[p][b].size() != 0) return 0;
      end
    end
    for (int b = 0; b < NB; b++) if (iq_occ[b] != 0) return 0;
    return 1;
  endfunction

  task automatic drain();
    int n;
    phase("drain");
    n = 0;
    while (!idle() && n < 2000) begin
      step();
      n++;
    end
    run(4);
    if (!idle()) fail("requests left after the drain");
    for (int b = 0; b < NB; b++) begin
      if (xbar_crd[b] != IqDepth)
        fail($sformatf("bank %0d: %0d credits after the drain", b, xbar_crd[b]));
    end
  endtask

  // Demoted port dp (partition 1, QoS 15) beside normal ports (partition 0, QoS 0), all
  // saturating bank 0, which pops once every pop cycles.
  task automatic soft_phase(int dp, int limit, int pop, int cycles);
    int n_normal;
    int normal_min;
    int bound;
    phase($sformatf("demoted port %0d, aging limit %0d, pops every %0d cycles", dp, limit, pop));
    aging_next = limit;
    run(2);
    for (int p = 0; p < NP; p++) begin
      send_pct[p] = 100;
      part_of[p]  = (p == dp) ? 1 : 0;
      qos_of[p]   = (p == dp) ? 15 : 0;
    end
    pop_every[0] = pop;
    bw_next.demote[1] = 1'b1;
    run(cycles);
    normal_min = -1;
    for (int p = 0; p < NP; p++) begin
      if (p != dp && (normal_min < 0 || grants[p] < normal_min)) normal_min = grants[p];
    end
    n_normal = NP - 1;
    // aged after limit + 1 cycles competing; granted at the bank's next take; an aged port
    // that has waited longer may go first once per pop interval
    bound = limit + 2 + (NP + 1) * pop;
    $display("  demoted port %0d: %0d grants, longest wait %0d cycles (bound %0d); %0d normal %s",
             dp, grants[dp], max_wait[dp], bound, n_normal, "ports");
    $display(
      "  fewest grants of a normal port %0d; demoted grants while a normal head competed %0d",
      normal_min, n_aged_demoted);
    if (grants[dp] == 0) fail("the demoted port got no grant: the soft limit masks");
    if (max_wait[dp] > bound) begin
      fail($sformatf("a demoted head waited %0d cycles, bound %0d", max_wait[dp], bound));
    end
    if (n_normal > 0 && grants[dp] >= normal_min) begin
      fail($sformatf(
           "the demoted port got %0d grants, a normal port %0d: no loss of priority",
           grants[dp],
           normal_min
           ));
    end
    if (n_normal > 0 && n_aged_demoted == 0) fail("no demoted head won by aging");
    drain();
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED tb_axl_bw_xbar (%s): watchdog after %0d cycles", Preset, Watchdog);
    $finish;
  end

  initial begin
    cfg = '0;
    for (int p = 0; p < AXL_MAX_PORTS; p++) cfg.qos_weight[p] = AXL_QOS_WEIGHT_RST;
    cfg.aging_limit = AXL_AGING_RST;
    aging_next = int'(AXL_AGING_RST);
    aging_used = aging_next;
    port_req_valid = '0;
    port_req_bank = '0;
    port_req = '0;
    bank_req_credit = '0;
    pop_prev = '0;
    bw_state = axl_bw_state_off(Cfg.num_mshr);
    bank_stop = '0;
    stop_prev = '0;
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NB; b++) begin
        port_crd[p][b] = VoqDepth;
        age[p][b] = 0;
        head_at[p][b] = -1;
      end
    end
    for (int b = 0; b < NB; b++) begin
      xbar_crd[b] = IqDepth;
      iq_occ[b] = 0;
    end
    // Phases: regulation off; a demoted port of the highest QoS beside saturating normal
    // ports (served within the aging limit plus the bank's pop interval, fewer grants than a
    // normal port, more than none), the same with the aging limit at 255; a boosted port
    // (strict); a stopped partition; ports mixing partitions on four lines with stops switched
    // on and off (stopped entries passed by other partitions, entries kept back by an older
    // entry of their line: both must occur); random state, partitions, lines, QoS, aging limits
    // and pop rates on every bank; drain.
    phase("reset");
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // regulation off: aging, then QoS, on random banks
    phase("regulation off, random QoS and banks");
    for (int p = 0; p < NP; p++) send_pct[p] = 60;
    qos_rand = 1;
    bank_rand = 1;
    for (int b = 0; b < NB; b++) pop_every[b] = 2 + b;
    run(3000);
    drain();

    // a soft limit: lower priority, never masked
    soft_phase(NP - 1, int'(AXL_AGING_RST), 8, 6000);
    soft_phase(0, 20, 4, 4000);
    soft_phase(NP - 1, 255, 8, 10000);

    // a boosted port has strict priority while it competes
    phase("boosted port 0, normal and demoted ports");
    for (int p = 0; p < NP; p++) begin
      send_pct[p] = (p == 0) ? 20 : 100;  // the boosted port below the bank's rate
      part_of[p] = (p == 0) ? 2 : p % 2;
    end
    bw_next.boost[2] = 1'b1;
    bw_next.demote[1] = 1'b1;
    pop_every[0] = 3;
    run(4000);
    begin
      int others;
      others = 0;
      for (int p = 1; p < NP; p++) others += grants[p];
      $display("  boosted port: %0d grants; the other ports: %0d", grants[0], others);
      if (others == 0) fail("no grant to the other ports in the boosted port's gaps");
    end
    if (grants[0] == 0) fail("the boosted port got no grant");
    drain();

    // a stopped partition competes nowhere; the others are served
    phase("partition 1 stopped in bank 0");
    for (int p = 0; p < NP; p++) begin
      send_pct[p] = 100;
      part_of[p] = (p == 0) ? 1 : 0;
    end
    pop_every[0] = 2;
    stop_next[0][1] = 1'b1;
    run(2000);
    if (grants[0] != 0) fail("a head of a stopped partition was granted");
    if (NP > 1 && grants[1] == 0) fail("the other partitions were not served beside a stop");
    stop_next = '0;
    drain();

    // ports that mix partitions: a stopped entry is passed by entries of other partitions, never
    // by one of its line; without a stop the order is kept (the model checks each grant)
    phase("mixed partitions on every port, partition 1 stopped at times, four lines");
    for (int p = 0; p < NP; p++) begin
      send_pct[p] = 80;
      part_mix[p] = 2;
    end
    la_range = 4;
    bank_rand = 1;
    for (int b = 0; b < NB; b++) pop_every[b] = 2;
    for (int k = 0; k < 30; k++) begin
      for (int b = 0; b < NB; b++) stop_next[b][1] = ($urandom_range(2, 0) != 0);
      run($urandom_range(120, 20));
    end
    stop_next = '0;
    $display("  %0d grants passed an older entry; %0d stopped entries of another %s were passed",
             n_pass, n_pass_other, "partition");
    $display("  %0d entry-cycles kept back by an older entry of their line", n_line_block);
    if (n_pass_other == 0) fail("no entry passed a stopped entry of another partition");
    if (n_line_block == 0) fail("no entry was kept back by an older stopped entry of its line");
    drain();

    // random regulation state, stops, QoS, aging limits and rates
    phase("random");
    for (int p = 0; p < NP; p++) begin
      send_pct[p] = 70;
      part_of[p] = $urandom_range(AXL_MAX_PARTS - 1, 0);
    end
    qos_rand = 1;
    bank_rand = 1;
    for (int k = 0; k < 40; k++) begin
      la_range = (k % 2 == 0) ? 0 : 6;
      for (int p = 0; p < NP; p++) part_mix[p] = (k % 3 == 0) ? 0 : 3;
      for (int b = 0; b < NB; b++) pop_every[b] = $urandom_range(6, 1);
      aging_next = $urandom_range(255, 0);
      for (int i = 0; i < AXL_MAX_PARTS; i++) begin
        bw_next.demote[i] = ($urandom_range(2, 0) == 0);
        bw_next.boost[i]  = !bw_next.demote[i] && ($urandom_range(5, 0) == 0);
      end
      for (int b = 0; b < NB; b++) stop_next[b] = AXL_MAX_PARTS'($urandom & $urandom);
      for (int p = 0; p < NP; p++) if ($urandom_range(3, 0) == 0) part_of[p] = $urandom_range(7, 0);
      run(400);
    end
    stop_next = '0;
    drain();

    if (n_sent != n_recv) fail($sformatf("%0d requests sent, %0d arrived", n_sent, n_recv));
    if (errors == 0) begin
      $display("TEST PASSED tb_axl_bw_xbar (%s): %0d requests", Preset, n_recv);
    end else begin
      $display("TEST FAILED tb_axl_bw_xbar (%s): %0d errors", Preset, errors);
    end
    $finish;
  end

endmodule
