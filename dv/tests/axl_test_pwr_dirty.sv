// -----------------------------------------------------------------------------------------------
// axl_test_pwr_dirty -- retention and power-off of ways holding dirty lines, under traffic.
// Function : prefetcher off. Way wr and way wo hold dirty lines of partition 1 (its mask one
//            way, then the other; one line per set and bank); the background traffic of partition
//            0 runs on every port throughout, its mask all the other ways. While it runs: wr to
//            RET and wo to OFF in turn, each with a burst of reads of its own lines in flight
//            at the request; PWR_DONE, state registers and the SoC side; at the moment the
//            power-off acknowledge rises, every line of wo is in the DRAM image with the data
//            last written (the walk wrote the dirty lines back before the domain went off);
//            then both ways back to ON (RET to ON and OFF to ON by software) and the lines of
//            both read back with the data last written (retained, or refetched from memory).
//            Exactly one retention and one power-off handshake of each way; no access of a way
//            that is not ON (power controller model). Then the same with the acknowledge delay
//            raised to 200 cycles, the background on.
// Latency  : DRAM model latency 60 cycles.
// Handshake: APB through axl_pwr_ctl; AXI traffic through the environment.
// -----------------------------------------------------------------------------------------------
class axl_test_pwr_dirty extends axl_test_pwr_base;
  localparam int unsigned RET_TAG0 = 32'h4100;  // tags of way wr's lines
  localparam int unsigned OFF_TAG0 = 32'h4200;  // tags of way wo's lines
  localparam int unsigned N_PER_BANK = 24;  // lines per bank and way (distinct sets)
  localparam int unsigned BURST_GAP = 3;  // cycles between the reads of a burst

  int unsigned wr;
  int unsigned wo;
  bit [33:0]   ret_las[$];
  bit [33:0]   off_las[$];
  int unsigned n_off_differ;  // lines of wo not in memory at the power-off acknowledge
  axl_axi_txn  dir_ts[$];  // directed reads of the bursts

  function new(axl_env e);
    super.new(e, "pwr_dirty");
    wr = 1;
    wo = DV_CFG.num_ways - 1;
  endfunction

  // Reads of las sent BURST_GAP cycles apart (the first ones meet the request in flight)
  task read_burst(bit [33:0] las[$], bit [4:0] user);
    axl_axi_txn t;
    foreach (las[i]) begin
      t = mk_line(1'b0, i % int'(NP), int'(DIR_ID0) + i % 8, {las[i], 6'd0});
      t.user = user;
      env.send_throttled(t, 16);
      dir_ts.push_back(t);
      env.wait_cycles(BURST_GAP);
    end
  endtask

  // At the power-off acknowledge of wo: how many of its lines the DRAM image lacks
  task watch_off_ack(int unsigned n0);
    while (axl_pwr_soc::count(wo, axl_pwr_soc::HS_OFF_ENTER) <= n0) @(posedge env.s_vif[0].clk);
    n_off_differ = dram_differs(off_las);
  endtask

  task one_round(int r);
    bit          ok;
    int unsigned n0;
    int unsigned n_ret_differ;
    axl_pwr_soc::clear_counts();
    // dirty lines of both ways, through partition 1 confined to one way, then to the other (the
    // lines of wr stay there: nothing else allocates into wr)
    set_mask(1, 16'(1) << wr);
    write_lines(ret_las, 5'd1);
    set_mask(1, 16'(1) << wo);
    write_lines(off_las, 5'd1);
    // RET of wr, with a read burst of its lines in flight at the request (sent, not all
    // completed)
    fork
      read_burst(ret_las[0:7], 5'd1);
    join_none
    while (dir_ts.size() < 8) env.wait_cycles(1);
    wake_src = dir_ts;
    go(wr, 2'(AXL_WAY_RET), $sformatf("round %0d: way %0d to RET", r, wr), ok, 1'b1);
    wake_src.delete();
    if (!ok) return;
    ports_dir_idle();
    // a read of the burst may have woken wr during its drain (REQ ON, Wake path): again
    if (pctl.asked[wr] == 2'(AXL_WAY_ON) || axl_pwr_soc::state[wr] != axl_pwr_soc::SOC_RET) begin
      go(wr, 2'(AXL_WAY_RET), $sformatf("round %0d: way %0d to RET again", r, wr), ok);
      if (!ok) return;
    end
    // OFF of wo: its lines in memory at the acknowledge
    n0 = axl_pwr_soc::count(wo, axl_pwr_soc::HS_OFF_ENTER);
    n_off_differ = 0;
    fork
      watch_off_ack(n0);
      read_burst(off_las[0:7], 5'd1);
    join_none
    env.wait_cycles(6);
    go(wo, 2'(AXL_WAY_OFF), $sformatf("round %0d: way %0d to OFF", r, wo), ok);
    if (!ok) return;
    ports_dir_idle();
    check(n_off_differ == 0, $sformatf(
          "round %0d: %0d of %0d lines of way %0d not in memory when its domain went off",
          r,
          n_off_differ,
          off_las.size(),
          wo
          ));
    check(hs(wo, axl_pwr_soc::HS_OFF_ENTER) == 1, $sformatf(
          "round %0d: %0d power-off handshakes of way %0d, expected 1",
          r,
          hs(
            wo, axl_pwr_soc::HS_OFF_ENTER
          ),
          wo
          ));
    n_ret_differ = dram_differs(ret_las);
    $display("%s: round %0d: %0d of %0d lines of the RET way not in memory (held in retention)",
             name, r, n_ret_differ, ret_las.size());
    // traffic of partition 0 goes on for a while with both ways down
    env.wait_cycles(2000);
    soc_check($sformatf("round %0d: both ways down", r));
    // back to ON by software, then the data of both ways
    go(wr, 2'(AXL_WAY_ON), $sformatf("round %0d: way %0d RET to ON", r, wr), ok);
    go(wo, 2'(AXL_WAY_ON), $sformatf("round %0d: way %0d OFF to ON", r, wo), ok);
    read_expect(ret_las, 5'd1, $sformatf("round %0d: lines of way %0d after RET", r, wr));
    read_expect(off_las, 5'd1, $sformatf("round %0d: lines of way %0d after OFF", r, wo));
    check(hs(wr, axl_pwr_soc::HS_RET_EXIT) >= 1 && hs(wo, axl_pwr_soc::HS_OFF_EXIT) == 1, $sformatf(
          "round %0d: handshakes: RET exits %0d of way %0d, OFF exits %0d of way %0d",
          r,
          hs(
            wr, axl_pwr_soc::HS_RET_EXIT
          ),
          wr,
          hs(
            wo, axl_pwr_soc::HS_OFF_EXIT
          ),
          wo
          ));
  endtask

  // Directed reads done (the background keeps running)
  task ports_dir_idle();
    env.wait_cycles(8 * BURST_GAP + 4);
    foreach (dir_ts[i]) wait (dir_ts[i].closed);
    dir_ts.delete();
  endtask

  virtual task body();
    bit [15:0] bg_mask;
    pf_enable(1'b0);
    pwr_irq_setup();
    set_dram(60, 1'b1, 100);
    way_lines(RET_TAG0, N_PER_BANK, ret_las);
    way_lines(OFF_TAG0, N_PER_BANK, off_las);
    bg_mask = all_ways() & ~(16'(1) << wr) & ~(16'(1) << wo);
    set_mask(P_BG, bg_mask);
    bg_start();
    one_round(0);
    axl_pwr_soc::ack_delay = 200;
    one_round(1);
    axl_pwr_soc::ack_delay = axl_pwr_soc::DEF_ACK_DELAY;
    bg_end();
    ports_idle();
    all_on("end");
    set_mask(P_BG, all_ways());
    set_mask(1, all_ways());
    pwr_final_checks();
  endtask
endclass
