// -----------------------------------------------------------------------------------------------
// axl_test_rand_init -- random traffic from a random initial state.
// Function : run with +verilator+rand+reset+2 (every register and RAM bit starts random) and
//            its own seed. Before any request is sent, for 64 cycles after bank initialization:
//            no RVALID or BVALID on a requester port and no ARVALID, AWVALID or WVALID on a
//            manager port (control state left out of reset would show here), and the handshake
//            outputs known (that part cannot fire in Verilator's two-state simulation; the
//            four-state check is the netlist test of make pnr, started from X). Then the random
//            mixed traffic with a write-heavy mix and the final read-back; stale random tag
//            contents would show as wrong read data.
// Latency  : DRAM model latency 40 cycles.
// Handshake: as axl_test_rand_mixed, plus the idle-output check.
// -----------------------------------------------------------------------------------------------
class axl_test_rand_init extends axl_test_rand_mixed;
  function new(axl_env e);
    super.new(e, "rand_init");
    wr_pct = 60;
    n_per_port = 400;
  endfunction

  // No request has been sent yet: every response valid toward the requesters and every request
  // valid toward memory must be low.
  task check_idle(int n);
    for (int c = 0; c < n; c++) begin
      @(posedge env.s_vif[0].clk);
      for (int p = 0; p < int'(NP); p++) begin
        check(env.s_vif[p].rvalid !== 1'b1 && env.s_vif[p].bvalid !== 1'b1, $sformatf(
              "RVALID or BVALID high on port %0d before any request", p));
      end
      for (int m = 0; m < int'(NM); m++) begin
        check(
          env.m_vif[m].arvalid !== 1'b1 && env.m_vif[m].awvalid !== 1'b1 &&
              env.m_vif[m].wvalid !== 1'b1,
          $sformatf("ARVALID, AWVALID or WVALID high on manager port %0d before any request", m));
      end
      for (int p = 0; p < int'(NP); p++) begin
        check(!$isunknown(
              {
                env.s_vif[p].awready,
                env.s_vif[p].wready,
                env.s_vif[p].arready,
                env.s_vif[p].bvalid,
                env.s_vif[p].rvalid
              }
              ), $sformatf("X on a handshake output of port %0d after reset", p));
      end
      for (int m = 0; m < int'(NM); m++) begin
        check(!$isunknown(
              {
                env.m_vif[m].awvalid,
                env.m_vif[m].wvalid,
                env.m_vif[m].arvalid,
                env.m_vif[m].bready,
                env.m_vif[m].rready
              }
              ), $sformatf("X on a handshake output of manager port %0d after reset", m));
      end
    end
  endtask

  virtual task body();
    foreach (env.sb[p]) begin
      check(env.sb[p].outstanding() == 0, "a request was sent before the idle-output check");
    end
    check_idle(64);
    super.body();
  endtask
endclass
