// -----------------------------------------------------------------------------------------------
// axl_test_bw_quota -- MSHR quota per bank and partition.
// Function : partition A (= 1) on the first half of the ports and B (2, or 0 with two
//            partitions) on the others; every port sends whole-line accesses of random
//            never-touched lines (75% reads, 25% whole-line writes, which allocate without a
//            fill), 32 open, 40-cycle memory. Phases, each with its own quotas (BW_PART_CFG):
//            A 0 (acts as 1) beside B unlimited; A and B quotas that fit the bank's MSHRs
//            (a quarter and the rest); quotas that oversubscribe them (three quarters each); A
//            alone with one below the MSHR count, and alone with 31 (no limit). In every cycle
//            of a phase the testbench top asserts that no bank holds more MSHRs of a partition
//            than its quota (concurrent assertion on the banks' MSHR entries) and the test
//            checks the maxima of that probe and of the refills in flight per bank and
//            partition on the manager ports (ARID and ARUSER). Where the quotas fit, every bank
//            must reach each quota (the chapter: each can always reach its quota); A alone must
//            reach its quota, and with 31 all the MSHRs. BW_CHARGED equals the manager ports'
//            lines at the end.
// Latency  : DRAM model latency 40 cycles (100 in the phases that must reach the quotas).
// Handshake: data checked by the scoreboards and the final clean; registers through the APB.
// -----------------------------------------------------------------------------------------------
class axl_test_bw_quota extends axl_test_bw_base;
  localparam int unsigned N_PER_PORT = 300;  // accesses per port and phase
  localparam int unsigned QUOTA_MAX_FIELD = 31;

  int        part_a;
  int        part_b;
  bit [39:0] phase_base;

  function new(axl_env e);
    super.new("bw_quota", e);
    part_a = 1;
    part_b = (DV_CFG.num_parts > 2) ? 2 : 0;
    max_cycles = 600000;
    do_readback = 1'b0;
    phase_base = 40'h04_0000_0000;
  endfunction

  function int quota_eff(int q);
    if (q == 0) return 1;
    if (q >= int'(DV_CFG.num_mshr)) return int'(DV_CFG.num_mshr);
    return q;
  endfunction

  // Random never-touched line accesses of partition part on port p
  task port_traffic(int p, int part, int n);
    bit [33:0]  la;
    axl_axi_txn t;
    for (int i = 0; i < n; i++) begin
      la = 34'((phase_base + 40'(p) * 40'h400_0000) >> 6) + 34'($urandom & 32'hF_FFFF);
      t = mk_line($urandom_range(99, 0) < 25, p, i % 32, {la, 6'd0});
      t.user = 5'(part);
      env.send_throttled(t, 32);
    end
  endtask

  function void clear_max();
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      for (int q = 0; q < int'(NPART); q++) begin
        mshr_held_max[b][q] = 0;
        rd_open_max[b][q] = 0;
      end
    end
  endfunction

  // One phase: quotas qa and qb (register values), traffic of A (and of B if with_b)
  task phase(string what, int qa, int qb, bit with_b, bit must_reach_a, bit must_reach_b);
    int          n_done;
    int unsigned ea;
    int unsigned eb;
    int unsigned reached_a;
    int unsigned reached_b;
    env.wait_idle();
    set_part(part_a, 1'b0, qa);
    set_part(part_b, 1'b0, qb);
    env.wait_cycles(8);
    ea = quota_eff(qa);
    eb = quota_eff(qb);
    foreach (quota_set[q]) quota_set[q] = DV_CFG.num_mshr;
    quota_set[part_a] = ea;
    if (part_b != 0 || with_b) quota_set[part_b] = eb;
    quota_on = 1'b1;
    clear_max();
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      automatic bit is_a = (p < int'(NP) / 2) || (NP == 1);
      fork
        begin
          if (is_a) port_traffic(pp, part_a, N_PER_PORT);
          else if (with_b) port_traffic(pp, part_b, N_PER_PORT);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    quota_on = 1'b0;
    phase_base += 40'h10_0000_0000;
    reached_a = 0;
    reached_b = 0;
    for (int b = 0; b < int'(DV_CFG.num_banks); b++) begin
      $display("%s: %s: bank %0d: MSHRs of A at most %0d (quota %0d), of B at most %0d %s%0d)",
               name, what, b, mshr_held_max[b][part_a], ea, mshr_held_max[b][part_b], "(quota ",
               with_b ? eb : 0);
      check(mshr_held_max[b][part_a] <= ea, $sformatf(
            "%s: bank %0d held %0d MSHRs of partition %0d, quota %0d",
            what,
            b,
            mshr_held_max[b][part_a],
            part_a,
            ea
            ));
      check(rd_open_max[b][part_a] <= ea, $sformatf(
            "%s: bank %0d had %0d refills of partition %0d in flight, quota %0d",
            what,
            b,
            rd_open_max[b][part_a],
            part_a,
            ea
            ));
      if (mshr_held_max[b][part_a] == ea) begin
        reached_a++;
        axl_cov_points::bw_event(axl_cov_points::BW_QUOTA_FULL, part_a);
      end
      if (with_b) begin
        check(mshr_held_max[b][part_b] <= eb, $sformatf(
              "%s: bank %0d held %0d MSHRs of partition %0d, quota %0d",
              what,
              b,
              mshr_held_max[b][part_b],
              part_b,
              eb
              ));
        check(rd_open_max[b][part_b] <= eb, $sformatf(
              "%s: bank %0d had %0d refills of partition %0d in flight, quota %0d",
              what,
              b,
              rd_open_max[b][part_b],
              part_b,
              eb
              ));
        if (mshr_held_max[b][part_b] == eb) begin
          reached_b++;
          axl_cov_points::bw_event(axl_cov_points::BW_QUOTA_FULL, part_b);
        end
      end
    end
    if (must_reach_a) begin
      check(reached_a == DV_CFG.num_banks, $sformatf(
            "%s: partition %0d reached its quota %0d in %0d of %0d banks",
            what,
            part_a,
            ea,
            reached_a,
            DV_CFG.num_banks
            ));
    end
    if (must_reach_b) begin
      check(reached_b == DV_CFG.num_banks, $sformatf(
            "%s: partition %0d reached its quota %0d in %0d of %0d banks",
            what,
            part_b,
            eb,
            reached_b,
            DV_CFG.num_banks
            ));
    end
  endtask

  virtual task body();
    int nm;
    int q4;
    nm = int'(DV_CFG.num_mshr);
    q4 = (nm / 4 > 0) ? nm / 4 : 1;
    set_backpressure(100, 100, 0);
    start_monitor();
    clear_counts();
    set_dram(MEM_LAT, 1'b0, 100);
    phase("quota 0 (acts as 1)", 0, nm, 1'b1, 1'b1, 1'b0);
    phase("quotas that fit", q4, nm - q4, 1'b1, 1'b1, 1'b1);
    set_dram(40, 1'b1, 80);
    phase("oversubscribed quotas", (3 * nm) / 4, (3 * nm) / 4, 1'b1, 1'b0, 1'b0);
    set_dram(MEM_LAT, 1'b0, 100);
    phase("A alone, one below the MSHRs", nm - 1, nm, 1'b0, 1'b1, 1'b0);
    phase("A alone, quota 31", QUOTA_MAX_FIELD, nm, 1'b0, 1'b1, 1'b0);
    env.wait_idle();
    check_charged();
    set_part(part_a, 1'b0, nm);
    set_part(part_b, 1'b0, nm);
  endtask
endclass
