// -----------------------------------------------------------------------------------------------
// axl_test_perf_atomic -- same-address AtomicLoad-ADD throughput (Gateway requirement: 64 of
// them finish at one per four cycles after the first).
// Function : port 0 sends 64 AtomicLoad-ADDs of 8 bytes to one address, IDs 0-15 in turn, as
//            fast as the port takes them (16 writes outstanding), with RREADY and BREADY always
//            high and nothing else running. Round 1 on a resident line, round 2 on a line that
//            is not resident (the first atomic misses). The figure is the number of cycles from
//            the first to the last completion, an AtomicLoad being complete when both its B and
//            its R have been received (the later of the two: neither alone shows the operation
//            finished for the requester); the first-to-last spans of the R and of the B
//            handshakes alone are printed too. Fails above 63 x 4 = 252 cycles in either round,
//            and when any returned original is not the initial value plus the operands of the
//            atomics accepted before it (one port's accesses to a line are performed in the
//            order the port accepted them).
// Latency  : DRAM model latency 100 cycles.
// Handshake: scoreboards check every response as usual.
// -----------------------------------------------------------------------------------------------
class axl_test_perf_atomic extends axl_test_atomic_base;
  localparam int unsigned N_AT = 64;
  localparam int unsigned TARGET = (N_AT - 1) * 4;

  longint r_cyc[$];
  longint b_cyc[$];
  bit     watching;

  function new(axl_env e);
    super.new("perf_atomic", e);
    max_cycles = 60000;
    do_readback = 1'b0;
    watching = 1'b0;
  endfunction

  // R and B handshakes of port 0
  task watch();
    forever begin
      @(posedge env.s_vif[0].clk);
      if (watching) begin
        if (env.s_vif[0].rvalid === 1'b1 && env.s_vif[0].rready === 1'b1)
          r_cyc.push_back(env.cycle());
        if (env.s_vif[0].bvalid === 1'b1 && env.s_vif[0].bready === 1'b1)
          b_cyc.push_back(env.cycle());
      end
    end
  endtask

  task one_round(int round, bit [39:0] a, bit resident);
    axl_axi_txn t[$];
    bit [63:0]  opd[$];
    bit [63:0]  v;
    longint     first;
    longint     last;
    longint     span;
    if (resident) begin
      send_wait(mk_line(1'b1, 0, 0, a));
      env.wait_cycles(20);
    end
    v = model_value(a, 8);
    r_cyc.delete();
    b_cyc.delete();
    watching = 1'b1;
    for (int i = 0; i < int'(N_AT); i++) begin
      opd.push_back(64'(i + 1) * 64'h0000_0100_0000_0001);
      t.push_back(mk_atomic(0, i % 16, a, 3, atop_of(2, 0, 0), opd[i]));
      env.send(t[i]);
    end
    env.wait_port_idle(0);
    watching = 1'b0;
    first = t[0].t_done;
    last = t[0].t_done;
    foreach (t[i]) begin
      if (t[i].t_done < first) first = t[i].t_done;
      if (t[i].t_done > last) last = t[i].t_done;
    end
    span = last - first;
    // returns in acceptance order (the driver presents AW in send order)
    foreach (t[i]) begin
      check(orig_of(t[i]) == v, $sformatf(
            "round %0d: atomic %0d returned %016h, expected %016h", round, i, orig_of(t[i]), v));
      v = v + opd[i];
    end
    check(r_cyc.size() == int'(N_AT) && b_cyc.size() == int'(N_AT), $sformatf(
          "round %0d: %0d R and %0d B handshakes, expected %0d each",
          round,
          r_cyc.size(),
          b_cyc.size(),
          N_AT
          ));
    $display("perf_atomic: round %0d (%s line): %0d AtomicLoad-ADDs", round,
             resident ? "resident" : "missing", N_AT);
    $display("perf_atomic: first to last completion %0d cycles (target <= %0d)", span, TARGET);
    $display("perf_atomic: R span %0d cycles, B span %0d cycles",
             (r_cyc.size() > 0) ? r_cyc[$] - r_cyc[0] : -1,
             (b_cyc.size() > 0) ? b_cyc[$] - b_cyc[0] : -1);
    check(span <= longint'(TARGET), $sformatf(
          "round %0d: first to last completion of the atomics %0d cycles, target %0d",
          round,
          span,
          TARGET
          ));
  endtask

  virtual task body();
    set_backpressure(100, 100, 0);
    set_dram(100, 1'b0, 100);
    fork
      watch();
    join_none
    one_round(1, 40'h00_0700_8008, 1'b1);
    one_round(2, 40'h00_0700_9010, 1'b0);
  endtask
endclass
