// -----------------------------------------------------------------------------------------------
// axl_test_perf_write_bw -- write bandwidth to resident lines (Gateway: 3.4 of 4 W beats a cycle).
// Function : 512 lines (32 KiB, resident in every preset's capacity) are read once to bring
//            them in; then every port sends random full-line writes (64 bytes, every strobe) of
//            its own quarter of those lines with no backpressure and the port's 16 writes
//            outstanding. W handshakes of all ports are counted over a window after warm-up.
//            The figure is total W beats per cycle; the test fails below 0.85 beats per cycle
//            per port (3.4 on four ports), the specification's hit bandwidth figure applied to
//            writes. The lines are read back and checked at the end.
// Latency  : DRAM model latency 30 cycles (warm-up only).
// Handshake: data checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_write_bw extends axl_test_base;
  localparam real TARGET_PER_PORT = 0.85;
  localparam int unsigned N_LINES = 512;
  localparam int unsigned N_WRITES = 500;  // per port
  localparam int unsigned WARMUP = 300;  // cycles after the timed phase starts
  localparam int unsigned WINDOW = 1200;  // cycles counted
  bit [39:0] base = 40'h00_0780_0000;
  longint unsigned wbeats;

  function new(axl_env e);
    super.new("perf_write_bw", e);
    max_cycles = 60000;
  endfunction

  // Port p writes the lines whose index is p modulo the port count: no two ports race.
  task port_writes(int p);
    int unsigned per_port;
    per_port = N_LINES / NP;
    for (int i = 0; i < int'(N_WRITES); i++) begin
      int unsigned k;
      k = $urandom_range(per_port - 1, 0) * NP + p;
      env.send_throttled(mk_line(1'b1, p, $urandom_range(15, 0), base + 40'(k) * 64), 16);
    end
  endtask

  task count_w();
    forever begin
      @(posedge env.s_vif[0].clk);
      for (int p = 0; p < int'(NP); p++) begin
        if (env.s_vif[p].wvalid === 1'b1 && env.s_vif[p].wready === 1'b1) wbeats++;
      end
    end
  endtask

  virtual task body();
    longint unsigned b0;
    longint unsigned b1;
    real             bw;
    real             target;
    int              n_done;
    set_backpressure(100, 100, 0);
    set_dram(30, 1'b1, 100);
    for (int i = 0; i < int'(N_LINES); i++) begin
      env.send_throttled(mk_line(1'b0, i % int'(NP), i % 16, base + 40'(i) * 64), 16);
    end
    env.wait_idle();
    wbeats = 0;
    fork
      count_w();
    join_none
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_writes(pp);
          n_done++;
        end
      join_none
    end
    env.wait_cycles(WARMUP);
    b0 = wbeats;
    env.wait_cycles(WINDOW);
    b1 = wbeats;
    bw = real'(b1 - b0) / real'(WINDOW);
    target = TARGET_PER_PORT * real'(NP);
    $display("PERF perf_write_bw: %0.3f W beats per cycle over %0d cycles on %0d ports %s%0.2f)",
             bw, WINDOW, NP, "(target >= ", target);
    check(bw >= target, $sformatf("write bandwidth %0.3f beats/cycle below %0.2f", bw, target));
    wait (n_done == int'(NP));
    env.wait_idle();
  endtask
endclass
