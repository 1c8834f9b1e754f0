// -----------------------------------------------------------------------------------------------
// axl_dv_pkg -- class library of the Axial-L2C top-level testbench.
// Function : configuration of the preset under test (from the AXL_PRESET define), the shared
//            testbench controls (reset request, cycle count, interrupt levels), and every class
//            of the environment in dependency order: utilities, AXI transaction, agents and
//            sequences, APB agent, DRAM model, reference model, scoreboard, coverage,
//            environment, maintenance and way power register drivers, tests.
// Latency  : none (definitions only).
// Handshake: none. Interfaces and checker modules are compiled separately.
// -----------------------------------------------------------------------------------------------
`ifndef AXL_PRESET
`define AXL_PRESET "gateway"
`endif

package axl_dv_pkg;
  timeunit 1ns; timeprecision 1ps;

  import axl_pkg::*;

  // Configuration of the preset under test
  localparam string PRESET_NAME = `AXL_PRESET;
  localparam axl_cfg_t DV_CFG = axl_preset(`AXL_PRESET);
  localparam int unsigned NP = DV_CFG.num_ports;
  localparam int unsigned PDW = DV_CFG.port_data_w;
  localparam int unsigned NM = DV_CFG.num_mports;
  localparam int unsigned MDW = DV_CFG.mem_data_w;
  localparam int unsigned PBYTES = PDW / 8;
  localparam longint unsigned DV_CAPACITY = axl_capacity(DV_CFG);

  // Testbench controls shared between the classes and the top module
  bit g_rst_req;  // 1: the top holds rst_ni low (reset under traffic)
  bit g_preset_req;  // 1: the top holds presetn_i low (reset of the APB domain alone)
  longint g_cycle;  // core clock cycles since time 0
  bit g_irq_err;  // level of irq_err_o
  bit g_irq_maint;  // level of irq_maint_o
  int g_irq_err_rises;
  int g_irq_maint_rises;
  bit g_fuse_valid;  // fuse_valid_i as the testbench drives it (axl_fuse_cfg)
  bit [AXL_MAX_PBANKS-1:0] g_fuse_dis;  // fuse_bank_dis_i over the physical banks

  // Classes of the stimulus and memory side
  `include "axl_dv_util.sv"
  `include "axl_axi_txn.sv"
  `include "axl_axi_monitor.sv"
  `include "axl_axi_driver.sv"
  `include "axl_axi_agent.sv"
  `include "axl_axi_seq.sv"
  `include "axl_apb_agent.sv"
  `include "axl_dram_model.sv"

  // Bank fuse setting of the run
  `include "axl_fuse_cfg.sv"

  // Reference model, checking and environment
  `include "axl_ref_model.sv"
  `include "axl_coverage.sv"
  `include "axl_cov_points.sv"
  `include "axl_scoreboard.sv"
  `include "axl_pwr_soc.sv"
  `include "axl_env.sv"
  `include "axl_maint_ctl.sv"
  `include "axl_pwr_ctl.sv"

  // Tests
  `include "axl_test_base.sv"
  `include "axl_test_smoke.sv"
  `include "axl_test_rand_mixed.sv"
  `include "axl_test_thrash.sv"
  `include "axl_test_mgr_fields.sv"
  `include "axl_test_pf_counters.sv"
  `include "axl_test_pf_err.sv"
  `include "axl_test_reset_traffic.sv"
  `include "axl_test_rand_init.sv"
  `include "axl_test_err_fixed.sv"
  `include "axl_test_err_aperture.sv"
  `include "axl_test_err_dram.sv"
  `include "axl_test_regs.sv"
  `include "axl_test_err_log.sv"
  `include "axl_test_ecc.sv"
  `include "axl_test_race.sv"
  `include "axl_test_merge.sv"
  // one port's reads of a line in order; aging in the request crossbar
  `include "axl_test_rd_order.sv"
  `include "axl_test_xbar_aging.sv"
  `include "axl_test_xbar_wr_aging.sv"
  `include "axl_test_perf_latency.sv"
  `include "axl_test_perf_miss_latency.sv"
  `include "axl_test_perf_hit_bw.sv"
  `include "axl_test_perf_write_bw.sv"
  `include "axl_test_perf_miss_bw.sv"
  `include "axl_test_atomic_base.sv"
  `include "axl_test_atomic_directed.sv"
  `include "axl_test_atomic_fill_err.sv"
  `include "axl_test_atomic_illegal.sv"
  `include "axl_test_atomic_contend.sv"
  `include "axl_test_atomic_rand.sv"
  `include "axl_test_excl.sv"
  `include "axl_test_perf_atomic.sv"
  `include "axl_test_atomic_poison.sv"
  `include "axl_test_hammer.sv"
  `include "axl_test_mshr_fill_err.sv"
  `include "axl_test_perf_mixed_bw.sv"
  `include "axl_test_perf_dirty_miss_bw.sv"
  `include "axl_test_perf_prefetch.sv"
  `include "axl_test_pf_adapt.sv"
  `include "axl_test_pf_throttle.sv"
  `include "axl_test_atomic_deadlock.sv"
  `include "axl_test_excl_clear.sv"
  `include "axl_test_race_ue_victim.sv"
  `include "axl_test_maint_smoke.sv"
  `include "axl_test_maint_base.sv"
  `include "axl_test_maint_cmds.sv"
  `include "axl_test_maint_race.sv"
  `include "axl_test_sp_split.sv"
  `include "axl_test_sp_shrink.sv"
  `include "axl_test_excl_window.sv"
  `include "axl_test_scrub.sv"
  `include "axl_test_excl_poison.sv"
  `include "axl_test_poison_events.sv"
  `include "axl_test_wb_user.sv"
  `include "axl_test_stress.sv"
  `include "axl_test_stress_err.sv"
  `include "axl_test_stress_reset.sv"
  `include "axl_test_valid_any.sv"
  `include "axl_test_valid_tag_ue.sv"
  `include "axl_test_excl_fill_err.sv"
  `include "axl_test_scrub_ue.sv"
  `include "axl_test_sp_lock.sv"
  `include "axl_test_lpf_base.sv"
  `include "axl_test_lpf_record.sv"
  `include "axl_test_lpf_replay.sv"
  `include "axl_test_lpf_perturb.sv"
  `include "axl_test_lpf_rd_err.sv"
  `include "axl_test_lpf_counters.sv"
  `include "axl_test_lpf_swap.sv"
  `include "axl_test_lpf_drop.sv"
  `include "axl_test_bw_base.sv"
  `include "axl_test_bw_limit.sv"
  `include "axl_test_bw_min.sv"
  `include "axl_test_bw_quota.sv"
  `include "axl_test_bw_mixed.sv"
  `include "axl_test_spare_base.sv"
  `include "axl_test_spare_iso.sv"
  `include "axl_test_spare_map.sv"
  `include "axl_test_spare_status.sv"
  `include "axl_test_spare_degraded.sv"
  // way power gating
  `include "axl_test_pwr_base.sv"
  `include "axl_test_pwr_dirty.sv"
  `include "axl_test_pwr_wake.sv"
  `include "axl_test_pwr_reuse.sv"
  `include "axl_test_pwr_sp.sv"
  `include "axl_test_pwr_idle.sv"
  `include "axl_test_pwr_cg.sv"
  `include "axl_test_cov_rd_unaligned.sv"
  // one-domain resets of the register port, prefetch boundary change, misses beside a clean
  `include "axl_test_apb_reset.sv"
  `include "axl_test_pf_boundary.sv"
  `include "axl_test_maint_miss.sv"

endpackage
