// -----------------------------------------------------------------------------------------------
// axl_env -- top-level verification environment of Axial-L2C.
// Function : builds one AXI requester agent per subordinate port (data width of the preset), one
//            DRAM model per manager port, the APB agent, the reference model, one scoreboard per
//            port and the coverage collector; starts them; waits for the design to leave reset and
//            initialize its banks, then takes the capacity in use of the bank fuse setting
//            (axl_fuse_cfg) into the reference model; sends transactions (stamping, ordering
//            records, coverage); drains; reads the whole written footprint back at the end; resets
//            everything together for reset-under-traffic tests; counts R beats per requester and
//            manager port for the bandwidth tests.
// Latency  : none of its own.
// Handshake: tests call send() / send_throttled(), wait_idle(), readback(), reset_dut().
// -----------------------------------------------------------------------------------------------
class axl_env;
  localparam int unsigned READY_TIMEOUT = 4000;  // cycles to wait for AWREADY/ARREADY

  virtual axl_axi_if #(PDW, 6, 5) s_vif[NP];
  virtual axl_axi_if #(MDW, 6, 3) m_vif[NM];
  virtual axl_apb_if              apb_vif;

  axl_axi_agent #(PDW)  agt[NP];
  axl_dram_model #(MDW) dram[NM];
  axl_apb_agent         apb;
  axl_ref_model         model;
  axl_scoreboard        sb[NP];
  axl_coverage          cov;

  // R beat counters (requester ports and manager ports), updated every core clock
  longint unsigned s_rbeats[NP];
  longint unsigned m_rbeats[NM];

  function new(virtual axl_axi_if #(PDW, 6, 5) sv[NP], virtual axl_axi_if #(MDW, 6, 3) mv[NM],
               virtual axl_apb_if av);
    s_vif = sv;
    m_vif = mv;
    apb_vif = av;
    model = new(DV_CAPACITY, DV_CFG.num_ways);
    cov = new(mv);
    for (int p = 0; p < int'(NP); p++) begin
      agt[p] = new($sformatf("s_axi%0d", p), sv[p], p);
      sb[p] = new(p, PBYTES, model, cov, agt[p].done_mbx);
    end
    for (int p = 0; p < int'(NP); p++) begin
      for (int q = 0; q < int'(NP); q++) sb[p].peers.push_back(sb[q]);
    end
    for (int m = 0; m < int'(NM); m++) begin
      dram[m] = new($sformatf("dram%0d", m), mv[m]);
    end
    apb = new(av);
  endfunction

  function longint cycle();
    return agt[0].cycle();
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge s_vif[0].clk);
  endtask

  // Count R handshakes on every port
  task count_beats();
    forever begin
      @(posedge s_vif[0].clk);
      for (int p = 0; p < int'(NP); p++) begin
        if (s_vif[p].rvalid === 1'b1 && s_vif[p].rready === 1'b1) s_rbeats[p]++;
      end
      for (int m = 0; m < int'(NM); m++) begin
        if (m_vif[m].rvalid === 1'b1 && m_vif[m].rready === 1'b1) m_rbeats[m]++;
      end
    end
  endtask

  // Periodic check of the reads whose racing writes are all known
  task check_loop();
    forever begin
      wait_cycles(8);
      foreach (sb[p]) sb[p].check_pending(1'b0);
    end
  endtask

  task start();
    foreach (agt[p]) agt[p].start();
    foreach (dram[m]) dram[m].start();
    cov.start();
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        sb[pp].run();
      join_none
    end
    fork
      count_beats();
      check_loop();
    join_none
  endtask

  // Wait for reset release and bank initialization: the front ends hold AWREADY and ARREADY
  // low until every bank is ready. Returns 0 on time-out.
  task wait_ready(output bit ok);
    int n;
    bit all;
    ok = 1'b0;
    while (s_vif[0].rst_n !== 1'b1) @(posedge s_vif[0].clk);
    for (n = 0; n < int'(READY_TIMEOUT); n++) begin
      @(posedge s_vif[0].clk);
      all = 1'b1;
      for (int p = 0; p < int'(NP); p++) begin
        if (s_vif[p].arready !== 1'b1 || s_vif[p].awready !== 1'b1) all = 1'b0;
      end
      if (all) begin
        ok = 1'b1;
        break;
      end
    end
    wait_cycles(4);
    apply_fuse();
  endtask

  // The capacity of the fuse setting in force (the scratchpad aperture spans it)
  function void apply_fuse();
    model.capacity = axl_fuse_cfg::capacity();
  endfunction

  // Send a transaction on its port (t.port)
  task send(axl_axi_txn t);
    t.t_issue = cycle();
    sb[t.port].note_sent(t, t.t_issue);
    cov.sample_req(t);
    agt[t.port].send(t);
  endtask

  // Send, first waiting until the port has fewer than max_out transactions open
  task send_throttled(axl_axi_txn t, int unsigned max_out);
    while (sb[t.port].outstanding() >= max_out) @(posedge s_vif[0].clk);
    send(t);
  endtask

  // All ports idle, every completion processed, every read checked
  task wait_idle();
    foreach (agt[p]) agt[p].wait_idle();
    wait_cycles(4);
    foreach (sb[p]) sb[p].check_pending(1'b1);
  endtask

  task wait_port_idle(int p);
    agt[p].wait_idle();
    wait_cycles(2);
  endtask

  // Read back every line written since reset, one line per read, spread over the ports
  task readback();
    bit [33:0]  las[$];
    axl_axi_txn t;
    int         beats;
    int         i;
    model.footprint(las);
    beats = AXL_LINE_BYTES / PBYTES;
    i = 0;
    foreach (las[k]) begin
      t = new();
      t.kind = axl_axi_txn::AXL_RD;
      t.port = i % int'(NP);
      t.id = 6'(i % 16);
      t.addr = {las[k], 6'd0};
      t.len = 8'(beats - 1);
      t.size = 3'($clog2(PBYTES));
      t.burst = AXL_BURST_INCR;
      t.cache = 4'b1111;
      t.qos = '0;
      t.user = '0;
      t.atop = '0;
      t.lock = 1'b0;
      t.prot = '0;
      send_throttled(t, 24);
      i++;
    end
    wait_idle();
    $display("readback: %0d lines read back", las.size());
  endtask

  // Assert rst_ni for n cycles under traffic; the DRAM model and the reference model restart
  // from the never-written content together with the design.
  task reset_dut(int n);
    g_rst_req = 1'b1;
    foreach (sb[p]) sb[p].enabled = 1'b0;
    @(posedge s_vif[0].clk);
    foreach (agt[p]) agt[p].reset_state();
    foreach (dram[m]) begin
      dram[m].reset_state();
      dram[m].mem.delete();
      dram[m].poison.delete();
    end
    foreach (sb[p]) sb[p].reset();
    model.reset();
    cov.reset();
    wait_cycles(n);
    foreach (agt[p]) agt[p].reset_state();
    foreach (sb[p]) sb[p].reset();
    foreach (sb[p]) sb[p].enabled = 1'b1;
    g_rst_req = 1'b0;
  endtask

  function int unsigned errors();
    int unsigned e;
    e = 0;
    foreach (sb[p]) e += sb[p].errors;
    return e;
  endfunction

  function int unsigned reads_checked();
    int unsigned n;
    n = 0;
    foreach (sb[p]) n += sb[p].n_rd_checked;
    return n;
  endfunction

  function int unsigned writes_checked();
    int unsigned n;
    n = 0;
    foreach (sb[p]) n += sb[p].n_wr_checked;
    return n;
  endfunction

  function void final_check();
    foreach (sb[p]) sb[p].final_check();
  endfunction

  function void report();
    foreach (sb[p]) sb[p].report();
    cov.report();
    $display("interrupts: irq_err rises %0d, irq_maint rises %0d", g_irq_err_rises,
             g_irq_maint_rises);
  endfunction
endclass
