# SymbiYosys proofs of the common control cells (make formal): one task per harness of
# dv/formal. Every task is a k-induction proof (mode prove) with the depth given below: the
# base case checks every trace of that many cycles from reset, the induction step that no
# trace of that many cycles satisfying every assertion can end in a violation. A task passes
# only with both (status PASS); a failure, an undecided induction (UNKNOWN), a time-out or a
# missing solver fails the target. The cells are read with SYNTHESIS defined, so that their
# concurrent assertions (run by Verilator in the unit and top-level tests) are left out, and
# FORMAL, so that the harnesses state their properties as immediate assertions under their
# assumptions; without FORMAL the same properties are concurrent assertions, run in Verilator
# by the unit testbench dv/unit/formal/tb_axl_formal.sv.
[tasks]
rr_arb
wrr_arb
wrr_arb_live
fifo
fifo_ram
credit_cnt
skid
cdc_hs

[options]
mode prove
timeout 600
rr_arb: depth 4
wrr_arb: depth 6
wrr_arb_live: depth 6
fifo: depth 4
fifo_ram: depth 6
credit_cnt: depth 4
skid: depth 4
cdc_hs: depth 12
cdc_hs: multiclock on

[engines]
smtbmc yices

[script]
rr_arb: read_slang -D SYNTHESIS -D FORMAL -I . axl_ace_pkg.sv axl_pkg.sv axl_onehot_enc.sv axl_rr_arb.sv axl_rr_arb_fv.sv --top axl_rr_arb_fv
wrr_arb: read_slang -D SYNTHESIS -D FORMAL -I . axl_ace_pkg.sv axl_pkg.sv axl_onehot_enc.sv axl_wrr_arb.sv axl_wrr_arb_fv.sv --top axl_wrr_arb_fv
wrr_arb_live: read_slang -D SYNTHESIS -D FORMAL -G Live=1 -I . axl_ace_pkg.sv axl_pkg.sv axl_onehot_enc.sv axl_wrr_arb.sv axl_wrr_arb_fv.sv --top axl_wrr_arb_fv
fifo: read_slang -D SYNTHESIS -D FORMAL -I . axl_ace_pkg.sv axl_pkg.sv axl_fifo.sv axl_fifo_fv.sv --top axl_fifo_fv
fifo_ram: read_slang -D SYNTHESIS -D FORMAL -I . axl_ace_pkg.sv axl_pkg.sv axl_ram_1r1w.sv axl_fifo_ram.sv axl_fifo_ram_fv.sv --top axl_fifo_ram_fv
credit_cnt: read_slang -D SYNTHESIS -D FORMAL -I . axl_credit_cnt.sv axl_credit_cnt_fv.sv --top axl_credit_cnt_fv
skid: read_slang -D SYNTHESIS -D FORMAL -I . axl_skid.sv axl_skid_fv.sv --top axl_skid_fv
cdc_hs: read_slang -D SYNTHESIS -D FORMAL -I . axl_sync.sv axl_reset_sync.sv axl_cdc_hs.sv axl_cdc_hs_fv.sv --top axl_cdc_hs_fv
prep

[files]
rtl/pkg/axl_ace_pkg.sv
rtl/pkg/axl_pkg.sv
rtl/common/axl_assert.svh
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
