// Formal harnesses run as concurrent assertions in Verilator: paths relative to the repository
// root
+incdir+rtl/common
rtl/pkg/axl_ace_pkg.sv
rtl/pkg/axl_pkg.sv
rtl/common/axl_onehot_enc.sv
rtl/common/axl_rr_arb.sv
rtl/common/axl_wrr_arb.sv
rtl/common/axl_fifo.sv
rtl/common/axl_ram_1r1w.sv
rtl/common/axl_fifo_ram.sv
rtl/common/axl_credit_cnt.sv
rtl/common/axl_skid.sv
rtl/common/axl_sync.sv
rtl/common/axl_reset_sync.sv
rtl/common/axl_cdc_hs.sv
dv/formal/axl_rr_arb_fv.sv
dv/formal/axl_wrr_arb_fv.sv
dv/formal/axl_fifo_fv.sv
dv/formal/axl_fifo_ram_fv.sv
dv/formal/axl_credit_cnt_fv.sv
dv/formal/axl_skid_fv.sv
dv/formal/axl_cdc_hs_fv.sv
dv/unit/formal/tb_axl_formal.sv
