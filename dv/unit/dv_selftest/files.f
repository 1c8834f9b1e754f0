+incdir+dv/unit/dv_selftest
+incdir+dv/agents
+incdir+dv/dram
dv/tb/axl_axi_if.sv
dv/tb/axl_apb_if.sv
dv/checkers/axl_axi_checker.sv
dv/checkers/axl_apb_checker.sv
dv/unit/dv_selftest/axl_dv_selftest_pkg.sv
dv/unit/dv_selftest/axl_dv_selftest_lb.sv
dv/unit/dv_selftest/axl_dv_selftest_viol.sv
dv/unit/dv_selftest/axl_dv_selftest_atomic.sv
dv/unit/dv_selftest/axl_dv_selftest_apb.sv
dv/unit/dv_selftest/tb_axl_dv_selftest.sv
