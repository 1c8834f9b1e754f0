// -----------------------------------------------------------------------------------------------
// axl_test_pf_boundary -- PF_BOUNDARY changed under steady prefetching (Registers chapter,
// PF_BOUNDARY: the choice follows a new value from the third core cycle after the write, a
// prefetch chosen before may still reach memory, the value may be changed at any time;
// PF_MSHR_RESERVE and CTRL.PF_ENABLE may be changed too; Stream prefetcher chapter, Issue).
// Function : N_STREAMS ascending streams of whole-line reads, one line every PERIOD cycles, each
//            from a page boundary of its own region, hint 0 (hint 3 every fourth stream); the
//            register list of the fixed phase, PF_BOUNDARY 2 MiB for LARGE_CYCLES, then
//            N_TOGGLE boundary writes alternately 4 KiB and 2 MiB, TOGGLE_GAP_MIN to
//            TOGGLE_GAP_MAX cycles apart, so that changes meet streams prefetching into the
//            next page (Test plan, pf_boundary).
//            Checks: data against the reference model; the design's assertions; every
//            manager-port AR of a stream line no demand has reached (a prefetch) lies in a stop
//            block holding the stream's newest demand line, under the largest boundary in force
//            within SETTLE cycles (2 MiB for hint 3); at least MIN_PF such prefetches.
// Latency  : DRAM model latency 100 cycles.
// Handshake: register writes through the APB agent; manager ports sampled every core clock.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_boundary extends axl_test_base;
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam bit [11:0] R_PF_MSHR_RESERVE = 12'h084;
  localparam bit [11:0] R_PF_BOUNDARY = 12'h094;
  localparam int unsigned PERIOD = 24;  // cycles between two lines of a stream
  localparam int unsigned GAP_MIN = 100;  // fixed phase: cycles between two writes
  localparam int unsigned GAP_MAX = 300;
  localparam int unsigned LARGE_CYCLES = 3000;  // 2 MiB boundary before the toggles
  localparam int unsigned N_TOGGLE = 300;  // boundary writes of the toggle phase
  localparam int unsigned TOGGLE_GAP_MIN = 50;
  localparam int unsigned TOGGLE_GAP_MAX = 150;
  localparam int unsigned SMALL = 0;  // 4 KiB
  localparam int unsigned LARGE = 9;  // 2 MiB
  localparam int unsigned SETTLE = 2000;  // cycles a prefetch chosen before a change may take
  localparam int unsigned BLOCK0_LINES = 64;  // 4 KiB stop block at PF_BOUNDARY 0
  localparam int unsigned MAX_BOUNDARY = 9;  // 2 MiB
  localparam int unsigned MIN_PF = 100;  // prefetch ARs that must be seen
  localparam int unsigned N_STREAMS = (DV_CFG.num_streams < 8) ? DV_CFG.num_streams : 8;
  localparam bit [39:0] STREAM_BASE = 40'h04_0000_0000;
  localparam bit [39:0] STREAM_SPAN = 40'h100_0000;  // 16 MiB per stream

  bit          stop;
  bit          watch;
  bit [33:0]   s_first[N_STREAMS];  // first line of each stream
  bit [33:0]   s_max[N_STREAMS];  // newest demand line of each stream (ascending)
  bit          s_cross[N_STREAMS];  // hint 3
  // boundary history: value k took effect within [b_from[i], b_to[i]] (b_to: the completion of
  // the write that replaced it, -1 while in force)
  int unsigned b_val[$];
  longint      b_from[$];
  longint      b_to[$];
  int unsigned n_pf_ar;
  int unsigned n_bad;
  int unsigned n_writes;

  function new(axl_env e);
    super.new("pf_boundary", e);
    max_cycles = 80000;
    do_readback = 1'b1;
  endfunction

  task stream(int s);
    axl_axi_txn t;
    longint     t0;
    int         k;
    int         id;
    t0 = env.cycle();
    k = 0;
    while (!stop) begin
      while (env.cycle() < t0 + longint'(k) * longint'(PERIOD)) @(posedge env.s_vif[0].clk);
      id = 8 * ((s / int'(NP)) % 2) + (k % 8);
      t = mk_line(1'b0, s % int'(NP), id, {s_first[s] + 34'(k), 6'd0});
      t.user = {s_cross[s] ? 2'd3 : 2'd0, 3'd0};
      s_max[s] = s_first[s] + 34'(k);
      env.send_throttled(t, 32);
      k++;
    end
  endtask

  // Largest boundary that may have been in force at cycle t (a value counts from the start of
  // its write to SETTLE cycles after the completion of the write that replaced it)
  function int unsigned boundary_at(longint t);
    int unsigned b;
    b = 0;
    foreach (b_val[i]) begin
      if (t >= b_from[i] && (b_to[i] < 0 || t <= b_to[i] + longint'(SETTLE))) begin
        if (b_val[i] > b) b = b_val[i];
      end
    end
    return b;
  endfunction

  // Manager-port ARs: a line of a stream region no demand has reached yet is a prefetch
  task ar_watch();
    bit [33:0]   la;
    int          s;
    int unsigned k;
    bit [33:0]   blk;
    while (watch) begin
      @(posedge env.s_vif[0].clk);
      for (int m = 0; m < int'(NM); m++) begin
        if (env.m_vif[m].arvalid !== 1'b1 || env.m_vif[m].arready !== 1'b1) continue;
        la = env.m_vif[m].araddr[39:6];
        // the stream region of the line (STREAM_SPAN each from STREAM_BASE), if any
        s = -1;
        if (la >= STREAM_BASE[39:6]) begin
          k = int'((la - STREAM_BASE[39:6]) / 34'(STREAM_SPAN >> 6));
          if (k < N_STREAMS) s = int'(k);
        end
        if (s < 0 || la <= s_max[s] || la < s_first[s]) continue;
        n_pf_ar++;
        k = s_cross[s] ? MAX_BOUNDARY : boundary_at(env.cycle());
        blk = 34'(BLOCK0_LINES) << k;
        if ((la & ~(blk - 1)) > s_max[s]) begin
          n_bad++;
          if (n_bad <= 8) begin
            $display("ERROR: pf_boundary: cycle %0d: prefetch AR of line %h (stream %0d, %s",
                     env.cycle(), la, s, $sformatf(
                                           "newest demand %h) past the stop block of %0d lines",
                                           s_max[s], blk));
          end
        end
      end
    end
  endtask

  // A new boundary counts from the start of its write (the design may apply it before the
  // transfer completes), the old one until SETTLE cycles after the completion
  task write_reg(bit [11:0] a, bit [31:0] v);
    int old;
    old = b_to.size() - 1;
    if (a == R_PF_BOUNDARY) begin
      b_val.push_back(int'(v));
      b_from.push_back(env.cycle());
      b_to.push_back(-1);
    end
    reg_write(a, v);
    n_writes++;
    if (a == R_PF_BOUNDARY) b_to[old] = env.cycle();
  endtask

  virtual task body();
    bit [11:0] a[$];
    bit [31:0] v[$];
    bit [31:0] reserve;
    int        n_run;
    longint    t_toggle;
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    reg_read(R_PF_MSHR_RESERVE, reserve);
    b_val.push_back(0);
    b_from.push_back(0);
    b_to.push_back(-1);
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      // from a random page of the region's first MiB
      s_first[s] = STREAM_BASE[39:6] + 34'(s) * 34'(STREAM_SPAN >> 6) +
        34'($urandom_range(255, 0)) * 34'(BLOCK0_LINES);
      s_max[s] = s_first[s] - 1;
      s_cross[s] = (s % 4 == 3);
    end
    // the register sequence of the fixed phase, then the reset reserve back
    a = '{R_CTRL, R_PF_MSHR_RESERVE, R_CTRL, R_PF_MSHR_RESERVE, R_PF_BOUNDARY, R_PF_BOUNDARY,
          R_PF_MSHR_RESERVE, R_PF_MSHR_RESERVE, R_PF_BOUNDARY, R_PF_MSHR_RESERVE};
    v = '{0, 0, 1, 3, 1, 6, 5, 0, 3, reserve};
    stop = 1'b0;
    watch = 1'b1;
    n_run = 0;
    fork
      ar_watch();
    join_none
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      automatic int ss = s;
      fork
        begin
          env.wait_cycles(3 * ss);
          stream(ss);
          n_run++;
        end
      join_none
    end
    env.wait_cycles(GAP_MAX);
    foreach (a[i]) begin
      write_reg(a[i], v[i]);
      env.wait_cycles($urandom_range(GAP_MAX, GAP_MIN));
    end
    // a large boundary long enough that the streams prefetch across page ends, then changes
    // between 2 MiB and 4 KiB that meet streams whose next line is in the next page
    write_reg(R_PF_BOUNDARY, LARGE);
    env.wait_cycles(LARGE_CYCLES);
    t_toggle = env.cycle();
    for (int i = 0; i < int'(N_TOGGLE); i++) begin
      write_reg(R_PF_BOUNDARY, (i % 2 == 0) ? SMALL : LARGE);
      env.wait_cycles($urandom_range(TOGGLE_GAP_MAX, TOGGLE_GAP_MIN));
    end
    $display("pf_boundary: toggle phase cycles %0d to %0d", t_toggle, env.cycle());
    env.wait_cycles(GAP_MAX);
    stop = 1'b1;
    wait (n_run == int'(N_STREAMS));
    env.wait_idle();
    watch = 1'b0;
    $display("pf_boundary: %0d register writes; %0d prefetch ARs in the stream regions, %0d %s",
             n_writes, n_pf_ar, n_bad, "past their stop block");
    check(n_pf_ar >= MIN_PF, $sformatf("only %0d prefetch ARs in the stream regions", n_pf_ar));
    check(n_bad == 0, $sformatf("%0d prefetch ARs past the stop block in force", n_bad));
  endtask
endclass
