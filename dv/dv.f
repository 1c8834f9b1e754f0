+incdir+dv/agents
+incdir+dv/dram
+incdir+dv/model
+incdir+dv/env
+incdir+dv/tests
dv/tb/axl_axi_if.sv
dv/tb/axl_apb_if.sv
dv/checkers/axl_axi_checker.sv
dv/checkers/axl_apb_checker.sv
dv/env/axl_dv_pkg.sv
dv/tb/axl_pwr_model.sv
dv/tb/axl_tb_top.sv
