[tasks]
safety
cq2
progress
cover

[options]
timeout 600
~cover: mode prove
~cover: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_verilog -sv -formal bnt_fv_assert.sv bnt_fv_assume.sv bnt_fv_cover.sv
safety: read_slang --ignore-assertions -D FORMAL --top bnt_ord_fv bnt_pkg.sv bnt_fifo.sv bnt_rr_arb.sv bnt_ord_chain.sv bnt_ord_rlx.sv bnt_ord_cq.sv bnt_ord.sv bnt_ord_props.sv bnt_ord_fv.sv
cq2: read_slang --ignore-assertions -D FORMAL --top bnt_ord_fv -G CQD=2 bnt_pkg.sv bnt_fifo.sv bnt_rr_arb.sv bnt_ord_chain.sv bnt_ord_rlx.sv bnt_ord_cq.sv bnt_ord.sv bnt_ord_props.sv bnt_ord_fv.sv
cover: read_slang --ignore-assertions -D FORMAL --top bnt_ord_fv -G CQD=2 bnt_pkg.sv bnt_fifo.sv bnt_rr_arb.sv bnt_ord_chain.sv bnt_ord_rlx.sv bnt_ord_cq.sv bnt_ord.sv bnt_ord_props.sv bnt_ord_fv.sv
progress: read_slang --ignore-assertions -D FORMAL --top bnt_ord_fv -G PROGRESS=1 bnt_pkg.sv bnt_fifo.sv bnt_rr_arb.sv bnt_ord_chain.sv bnt_ord_rlx.sv bnt_ord_cq.sv bnt_ord.sv bnt_ord_props.sv bnt_ord_fv.sv
prep -flatten -top bnt_ord_fv
memory_map
opt -fast
opt_clean -purge

[files]
rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
rtl/bnt_ord_chain.sv
rtl/bnt_ord_rlx.sv
rtl/bnt_ord_cq.sv
rtl/bnt_ord.sv
formal/bnt_fv_assert.sv
formal/bnt_fv_assume.sv
formal/bnt_fv_cover.sv
formal/bnt_ord_props.sv
formal/bnt_ord_fv.sv
