// -----------------------------------------------------------------------------------------------
// axl_test_rand_init -- random traffic from a random initial state.
// Function : run with +verilator+rand+reset+2 (every register and RAM bit starts random) and
//            its own seed: checks that every requester and manager port output is known from
//            the end of bank initialization on, then runs the random mixed traffic with a
//            write-heavy mix and the final read-back. Stale random tag contents would show as
//            wrong read data.
// Latency  : DRAM model latency 40 cycles.
// Handshake: as axl_test_rand_mixed, plus the output X check.
// -----------------------------------------------------------------------------------------------
class axl_test_rand_init extends axl_test_rand_mixed;
  function new(axl_env e);
    super.new(e, "rand_init");
    wr_pct = 60;
    n_per_port = 400;
  endfunction

  task check_known(int n);
    for (int c = 0; c < n; c++) begin
      @(posedge env.s_vif[0].clk);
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
    check_known(64);
    super.body();
  endtask
endclass
