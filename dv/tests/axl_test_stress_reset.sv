// -----------------------------------------------------------------------------------------------
// axl_test_stress_reset -- the stress test with one reset under traffic.
// Function : stress (axl_test_stress); in the middle of its second phase, with the events
//            stopped (no APB transfer open) and transactions in flight on every port, rst_ni is
//            asserted for a few cycles. While it is low every requester R/B valid and manager
//            AR/AW/W valid must be low. The design's content and registers are lost: the DRAM
//            model, the reference model and the test's own state (error lines, poisoned lines,
//            way masks, scratchpad ways, interrupt enables) restart from their reset values
//            together with the design; the phase then goes on with new error lines, way masks
//            and events, and the remaining phases and the read-back must be correct.
// Latency  : as axl_test_stress.
// Handshake: as axl_test_stress.
// -----------------------------------------------------------------------------------------------
class axl_test_stress_reset extends axl_test_stress;
  localparam int unsigned RESET_PHASE = 1;
  localparam int unsigned RESET_CYCLES = 6;

  bit traffic_done;

  function new(axl_env e, string test_name = "stress_reset");
    super.new(e, test_name);
  endfunction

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

  // Everything the test holds about the design returns to the reset state
  function void after_reset();
    remove_error_lines();
    quarantine.delete();
    foreach (quiet_bank[b]) quiet_bank[b] = 1'b0;
    quiet_ap = 1'b0;
    sp_cur = 0;
    snaps.delete();
    open_txns.delete();
    n_fail_fills = 0;
    foreach (part_mask[i]) part_mask[i] = (1 << DV_CFG.num_ways) - 1;
  endfunction

  virtual task run_phase(int ph);
    int unsigned open;
    bit          ok;
    if (ph != int'(RESET_PHASE)) begin
      super.run_phase(ph);
      return;
    end
    phase_start(ph);
    stop_events = 1'b0;
    stop_traffic = 1'b0;
    traffic_done = 1'b0;
    fork
      events();
    join_none
    fork
      begin
        all_ports(txn_per_phase);
        traffic_done = 1'b1;
      end
    join_none
    env.wait_cycles($urandom_range(2000, 600));
    stop_events = 1'b1;
    wait (events_done);
    env.wait_cycles($urandom_range(200, 20));
    open = 0;
    foreach (env.sb[p]) open += env.sb[p].outstanding();
    $display("stress_reset: asserting rst_ni at cycle %0d with %0d transactions open", env.cycle(),
             open);
    check(open > 0, "no transaction was in flight at the reset");
    stop_traffic = 1'b1;
    axl_cov_points::c_reset_traffic++;
    fork
      check_idle_in_reset();
    join_none
    env.reset_dut(RESET_CYCLES);
    wait (traffic_done);
    env.wait_ready(ok);
    check(ok, "AWREADY/ARREADY never rose after the reset under traffic");
    after_reset();
    $display("stress_reset: design ready again at cycle %0d", env.cycle());
    stop_traffic = 1'b0;
    reg_write(R_IRQ_ENABLE, IRQ_ERR | IRQ_MAINT);
    phase_start(ph);
    stop_events = 1'b0;
    fork
      events();
    join_none
    all_ports(txn_per_phase / 2);
    stop_events = 1'b1;
    wait (events_done);
    env.wait_idle();
    phase_end(ph);
  endtask
endclass
