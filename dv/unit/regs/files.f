// Register block unit test: paths relative to the repository root
+incdir+rtl/common
rtl/pkg/axl_ace_pkg.sv
rtl/pkg/axl_pkg.sv
rtl/bw/axl_bw_pkg.sv
rtl/pwr/axl_pwr_pkg.sv
rtl/common/axl_sync.sv
rtl/common/axl_reset_sync.sv
rtl/common/axl_cdc_hs.sv
rtl/regs/axl_regs_pkg.sv
rtl/pf/axl_list_pf_pkg.sv
rtl/regs/axl_regs_apb.sv
rtl/regs/axl_regs_cnt.sv
rtl/regs/axl_regs_mnt.sv
rtl/regs/axl_regs_pf.sv
rtl/regs/axl_regs_lpf.sv
rtl/regs/axl_regs_bw.sv
rtl/regs/axl_regs_pwr.sv
rtl/regs/axl_regs_spare.sv
rtl/regs/axl_regs_dec.sv
rtl/regs/axl_regs_core.sv
rtl/regs/axl_regs.sv
dv/unit/regs/tb_axl_regs.sv
