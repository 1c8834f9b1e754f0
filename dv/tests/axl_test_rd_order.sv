// -----------------------------------------------------------------------------------------------
// axl_test_rd_order -- two reads of one port to one line, a write of another port landing while
//            the line's refill arrives (ordering rule 2 and AXI's same-ID read order).
// Function : attempts, each on a line never written, 100-cycle memory without reordering, the
//            prefetcher off: port 0 sends R1, an INCR of half a line at X+0x10 (the line's
//            primary read, critical half 0), one or two cycles later R2, a WRAP of the whole line
//            at X+0x20 (critical half 1), with another ID or the same one; DELAY_LO to DELAY_HI
//            cycles after R1 (one attempt a cycle, for each gap and ID choice) the highest port
//            writes one beat at X+0x20, a random subset of its strobes, every strobed byte
//            differing from the line's old content. Checks: every read against the reference
//            model; for every strobed byte whose old and new values differ (all of them), R2
//            (accepted after R1 on the same port) must not return the old byte where R1 returned
//            the new one (Architecture, Ordering rules: two requests from one port to one line
//            are performed in the order the port accepted them); the sweep straddles the refill:
//            at least MIN_SIDE attempts where both reads see the write and MIN_SIDE where neither.
// Latency  : DRAM model latency DRAM_LATENCY cycles, no reordering.
// Handshake: transactions through the environment, one attempt at a time.
// -----------------------------------------------------------------------------------------------
class axl_test_rd_order extends axl_test_base;
  localparam int unsigned DRAM_LATENCY = 100;
  localparam int unsigned DELAY_LO = 85;  // write sent this many cycles after R1, at least
  localparam int unsigned DELAY_HI = 125;  // and at most
  localparam int unsigned MIN_SIDE = 4;  // attempts with the write seen by both reads / neither
  localparam int unsigned MAX_PRINT = 10;  // violating attempts printed
  localparam int unsigned LINE_TAG = 32'h1E0;  // first tag of the attempts' lines
  localparam int unsigned RD_PORT = 0;
  localparam int unsigned WR_PORT = NP - 1;
  localparam int unsigned R1_ID = 1;
  localparam int unsigned R2_OTHER_ID = 2;
  localparam int unsigned WR_ID = 3;
  localparam int unsigned R1_OFFSET = 'h10;  // R1: half a line from here (crosses the halves)
  localparam int unsigned R2_OFFSET = 'h20;  // R2: the whole line wrapping from here
  localparam int unsigned WR_OFFSET = 'h20;  // the write: one beat here
  localparam bit [11:0] R_CTRL = 12'h018;  // CTRL.PF_ENABLE in bit 0

  int unsigned n_reps = 1;  // sweeps over every gap, ID choice and delay (+RD_ORDER_REPS)
  int unsigned n_attempts;
  int unsigned n_violate;  // attempts where R2 returned older bytes than R1
  int unsigned n_both_new;  // attempts where both reads returned the write's bytes
  int unsigned n_both_old;  // attempts where neither did
  int unsigned n_mixed;  // attempts where the reads differ in the allowed direction
  int unsigned n_same;  // strobed bytes whose old and new values are equal (none expected)
  int unsigned n_att_by[2][2];  // attempts by [same ID][gap - 1]
  int unsigned n_vio_by[2][2];  // violating attempts by [same ID][gap - 1]
  string       vio_delays[2][2];  // write delays (AW after R1's AR) of violating attempts

  function new(axl_env e);
    super.new("rd_order", e);
    max_cycles = 200000;
  endfunction

  static function string id_name(bit same_id);
    if (same_id) return "same";
    return "other";
  endfunction

  // The bytes of a line that the write changes: a random subset of the beat's lanes (at least
  // one, and not all of them), each with data differing from the line's never-written content
  // (the reference model's), so that a read tells the two versions apart in every strobed byte
  function axl_axi_txn mk_write(bit [39:0] x);
    axl_axi_txn t;
    bit [39:0]  a;
    bit [15:0]  lanes;
    bit [15:0]  s;
    bit [127:0] d;
    bit [7:0]   v;
    int         i;
    t = mk(1'b1, WR_PORT, WR_ID, x + 40'(WR_OFFSET), 0, max_size, AXL_BURST_INCR);
    a = x + 40'(WR_OFFSET);
    lanes = axl_ref_model::beat_lanes(a, 3'(max_size), PBYTES);
    s = lanes & 16'($urandom);
    if (s == lanes) s[$urandom_range(PBYTES-1, 0)] = 1'b0;
    if (s == '0) s[$urandom_range(PBYTES-1, 0)] = 1'b1;
    d = '0;
    for (i = 0; i < int'(PBYTES); i++) begin
      v = 8'($urandom_range(255, 1));
      d[8*i+:8] = env.model.init_byte(axl_ref_model::lane_addr(a, i, PBYTES)) ^ v;
    end
    t.data[0] = d;
    t.strb[0] = s;
    return t;
  endfunction

  // The bytes a completed read returned, by line offset
  function void read_bytes(axl_axi_txn t, ref bit [7:0] val[int]);
    bit [39:0] a;
    bit [39:0] ba;
    bit [15:0] lanes;
    val.delete();
    for (int b = 0; b <= int'(t.len); b++) begin
      a = axl_ref_model::beat_addr(t.addr, t.len, t.size, t.burst, b);
      lanes = axl_ref_model::beat_lanes(a, t.size, PBYTES);
      for (int i = 0; i < int'(PBYTES); i++) begin
        if (!lanes[i]) continue;
        ba = axl_ref_model::lane_addr(a, i, PBYTES);
        if (b < t.data.size()) val[int'(ba[5:0])] = t.data[b][8*i+:8];
      end
    end
  endfunction

  // One attempt on line la: R1, R2 gap cycles later, the write delay cycles after R1
  task attempt(bit [33:0] la, int unsigned gap, bit same_id, int unsigned delay);
    axl_axi_txn  r1;
    axl_axi_txn  r2;
    axl_axi_txn  w;
    bit [39:0]   x;
    bit [39:0]   a;
    bit [7:0]    v1[int];
    bit [7:0]    v2[int];
    bit [7:0]    old_b;
    bit [7:0]    new_b;
    int          off;
    int unsigned n_bad;
    bit          any1_new;
    bit          any2_new;
    bit          any1_old;
    bit          any2_old;
    string       what;
    string       idn;
    x = {la, 6'd0};
    // the old version of every byte is the never-written content only on a line never written
    check(!env.model.lines.exists(la), $sformatf("line %010h written before its attempt", x));
    r1 = mk(1'b0, RD_PORT, R1_ID, x + 40'(R1_OFFSET), (AXL_LINE_BYTES / 2) / PBYTES - 1, max_size,
            AXL_BURST_INCR);
    r2 = mk(1'b0, RD_PORT, same_id ? R1_ID : R2_OTHER_ID, x + 40'(R2_OFFSET),
            AXL_LINE_BYTES / PBYTES - 1, max_size, AXL_BURST_WRAP);
    w = mk_write(x);
    env.send(r1);
    env.wait_cycles(gap);
    env.send(r2);
    env.wait_cycles(delay - gap);
    env.send(w);
    while (!r1.closed || !r2.closed || !w.closed) @(posedge env.s_vif[0].clk);
    env.wait_cycles(4);
    n_attempts++;
    n_att_by[same_id][gap-1]++;
    check(r2.t_addr > r1.t_addr, $sformatf(
          "R2 (AR at cycle %0d) not accepted after R1 (AR at cycle %0d)", r2.t_addr, r1.t_addr));
    read_bytes(r1, v1);
    read_bytes(r2, v2);
    n_bad = 0;
    any1_new = 1'b0;
    any2_new = 1'b0;
    any1_old = 1'b0;
    any2_old = 1'b0;
    for (int i = 0; i < int'(PBYTES); i++) begin
      if (!w.strb[0][i]) continue;
      a = axl_ref_model::lane_addr(x + 40'(WR_OFFSET), i, PBYTES);
      off = int'(a[5:0]);
      old_b = env.model.init_byte(a);
      new_b = w.data[0][8*i+:8];
      // a byte whose versions are equal tells nothing about the order: not counted, and the
      // test fails (mk_write makes them differ)
      if (old_b == new_b) begin
        n_same++;
        continue;
      end
      if (v1.exists(off)) begin
        if (v1[off] == new_b) any1_new = 1'b1;
        if (v1[off] == old_b) any1_old = 1'b1;
      end
      if (v2.exists(off)) begin
        if (v2[off] == new_b) any2_new = 1'b1;
        if (v2[off] == old_b) any2_old = 1'b1;
      end
      if (!v1.exists(off) || !v2.exists(off)) continue;
      n_checks++;
      if (v1[off] == new_b && v2[off] == old_b) n_bad++;
    end
    idn = id_name(same_id);
    what = $sformatf("line %010h, R2 %0d cycles after R1 (%s ID), write AW %0d cycles after R1 AR",
                     x, r2.t_addr - r1.t_addr, idn, w.t_addr - r1.t_addr);
    if (n_bad != 0) begin
      n_violate++;
      n_vio_by[same_id][gap-1]++;
      vio_delays[same_id][gap-1] = {
        vio_delays[same_id][gap-1], $sformatf(" %0d", w.t_addr - r1.t_addr)
      };
      if (n_violate <= MAX_PRINT) begin
        fail($sformatf(
             "%s: %0d bytes that R1 returned written are returned old by R2, accepted after it",
             what,
             n_bad
             ));
      end else begin
        n_fails++;
      end
    end else if (any1_new && any2_new && !any1_old && !any2_old) begin
      n_both_new++;
    end else if (!any1_new && !any2_new) begin
      n_both_old++;
    end else begin
      n_mixed++;
    end
  endtask

  virtual task body();
    int unsigned n;
    int unsigned k;
    int unsigned banks;
    int unsigned sets;
    bit [33:0]   la;
    longint      t_start;
    t_start = env.cycle();
    if ($value$plusargs("RD_ORDER_REPS=%d", n)) n_reps = n;
    set_backpressure(100, 100, 0);
    set_dram(DRAM_LATENCY, 1'b0, 100);
    // the prefetcher off: no line of an attempt is fetched before its reads
    reg_write(R_CTRL, 32'h0);
    banks = axl_fuse_cfg::lbanks();
    sets = DV_CFG.sets_per_bank;
    $display(
      "rd_order: reads on port %0d, writes on port %0d, write %0d to %0d cycles after R1, %s",
      RD_PORT, WR_PORT, DELAY_LO, DELAY_HI, $sformatf("%0d sweeps, DRAM latency %0d", n_reps,
                                                      DRAM_LATENCY));
    k = 0;
    for (int r = 0; r < int'(n_reps); r++) begin
      for (int s = 0; s < 2; s++) begin
        for (int g = 1; g <= 2; g++) begin
          for (int unsigned d = DELAY_LO; d <= DELAY_HI; d++) begin
            la = line_at(k % banks, (k / banks) % sets, LINE_TAG + k / (banks * sets));
            attempt(la, g, s[0], d);
            k++;
          end
        end
      end
    end
    foreach (n_att_by[s, g]) begin
      $display("rd_order: %s ID, R2 %0d cycle(s) after R1: %0d attempts, %0d violating:%s",
               id_name(s != 0), g + 1, n_att_by[s][g], n_vio_by[s][g], vio_delays[s][g]);
    end
    $display("rd_order: %0d cycles", env.cycle() - t_start);
    $display("rd_order: %0d attempts: %0d violate the order, %0d both reads new, %s", n_attempts,
             n_violate, n_both_new, $sformatf("%0d both old, %0d R1 old and R2 new (allowed)",
                                              n_both_old, n_mixed));
    if (n_violate > 0) begin
      fail($sformatf(
           "ordering rule 2: %0d of %0d attempts returned older bytes to the later read",
           n_violate,
           n_attempts
           ));
    end
    check(n_same == 0, $sformatf(
          "%0d written bytes equal to the old content of their line, not checked", n_same));
    check(n_both_new >= MIN_SIDE, $sformatf(
          "%0d attempts where both reads saw the write, fewer than %0d (the sweep starts late)",
          n_both_new,
          MIN_SIDE
          ));
    check(n_both_old >= MIN_SIDE, $sformatf(
          "%0d attempts where neither read saw the write, fewer than %0d (the sweep ends early)",
          n_both_old,
          MIN_SIDE
          ));
  endtask
endclass
