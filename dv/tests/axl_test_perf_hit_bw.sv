// -----------------------------------------------------------------------------------------------
// axl_test_perf_hit_bw -- read-hit bandwidth (Gateway requirement: 3.4 of 4 beats a cycle).
// Function : 512 lines (32 KiB, resident in every preset's capacity) are read once to bring
//            them in; then every port sends random whole-line reads (64 bytes) of those lines
//            with no backpressure and the port's 32 reads outstanding. R handshakes of all
//            ports are counted over a window after warm-up. The figure is total R beats per
//            cycle; the test fails below 0.85 beats per cycle per port (3.4 on four ports).
// Latency  : DRAM model latency 30 cycles (warm-up only).
// Handshake: data checked by the scoreboards as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_hit_bw extends axl_test_base;
  localparam real TARGET_PER_PORT = 0.85;
  localparam int unsigned N_LINES = 512;
  localparam int unsigned N_READS = 700;  // per port
  localparam int unsigned WARMUP = 300;  // cycles after the timed phase starts
  localparam int unsigned WINDOW = 1500;  // cycles counted
  bit [39:0] base = 40'h00_0700_0000;

  function new(axl_env e);
    super.new("perf_hit_bw", e);
    max_cycles = 60000;
    do_readback = 1'b0;
  endfunction

  task port_reads(int p);
    for (int i = 0; i < int'(N_READS); i++) begin
      env.send_throttled(
        mk_line(1'b0, p, $urandom_range(15, 0), base + 40'($urandom_range(N_LINES - 1, 0)) * 64),
        32);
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
    b0 = 0;
    foreach (env.s_rbeats[p]) b0 += env.s_rbeats[p];
    env.wait_cycles(WINDOW);
    b1 = 0;
    foreach (env.s_rbeats[p]) b1 += env.s_rbeats[p];
    bw = real'(b1 - b0) / real'(WINDOW);
    target = TARGET_PER_PORT * real'(NP);
    $display("PERF perf_hit_bw: %0.3f R beats per cycle over %0d cycles on %0d ports %s%0.2f)", bw,
             WINDOW, NP, "(target >= ", target);
    check(bw >= target, $sformatf("read-hit bandwidth %0.3f beats/cycle below %0.2f", bw, target));
    wait (n_done == int'(NP));
  endtask
endclass
