// -----------------------------------------------------------------------------------------------
// axl_test_xbar_wr_aging -- a low-QoS port's writes to two banks, one of them kept busy by
//            high-QoS ports, under a small AGING_LIMIT: every write must complete in a bound.
// Function : lines of bank A (0) and bank B (1; on one bank both are 0) are made resident,
//            the prefetcher is off, AGING_LIMIT L is written (+AGING_LIMIT, default 4). For
//            WINDOW cycles every port but the highest keeps HIGH_OPEN one-line reads and
//            whole-line writes (half each) of its own lines of bank A open at AxQOS 15 - p; the
//            highest port, at AxQOS 0, keeps one whole-line write open to bank A (ID 1) and
//            LOW_B_OPEN to bank B (IDs 2 to 5), so its write line buffer read port is wanted by
//            two banks. No backpressure. Checks: data by the scoreboards (read-back and the
//            final clean); every write of the low port, AW handshake to B, within its bank's
//            bound (derived at the bound's terms below); its bank A writes completed in the
//            window at least WINDOW / (bound_A + RESEND) - 1 (one open at a time).
// Latency  : the writes are hits to resident lines; no memory traffic in the window.
// Handshake: transactions through the environment; AGING_LIMIT and CTRL through the APB agent.
// -----------------------------------------------------------------------------------------------
class axl_test_xbar_wr_aging extends axl_test_base;
  localparam bit [11:0] R_CTRL = 12'h018;  // CTRL.PF_ENABLE in bit 0
  localparam bit [11:0] R_AGING_LIMIT = 12'h02C;
  localparam int unsigned WINDOW = 3000;  // cycles of contention measured
  localparam int unsigned N_LINES = 16;  // lines of each role, one a set
  localparam int unsigned HIGH_OPEN = 16;  // transactions open on each high-QoS port
  localparam int unsigned HIGH_WR_PCT = 50;  // share of writes among them
  localparam int unsigned LOW_B_OPEN = 4;  // low port writes open to bank B
  localparam int unsigned ID_A = 1;  // ID of the low port's bank A writes
  localparam int unsigned ID_B = 2;  // first of the four IDs of its bank B writes
  localparam int unsigned LINE_TAG = 32'h2B0;
  localparam int unsigned BANK_A = 0;
  localparam int unsigned BANK_B = (DV_CFG.num_banks > 1) ? 1 : 0;
  localparam int unsigned LOW_PORT = NP - 1;
  // Terms of the bound:
  // The bound, from the Registers chapter (AGING_LIMIT), the Crossbars chapter (Request
  // crossbar: a head's wait, Read port conflicts), the Port front end chapter (Write
  // path) and the Bank pipeline chapter, with b beats a line, N ports, G = 2 cycles a
  // grant at the busy bank (a line read takes two cycles of its response link), 1 at
  // bank B (writes of one port only), n = 1 + LOW_B_OPEN writes open on the low port:
  //   unloaded write T0 = b + 13: first W beat one cycle after AW, b beats, line queue
  //     push and issue 2, crossbar 1, S0 to S4 5, response crossbar 1, B valid two
  //     cycles after the completion 2, handshake 1;
  //   the port's other writes ahead on W and in the line queue: (n - 1) (b + 1);
  //   head wait H_X = (L + 1) + 1 + V_X + N_X G_X: aged after L + 1 cycles of waiting
  //     (counted also while the owner register is at the other bank), the owner
  //     register moves to the aged head's bank the next cycle, after the port's other
  //     bank's aged head, if the owner stays there for it (V_A = G at the idle bank B,
  //     V_B = N G at the busy bank A, 0 on one bank), then one grant of each other
  //     aged port and its own (N_A = N, N_B = 1; N on one bank);
  //   the port's older writes in the same queue q_X (A 0, B LOW_B_OPEN - 1; n - 1 on
  //     one bank), each a head wait: (q_X + 1) H_X;
  //   the bank input queue entry ahead of it after the grant: (2 - 1) G_X.
  //   bound_X = T0 + (n - 1)(b + 1) + (q_X + 1) H_X + G_X.
  localparam int unsigned GRANT_BUSY = 2;  // cycles a grant at the busy bank
  localparam int unsigned GRANT_IDLE = 1;  // cycles a grant at bank B
  localparam int unsigned BANK_IQ = 2;  // bank demand input queue entries
  localparam int unsigned UNLOADED_EXTRA = 13;  // unloaded write beside its b beats
  localparam int unsigned RESEND = 4;  // cycles from a write's B to the next one's AW

  int unsigned limit = 4;
  int unsigned bound_a;
  int unsigned bound_b;
  bit          stop;
  // Line roles: 2p reads and 2p + 1 writes of high port p; 2 LOW_PORT bank A and
  // 2 LOW_PORT + 1 bank B writes of the low port. Role r uses sets r N_LINES to r N_LINES + 15.
  bit [33:0]   lines[2 * NP][N_LINES];
  axl_axi_txn  sent_a[$];  // low port writes to bank A
  axl_axi_txn  sent_b[$];  // low port writes to bank B

  function new(axl_env e);
    super.new("xbar_wr_aging", e);
    max_cycles = 100000;
  endfunction

  function bit [3:0] qos_of(int p);
    return (p == int'(LOW_PORT)) ? 4'd0 : 4'(15 - p);
  endfunction

  function int unsigned bank_of_role(int r);
    if (r == 2 * int'(LOW_PORT) + 1) return BANK_B;
    return BANK_A;
  endfunction

  function int unsigned open_of(ref axl_axi_txn q[$]);
    int unsigned n;
    n = 0;
    foreach (q[i]) if (!q[i].closed) n++;
    return n;
  endfunction

  // High port p: reads of its read lines and whole-line writes of its write lines on bank A
  task high(int p);
    axl_axi_txn  t;
    int unsigned k;
    bit          wr;
    k = 0;
    while (!stop) begin
      wr = ($urandom_range(99, 0) < HIGH_WR_PCT);
      t = mk_line(wr, p, int'(k % 8), {lines[2 * p + int'(wr)][$urandom_range(N_LINES - 1, 0)],
                                       6'd0});
      t.qos = qos_of(p);
      while (!stop && env.sb[p].outstanding() >= HIGH_OPEN) @(posedge env.s_vif[0].clk);
      if (stop) break;
      env.send(t);
      k++;
    end
  endtask

  // Low port: one write open to bank A, or LOW_B_OPEN to bank B
  task low(bit to_b);
    axl_axi_txn  t;
    int unsigned k;
    int          r;
    k = 0;
    r = 2 * int'(LOW_PORT) + int'(to_b);
    while (!stop) begin
      t = mk_line(1'b1, LOW_PORT, to_b ? int'(ID_B + k % 4) : int'(ID_A),
                  {lines[r][$urandom_range(N_LINES - 1, 0)], 6'd0});
      t.qos = qos_of(LOW_PORT);
      if (to_b) begin
        while (!stop && open_of(sent_b) >= LOW_B_OPEN) @(posedge env.s_vif[0].clk);
      end else begin
        while (!stop && open_of(sent_a) >= 1) @(posedge env.s_vif[0].clk);
      end
      if (stop) break;
      env.send(t);
      if (to_b) sent_b.push_back(t);
      else sent_a.push_back(t);
      k++;
    end
  endtask

  function longint worst_of(ref axl_axi_txn q[$]);
    longint w;
    w = 0;
    foreach (q[i]) if (q[i].t_done - q[i].t_addr > w) w = q[i].t_done - q[i].t_addr;
    return w;
  endfunction

  virtual task body();
    int unsigned n;
    int unsigned beats;
    int unsigned n_low;
    int unsigned t0w;
    int unsigned head_a;
    int unsigned head_b;
    int unsigned q_a;
    int unsigned q_b;
    int unsigned min_a;
    int unsigned done_a;
    longint      t0;
    longint      t1;
    longint      worst_a;
    longint      worst_b;
    bit [31:0]   v;
    int          n_done;
    bit          one_bank;
    if ($value$plusargs("AGING_LIMIT=%d", n)) limit = n;
    set_backpressure(100, 100, 0);
    set_dram(30, 1'b0, 100);
    reg_write(R_CTRL, 32'h0);
    one_bank = (BANK_A == BANK_B);
    // Bound (header)
    beats = AXL_LINE_BYTES / PBYTES;
    n_low = 1 + LOW_B_OPEN;
    t0w = beats + UNLOADED_EXTRA + (n_low - 1) * (beats + 1);
    if (one_bank) begin
      head_a = limit + 2 + NP * GRANT_BUSY;
      head_b = head_a;
      q_a = n_low - 1;
      q_b = n_low - 1;
    end else begin
      head_a = limit + 2 + GRANT_BUSY + NP * GRANT_BUSY;
      head_b = limit + 2 + NP * GRANT_BUSY + GRANT_IDLE;
      q_a = 0;
      q_b = LOW_B_OPEN - 1;
    end
    bound_a = t0w + (q_a + 1) * head_a + (BANK_IQ - 1) * GRANT_BUSY;
    bound_b = t0w + (q_b + 1) * head_b + (BANK_IQ - 1) * (one_bank ? GRANT_BUSY : GRANT_IDLE);
    min_a = WINDOW / (bound_a + RESEND) - 1;
    // Resident lines, one a set per role
    foreach (lines[r, i]) begin
      lines[r][i] = line_at(bank_of_role(r), r * N_LINES + i, LINE_TAG);
      check(bank_of(lines[r][i]) == bank_of_role(r), $sformatf(
            "line %09h not in bank %0d", lines[r][i], bank_of_role(r)));
      env.send_throttled(mk_line(1'b1, r / 2, i % 8, {lines[r][i], 6'd0}), 8);
    end
    env.wait_idle();
    reg_write(R_AGING_LIMIT, limit);
    reg_read(R_AGING_LIMIT, v);
    check(v == limit, $sformatf("AGING_LIMIT reads %0d after writing %0d", v, limit));
    $display("xbar_wr_aging: AGING_LIMIT %0d, %0d ports, %0d open at QoS 15 down on bank %0d, %s",
             limit, NP, HIGH_OPEN, BANK_A,
             $sformatf("port %0d at QoS 0: 1 write to bank %0d, %0d to bank %0d; bounds %0d, %0d",
                       LOW_PORT, BANK_A, LOW_B_OPEN, BANK_B, bound_a, bound_b));
    // Contention window
    stop = 1'b0;
    n_done = 0;
    t0 = env.cycle();
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      if (pp == int'(LOW_PORT)) begin
        fork
          begin
            low(1'b0);
            n_done++;
          end
          begin
            low(1'b1);
            n_done++;
          end
        join_none
      end else begin
        fork
          begin
            high(pp);
            n_done++;
          end
        join_none
      end
    end
    env.wait_cycles(WINDOW);
    t1 = env.cycle();
    stop = 1'b1;
    wait (n_done == int'(NP) + 1);
    env.wait_idle();
    // Figures
    worst_a = worst_of(sent_a);
    worst_b = worst_of(sent_b);
    done_a = 0;
    foreach (sent_a[i]) if (sent_a[i].t_done < t1) done_a++;
    $display("PERF xbar_wr_aging: AGING_LIMIT %0d: port %0d worst write %0d cycles to bank %0d %s",
             limit, LOW_PORT, worst_a, BANK_A,
             $sformatf("(bound %0d, %0d sent, %0d completed in %0d cycles, at least %0d), %s",
                       bound_a, sent_a.size(), done_a, t1 - t0, min_a,
                       $sformatf("%0d cycles to bank %0d (bound %0d, %0d sent)", worst_b, BANK_B,
                                 bound_b, sent_b.size())));
    check(worst_a <= longint'(bound_a), $sformatf(
          "AGING_LIMIT %0d: a write of port %0d at QoS 0 to bank %0d took %0d cycles, bound %0d",
          limit,
          LOW_PORT,
          BANK_A,
          worst_a,
          bound_a
          ));
    check(worst_b <= longint'(bound_b), $sformatf(
          "AGING_LIMIT %0d: a write of port %0d at QoS 0 to bank %0d took %0d cycles, bound %0d",
          limit,
          LOW_PORT,
          BANK_B,
          worst_b,
          bound_b
          ));
    check(done_a >= min_a, $sformatf(
          "AGING_LIMIT %0d: port %0d completed %0d writes to bank %0d in %0d cycles, at least %0d",
          limit,
          LOW_PORT,
          done_a,
          BANK_A,
          t1 - t0,
          min_a
          ));
  endtask
endclass
