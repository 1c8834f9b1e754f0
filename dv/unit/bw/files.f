// Bandwidth regulation unit test: paths relative to the repository root. The unit's
// submodules and the common cells it uses are found by module name in their folders.
+incdir+rtl/common
+incdir+dv/unit/bw
+libext+.sv
-y rtl/bw
-y rtl/common
rtl/pkg/axl_pkg.sv
rtl/bw/axl_bw_pkg.sv
dv/unit/bw/tb_axl_bw_reg.sv
