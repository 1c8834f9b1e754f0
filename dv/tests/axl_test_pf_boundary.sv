// -----------------------------------------------------------------------------------------------
// axl_test_pf_boundary -- PF_BOUNDARY, PF_MSHR_RESERVE and CTRL.PF_ENABLE changed under
// prefetching traffic (Registers chapter, PF_BOUNDARY: a new value takes effect one cycle after
// the write and may be changed at any time; Stream prefetcher chapter, Issue).
// Function : every port runs random traffic in a region of its own with AxUSER hints 0, 2 and 3
//            (hint 2 one access in ten) and N_STREAMS ascending streams of whole-line reads (one
//            line every PERIOD cycles, each in its own 4 MiB region from a random line of its
//            first MiB, hint 0, 2 or 3 by stream, spread over the ports); every
//            GAP_MIN to GAP_MAX cycles one register is written: first the fixed list (PF_ENABLE
//            0, PF_MSHR_RESERVE 0, PF_ENABLE 1, PF_MSHR_RESERVE 3, PF_BOUNDARY 1 and 6,
//            PF_MSHR_RESERVE 5 and 0, PF_BOUNDARY 3), then N_RAND random writes of the three
//            (boundary 0 to 9, reserve 0 to 6, enable mostly 1); then, with PF_ENABLE 1 and
//            the reset reserve, N_TOGGLE boundary writes 0 to TOGGLE_GAP_MAX cycles apart,
//            alternately small (0 or 1) and large (2 to 9).
//            Checks: data against the reference model (scoreboards, read-back, final image);
//            the design's assertions; and at the manager ports, every AR of a stream region's
//            line that no demand asked for before it (a prefetch) lies in a stop block that
//            holds a line the stream's demand reached before the AR: the block of the largest
//            boundary in force within SETTLE cycles before the AR (2 MiB for a hint-3 stream).
//            At least one such prefetch AR must be seen.
// Latency  : DRAM model latency 100 cycles.
// Handshake: register writes through the APB agent; the manager ports are sampled every core
//            clock.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_boundary extends axl_test_base;
  localparam bit [11:0] R_CTRL = 12'h018;
  localparam bit [11:0] R_PF_MSHR_RESERVE = 12'h084;
  localparam bit [11:0] R_PF_BOUNDARY = 12'h094;
  localparam int unsigned PERIOD = 16;
  localparam int unsigned GAP_MIN = 150;
  localparam int unsigned GAP_MAX = 400;
  localparam int unsigned N_RAND = 20;
  localparam int unsigned N_TOGGLE = 240;  // boundary writes of the fast phase
  localparam int unsigned TOGGLE_GAP_MAX = 60;
  localparam int unsigned SETTLE = 2000;  // cycles a prefetch chosen before a change may take
  localparam int unsigned BLOCK0_LINES = 64;  // 4 KiB stop block at PF_BOUNDARY 0
  localparam int unsigned MAX_BOUNDARY = 9;  // 2 MiB
  // half the prefetcher's streams, so that the random traffic's streams do not replace them
  localparam int unsigned N_STREAMS = (DV_CFG.num_streams > 1) ? DV_CFG.num_streams / 2 : 1;
  localparam bit [39:0] RAND_BASE = 40'h03_0000_0000;
  localparam bit [39:0] RAND_SIZE = 40'h4_0000;  // 256 KiB per port
  localparam bit [39:0] STREAM_BASE = 40'h04_0000_0000;
  localparam bit [39:0] STREAM_SPAN = 40'h40_0000;  // 4 MiB per stream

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
    max_cycles = 150000;
    do_readback = 1'b1;
  endfunction

  function bit [4:0] user_of(int unsigned hint, bit [2:0] part);
    return {2'(hint), part};
  endfunction

  task rand_port(int p);
    axl_axi_txn  t;
    int unsigned h;
    while (!stop) begin
      t = rand_txn(p, RAND_BASE + 40'(p) * RAND_SIZE, RAND_BASE + 40'(p + 1) * RAND_SIZE);
      h = $urandom_range(9, 0);
      t.user = user_of((h == 0) ? 2 : (h < 6) ? 0 : 3, t.user[2:0]);
      env.send_throttled(t, 4);
    end
  endtask

  task stream(int s);
    axl_axi_txn t;
    longint     t0;
    int         k;
    int         id;
    t0 = env.cycle();
    k = 0;
    while (!stop) begin
      while (env.cycle() < t0 + longint'(k) * longint'(PERIOD)) @(posedge env.s_vif[0].clk);
      id = 8 + 4 * ((s / int'(NP)) % 8) + (k % 4);
      t = mk_line(1'b0, s % int'(NP), id, {s_first[s] + 34'(k), 6'd0});
      t.user = user_of(s_cross[s] ? 3 : (s % 2 == 1) ? 2 : 0, 3'd0);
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
        // the stream region of the line (4 MiB each from STREAM_BASE), if any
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

  task write_reg(bit [11:0] a, bit [31:0] v);
    longint t0;
    t0 = env.cycle();
    reg_write(a, v);
    n_writes++;
    if (a == R_PF_BOUNDARY) begin
      b_to[b_to.size()-1] = env.cycle();
      b_val.push_back(int'(v));
      b_from.push_back(t0);
      b_to.push_back(-1);
    end
    $display("pf_boundary: cycle %0d: register 0x%03h <= %0d", env.cycle(), a, v);
  endtask

  virtual task body();
    bit [11:0] a[$];
    bit [31:0] v[$];
    int        n_run;
    int unsigned r;
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    b_val.push_back(0);
    b_from.push_back(0);
    b_to.push_back(-1);
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      s_first[s] = STREAM_BASE[39:6] + 34'(s) * 34'(STREAM_SPAN >> 6) +
        34'($urandom_range(255, 0)) * 34'(BLOCK0_LINES) + 34'($urandom_range(63, 0));
      s_max[s] = s_first[s] - 1;
      s_cross[s] = (s % 4 == 3);
    end
    a = '{R_CTRL, R_PF_MSHR_RESERVE, R_CTRL, R_PF_MSHR_RESERVE, R_PF_BOUNDARY, R_PF_BOUNDARY,
          R_PF_MSHR_RESERVE, R_PF_MSHR_RESERVE, R_PF_BOUNDARY};
    v = '{0, 0, 1, 3, 1, 6, 5, 0, 3};
    for (int i = 0; i < int'(N_RAND); i++) begin
      r = $urandom_range(9, 0);
      if (r < 5) begin
        a.push_back(R_PF_BOUNDARY);
        v.push_back($urandom_range(MAX_BOUNDARY, 0));
      end else if (r < 8) begin
        a.push_back(R_PF_MSHR_RESERVE);
        v.push_back($urandom_range(6, 0));
      end else begin
        a.push_back(R_CTRL);
        v.push_back((r == 8) ? 0 : 1);
      end
    end
    stop = 1'b0;
    watch = 1'b1;
    n_run = 0;
    fork
      ar_watch();
    join_none
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          rand_port(pp);
          n_run++;
        end
      join_none
    end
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
    // fast phase: the boundary between a small and a large value every few APB transfers, so
    // that changes meet streams near the end of a small block
    write_reg(R_CTRL, 1);
    write_reg(R_PF_MSHR_RESERVE, 1);
    for (int i = 0; i < int'(N_TOGGLE); i++) begin
      write_reg(R_PF_BOUNDARY, (i % 2 == 0) ? $urandom_range(1, 0) : $urandom_range(MAX_BOUNDARY, 2
                ));
      env.wait_cycles($urandom_range(TOGGLE_GAP_MAX, 0));
    end
    env.wait_cycles(GAP_MAX);
    stop = 1'b1;
    wait (n_run == int'(NP + N_STREAMS));
    env.wait_idle();
    watch = 1'b0;
    $display("pf_boundary: %0d register writes; %0d prefetch ARs in the stream regions, %0d %s",
             n_writes, n_pf_ar, n_bad, "past their stop block");
    check(n_pf_ar > 0, "no prefetch AR was seen in the stream regions");
    check(n_bad == 0, $sformatf("%0d prefetch ARs past the stop block in force", n_bad));
  endtask
endclass
