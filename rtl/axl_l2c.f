+incdir+rtl/common
rtl/pkg/axl_ace_pkg.sv
rtl/pkg/axl_pkg.sv
rtl/pkg/axl_snoop_pkg.sv
rtl/pf/axl_list_pf_pkg.sv
rtl/bw/axl_bw_pkg.sv
rtl/pwr/axl_pwr_pkg.sv
rtl/common/axl_fifo.sv
rtl/common/axl_fifo_ram.sv
rtl/common/axl_skid.sv
rtl/common/axl_rr_arb.sv
rtl/common/axl_wrr_arb.sv
rtl/common/axl_credit_cnt.sv
rtl/common/axl_onehot_enc.sv
rtl/common/axl_prio_enc.sv
rtl/common/axl_popcount.sv
rtl/common/axl_secded_enc.sv
rtl/common/axl_secded_dec.sv
rtl/common/axl_ram_sp.sv
rtl/common/axl_ram_1r1w.sv
rtl/common/axl_clk_gate.sv
rtl/common/axl_sync.sv
rtl/common/axl_reset_sync.sv
rtl/common/axl_cdc_hs.sv
rtl/xbar/axl_bank_hash.sv
rtl/xbar/axl_line_addr.sv
rtl/xbar/axl_req_xbar_voq.sv
rtl/xbar/axl_req_xbar_wdata.sv
rtl/xbar/axl_req_xbar.sv
rtl/xbar/axl_resp_xbar.sv
rtl/port/axl_port_apdec.sv
rtl/port/axl_port_split.sv
rtl/port/axl_port_issue.sv
rtl/port/axl_port_rob.sv
rtl/port/axl_port_atop.sv
rtl/port/axl_port_excl_rule.sv
rtl/port/axl_port_excl.sv
rtl/port/axl_port_inbuf.sv
rtl/port/axl_port_rd.sv
rtl/port/axl_port_wtrk.sv
rtl/port/axl_port_wlb.sv
rtl/port/axl_port_lq.sv
rtl/port/axl_port_wr.sv
rtl/port/axl_port_fe.sv
rtl/bank/axl_bank_pkg.sv
rtl/bw/axl_bw_prio.sv
rtl/bw/axl_bw_sum.sv
rtl/bw/axl_bw_reg.sv
rtl/bank/axl_bank_bw.sv
rtl/bank/axl_mshr_line.sv
rtl/bank/axl_mshr_byp.sv
rtl/bank/axl_mshr_refill.sv
rtl/bank/axl_mshr_file.sv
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
rtl/mem/axl_mem_rd_path.sv
rtl/mem/axl_mem_wr_path.sv
rtl/mem/axl_mem_mgr.sv
rtl/ecc/axl_err_log.sv
rtl/ecc/axl_scrubber.sv
rtl/maint/axl_part_ctrl_track.sv
rtl/maint/axl_part_ctrl.sv
rtl/pf/axl_pf_intake.sv
rtl/pf/axl_pf_filter.sv
rtl/pf/axl_pf_lru.sv
rtl/pf/axl_pf_slot.sv
rtl/pf/axl_pf_issue.sv
rtl/pf/axl_pf_table.sv
rtl/pf/axl_prefetcher.sv
rtl/pf/axl_list_pf_window.sv
rtl/pf/axl_list_pf_pack.sv
rtl/pf/axl_list_pf_reader.sv
rtl/pf/axl_list_pf_ctx.sv
rtl/pf/axl_list_pf_issue.sv
rtl/pf/axl_list_pf_req.sv
rtl/pf/axl_list_pf.sv
rtl/pf/axl_pf_merge.sv
rtl/regs/axl_regs_pkg.sv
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
rtl/maint/axl_maint_engine_walk.sv
rtl/maint/axl_maint_engine.sv
rtl/pwr/axl_pwr_way.sv
rtl/pwr/axl_pwr_ctrl.sv
rtl/spare/axl_bank_xmap.sv
rtl/spare/axl_fuse_sample.sv
rtl/spare/axl_bank_map.sv
rtl/top/axl_l2c_ports.sv
rtl/top/axl_l2c_mports.sv
rtl/top/axl_l2c_pf.sv
rtl/top/axl_l2c_banks.sv
rtl/top/axl_l2c_ctrl.sv
rtl/top/axl_l2c.sv
