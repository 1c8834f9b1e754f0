// -----------------------------------------------------------------------------------------------
// axl_dv_selftest_pkg -- the agent and DRAM model classes alone, for the environment self-test.
// Function : includes the stimulus-side class files in dependency order (the full environment
//            package adds the reference model, scoreboard and tests).
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
package axl_dv_selftest_pkg;
  `include "axl_dv_util.sv"
  `include "axl_axi_txn.sv"
  `include "axl_axi_driver.sv"
  `include "axl_axi_monitor.sv"
  `include "axl_axi_agent.sv"
  `include "axl_axi_seq.sv"
  `include "axl_apb_agent.sv"
  `include "axl_dram_model.sv"
endpackage
