// Bank pipeline unit test: paths relative to the repository root
+incdir+rtl/common
+incdir+dv/unit/bank
rtl/pkg/axl_ace_pkg.sv
rtl/pkg/axl_pkg.sv
rtl/bw/axl_bw_pkg.sv
rtl/pwr/axl_pwr_pkg.sv
rtl/common/axl_fifo.sv
rtl/common/axl_onehot_enc.sv
rtl/common/axl_prio_enc.sv
rtl/common/axl_popcount.sv
rtl/common/axl_rr_arb.sv
rtl/common/axl_secded_enc.sv
rtl/common/axl_secded_dec.sv
rtl/common/axl_ram_sp.sv
rtl/common/axl_ram_1r1w.sv
rtl/common/axl_clk_gate.sv
rtl/xbar/axl_line_addr.sv
rtl/bank/axl_bank_pkg.sv
rtl/bank/axl_mshr_line.sv
rtl/bank/axl_mshr_byp.sv
rtl/bank/axl_mshr_refill.sv
rtl/bank/axl_mshr_file.sv
rtl/bank/axl_bank_bw.sv
rtl/bank/axl_bank_miss.sv
rtl/bank/axl_evict_buf.sv
rtl/bank/axl_bank_init.sv
rtl/bank/axl_tag_array.sv
rtl/bank/axl_data_array.sv
rtl/bank/axl_plru.sv
rtl/bank/axl_bank_s0_arb.sv
rtl/bank/axl_bank_tag_check.sv
rtl/bank/axl_bank_hazard.sv
rtl/bank/axl_bank_mnt_check.sv
rtl/bank/axl_replay_q.sv
rtl/bank/axl_atomic_alu.sv
rtl/bank/axl_atomic_unit.sv
rtl/bank/axl_bank_merge.sv
rtl/bank/axl_wmb.sv
rtl/bank/axl_bank_rspq.sv
rtl/bank/axl_bank_status.sv
rtl/bank/axl_bank_excl.sv
rtl/bank/axl_bank_mnt.sv
rtl/bank/axl_bank_land.sv
rtl/bank/axl_bank_pf_adm.sv
rtl/bank/axl_bank_s0.sv
rtl/bank/axl_bank_wb_share.sv
rtl/bank/axl_bank_s2.sv
rtl/bank/axl_bank_s3.sv
rtl/bank/axl_bank_arrays.sv
rtl/bank/axl_bank_s4.sv
rtl/bank/axl_bank_front.sv
rtl/bank/axl_bank_back.sv
rtl/bank/axl_bank_pwr.sv
rtl/bank/axl_bank.sv
dv/unit/bank/tb_axl_bank.sv
