// -----------------------------------------------------------------------------------------------
// axl_test_reset_traffic -- rst_ni asserted under traffic, then traffic resumes.
// Function : phase 1 runs random mixed traffic on every port; in the middle of it rst_ni is
//            asserted for a few cycles while transactions are in flight. After a reset the
//            cache content is lost, dirty lines not yet written back are lost, so the DRAM
//            model and the reference model restart from the never-written content together
//            with the design. Checks: every requester-port valid (R, B) and manager-port valid
//            (AR, AW, W) is low while reset is asserted; the design initializes again; phase 2
//            random traffic and the read-back are all correct.
// Latency  : DRAM model latency 40 cycles.
// Handshake: checks by the scoreboards, the read-back and the idle-in-reset check.
// -----------------------------------------------------------------------------------------------
class axl_test_reset_traffic extends axl_test_rand_mixed;
  bit stop;

  function new(axl_env e);
    super.new(e, "reset_traffic");
    n_per_port = 300;
  endfunction

  task phase1_port(int p);
    axl_axi_txn t;
    while (!stop) begin
      if ($urandom_range(99, 0) < shared_pct) begin
        t = rand_txn(p, shared_base, shared_base + shared_size);
      end else begin
        t = rand_txn(p, priv_base + 40'(p) * priv_size, priv_base + 40'(p + 1) * priv_size);
      end
      while (!stop && env.sb[p].outstanding() >= 24) @(posedge env.s_vif[0].clk);
      if (stop) break;
      env.send(t);
    end
  endtask

  task check_idle_in_reset();
    @(posedge env.s_vif[0].clk);
    while (g_rst_req) begin
      for (int p = 0; p < int'(NP); p++) begin
        check(env.s_vif[p].rvalid !== 1'b1 && env.s_vif[p].bvalid !== 1'b1, $sformatf(
              "RVALID or BVALID high in reset on port %0d", p));
      end
      for (int m = 0; m < int'(NM); m++) begin
        check(
          env.m_vif[m].arvalid !== 1'b1 && env.m_vif[m].awvalid !== 1'b1 &&
              env.m_vif[m].wvalid !== 1'b1,
          $sformatf("ARVALID, AWVALID or WVALID high in reset on manager port %0d", m));
      end
      @(posedge env.s_vif[0].clk);
    end
  endtask

  virtual task body();
    bit          ok;
    int unsigned rd_before;
    set_backpressure(70, 70, 20);
    set_dram(40, 1'b1, 80);
    stop = 1'b0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        phase1_port(pp);
      join_none
    end
    env.wait_cycles(1500);
    stop = 1'b1;
    rd_before = env.reads_checked();
    $display("reset_traffic: asserting rst_ni at cycle %0d with %0d transactions open",
             env.cycle(), env.sb[0].outstanding());
    check(env.sb[0].outstanding() > 0, "no transaction was in flight at the reset");
    fork
      check_idle_in_reset();
    join_none
    env.reset_dut(6);
    env.wait_ready(ok);
    check(ok, "AWREADY/ARREADY never rose after the reset under traffic");
    $display("reset_traffic: design ready again at cycle %0d; %0d reads checked before",
             env.cycle(), rd_before);
    all_ports();
  endtask
endclass
