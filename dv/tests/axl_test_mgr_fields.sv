// -----------------------------------------------------------------------------------------------
// axl_test_mgr_fields -- fixed fields of every manager-port request, under miss and write-back
// traffic.
// Function : the thrash traffic (misses, dirty evictions and write-backs, with reordering) with
//            fewer transactions per port, and a watcher of every AR and AW handshake of every
//            manager port that checks the fields the Interfaces chapter fixes (section "Top
//            level"): AxCACHE 4'b0011, AxPROT 3'b000, AxLOCK 0, AxQOS 0, AxLEN the beats of a
//            line minus one, AxSIZE log2 of the manager data bytes; AR a WRAP burst from the
//            critical beat, or INCR when it starts at beat 0; AW an INCR burst from the line
//            start. Fails on any mismatch and when a manager port saw no AR or no AW.
// Latency  : DRAM model latency 30 cycles (thrash).
// Handshake: checks by the watcher, the scoreboards and the final read-back.
// -----------------------------------------------------------------------------------------------
class axl_test_mgr_fields extends axl_test_thrash;
  localparam int unsigned MBYTES = MDW / 8;
  localparam int unsigned BEATS = 64 / MBYTES;
  int unsigned n_ar[NM];
  int unsigned n_aw[NM];

  function new(axl_env e);
    super.new(e);
    name = "mgr_fields";
    n_per_port = 150;
  endfunction

  task watch(int m);
    forever begin
      @(posedge env.m_vif[m].clk);
      if (env.m_vif[m].rst_n !== 1'b1) continue;
      if (env.m_vif[m].arvalid === 1'b1 && env.m_vif[m].arready === 1'b1) begin
        n_ar[m]++;
        check(
          env.m_vif[m].arcache === 4'b0011 && env.m_vif[m].arprot === 3'b000 &&
              env.m_vif[m].arlock === 1'b0 && env.m_vif[m].arqos === 4'd0,
          $sformatf(
          "manager %0d AR cache %b prot %b lock %b qos %0d",
          m,
          env.m_vif[m].arcache,
          env.m_vif[m].arprot,
          env.m_vif[m].arlock,
          env.m_vif[m].arqos
          ));
        check(env.m_vif[m].arlen === 8'(BEATS - 1) && env.m_vif[m].arsize === 3'($clog2(MBYTES)),
              $sformatf(
              "manager %0d AR len %0d size %0d", m, env.m_vif[m].arlen, env.m_vif[m].arsize));
        check(
          env.m_vif[m].araddr[5:0] % MBYTES == 0 &&
              env.m_vif[m].arburst === ((env.m_vif[m].araddr[5:0] == 6'd0) ? 2'b01 : 2'b10),
          $sformatf(
          "manager %0d AR burst %b at address %h", m, env.m_vif[m].arburst, env.m_vif[m].araddr));
      end
      if (env.m_vif[m].awvalid === 1'b1 && env.m_vif[m].awready === 1'b1) begin
        n_aw[m]++;
        check(
          env.m_vif[m].awcache === 4'b0011 && env.m_vif[m].awprot === 3'b000 &&
              env.m_vif[m].awlock === 1'b0 && env.m_vif[m].awqos === 4'd0,
          $sformatf(
          "manager %0d AW cache %b prot %b lock %b qos %0d",
          m,
          env.m_vif[m].awcache,
          env.m_vif[m].awprot,
          env.m_vif[m].awlock,
          env.m_vif[m].awqos
          ));
        check(env.m_vif[m].awlen === 8'(BEATS - 1) && env.m_vif[m].awsize === 3'($clog2(MBYTES
              )) && env.m_vif[m].awburst === 2'b01 && env.m_vif[m].awaddr[5:0] == 6'd0, $sformatf(
              "manager %0d AW len %0d size %0d burst %b address %h",
              m,
              env.m_vif[m].awlen,
              env.m_vif[m].awsize,
              env.m_vif[m].awburst,
              env.m_vif[m].awaddr
              ));
      end
    end
  endtask

  virtual task body();
    for (int m = 0; m < int'(NM); m++) begin
      automatic int mm = m;
      fork
        watch(mm);
      join_none
    end
    super.body();
    for (int m = 0; m < int'(NM); m++) begin
      check(n_ar[m] != 0 && n_aw[m] != 0, $sformatf(
            "manager %0d saw %0d AR and %0d AW", m, n_ar[m], n_aw[m]));
    end
    $display("mgr_fields: %0d AR and %0d AW on manager port 0", n_ar[0], n_aw[0]);
  endtask
endclass
