// -----------------------------------------------------------------------------------------------
// axl_test_perf_dirty_miss_bw -- read misses whose victims are all dirty (Gateway specification
// figure: with a 100-cycle memory, each manager port keeps 0.9 read beats a cycle or better
// with the write-backs streaming beside the refills).
// Function : whole-line writes make every way of the first half of the sets of every bank
//            resident and dirty (a whole-line write allocates without a refill). Then every port
//            sends whole-line reads of random never-touched lines of those sets, with its 32
//            reads outstanding and no backpressure, so every miss evicts a dirty line. Over a
//            window after warm-up the R and W beats of each manager port are counted: R beats
//            per cycle must reach 0.9 on each; W beats per cycle are printed. The test also
//            requires at least 0.8 write-backs per refill in the window (else the victims were
//            not dirty and the figure was not measured), and, with the design idle, every line
//            written back must read in the DRAM model as the reference model says.
// Latency  : DRAM model latency 100 cycles for reads and B (in order, no B delay).
// Handshake: data (the never-written content) checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_dirty_miss_bw extends axl_test_base;
  localparam real TARGET = 0.9;
  localparam real MIN_WB_PER_REFILL = 0.8;
  localparam int unsigned N_READS = 340;  // per port
  localparam int unsigned WARMUP = 500;
  localparam int unsigned WINDOW = 1500;
  localparam int unsigned FOOT_TAG = 32'h400;  // first tag of the dirty footprint
  localparam int unsigned MISS_TAG = 32'h800;  // first tag of the missing lines

  int unsigned n_sets_used;
  int unsigned next_tag[AXL_MAX_BANKS][int unsigned];

  function new(axl_env e);
    super.new("perf_dirty_miss_bw", e);
    max_cycles = 120000;
    do_readback = 1'b0;
  endfunction

  // Every way of sets 0 .. n_sets_used-1 of every bank written whole, by all ports in turn
  task write_footprint();
    int unsigned i;
    i = 0;
    for (int unsigned t = 0; t < DV_CFG.num_ways; t++) begin
      for (int unsigned s = 0; s < n_sets_used; s++) begin
        for (int unsigned b = 0; b < DV_CFG.num_banks; b++) begin
          env.send_throttled(mk_line(1'b1, i % NP, i % 16, {line_at(b, s, FOOT_TAG + t), 6'd0}),
                             16);
          i++;
        end
      end
    end
    env.wait_idle();
    $display("perf_dirty_miss_bw: %0d lines written dirty (%0d sets of %0d banks, %0d ways)", i,
             n_sets_used, DV_CFG.num_banks, DV_CFG.num_ways);
  endtask

  // A never-touched line of a random used set
  function bit [33:0] miss_line();
    int unsigned b;
    int unsigned s;
    b = $urandom_range(DV_CFG.num_banks - 1, 0);
    s = $urandom_range(n_sets_used - 1, 0);
    if (!next_tag[b].exists(s)) next_tag[b][s] = MISS_TAG;
    next_tag[b][s]++;
    return line_at(b, s, next_tag[b][s]);
  endfunction

  task port_reads(int p);
    for (int i = 0; i < int'(N_READS); i++) begin
      env.send_throttled(mk_line(1'b0, p, i % 32, {miss_line(), 6'd0}), 32);
    end
  endtask

  // Lines the DRAM model saw written back, every byte against the reference model
  function void check_written_back();
    bit [39:0] a;
    int        bad;
    int        n_lines;
    bad = 0;
    n_lines = 0;
    foreach (env.dram[m]) begin
      foreach (env.dram[m].aw_per_line[l]) begin
        n_lines++;
        for (int i = 0; i < int'(AXL_LINE_BYTES); i++) begin
          a = {l, 6'd0} + 40'(i);
          n_checks++;
          if (env.dram[m].peek(a) != env.model.final_value(a, env.cycle())) begin
            bad++;
            if (bad <= 4) begin
              fail($sformatf(
                   "written-back byte %010h = %02h in the DRAM model, expected %02h",
                   a,
                   env.dram[m].peek(
                     a
                   ),
                   env.model.final_value(
                     a, env.cycle()
                   )
                   ));
            end
          end
        end
      end
    end
    $display(
      "perf_dirty_miss_bw: %0d written-back lines checked in the DRAM image, %0d bytes wrong",
      n_lines, bad);
  endfunction

  virtual task body();
    longint unsigned r0[NM];
    int unsigned     w0[NM];
    int unsigned     ar0[NM];
    int unsigned     aw0[NM];
    int unsigned     n_ar;
    int unsigned     n_aw;
    real             bw;
    real             wbw;
    int              n_done;
    bit              idle;
    n_sets_used = DV_CFG.sets_per_bank / 2;
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    foreach (env.dram[m]) env.dram[m].b_delay_max = 0;
    write_footprint();
    foreach (env.dram[m]) env.dram[m].clear_counters();
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_reads(pp);
          n_done++;
        end
      join_none
    end
    env.wait_cycles(WARMUP);
    foreach (r0[m]) begin
      r0[m] = env.m_rbeats[m];
      w0[m] = env.dram[m].wr_beats;
      ar0[m] = env.dram[m].n_ar;
      aw0[m] = env.dram[m].n_aw;
    end
    env.wait_cycles(WINDOW);
    n_ar = 0;
    n_aw = 0;
    for (int m = 0; m < int'(NM); m++) begin
      bw = real'(env.m_rbeats[m] - r0[m]) / real'(WINDOW);
      wbw = real'(env.dram[m].wr_beats - w0[m]) / real'(WINDOW);
      n_ar += env.dram[m].n_ar - ar0[m];
      n_aw += env.dram[m].n_aw - aw0[m];
      $display(
        "PERF perf_dirty_miss_bw: manager port %0d: %0.3f R beats per cycle over %0d %s%0.2f)", m,
        bw, WINDOW, "cycles (target >= ", TARGET);
      $display("PERF perf_dirty_miss_bw: manager port %0d: %0.3f W beats per cycle over %0d cycles",
               m, wbw, WINDOW);
      check(bw >= TARGET, $sformatf(
            "read bandwidth of manager port %0d %0.3f below %0.2f with dirty victims", m, bw, TARGET
            ));
    end
    $display("perf_dirty_miss_bw: %0d refills and %0d write-backs issued in the window", n_ar,
             n_aw);
    check(real'(n_aw) >= MIN_WB_PER_REFILL * real'(n_ar), $sformatf(
          "%0d write-backs for %0d refills in the window: victims not dirty, figure not measured",
          n_aw,
          n_ar
          ));
    wait (n_done == int'(NP));
    env.wait_idle();
    // the last write-backs reach their B
    wait_dram_idle(2000, idle);
    check(idle, "the DRAM models still had requests in flight 2000 cycles after the last read");
    check_written_back();
  endtask
endclass
