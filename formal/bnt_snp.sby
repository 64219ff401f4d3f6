[tasks]
safety
cover

[options]
timeout 600
safety: mode prove
safety: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_verilog -sv -formal bnt_fv_assert.sv bnt_fv_assume.sv bnt_fv_cover.sv
read_slang --ignore-assertions -D FORMAL --top bnt_snp_fv bnt_pkg.sv bnt_fifo.sv bnt_snp.sv bnt_snp_props.sv bnt_snp_fv.sv
prep -flatten -top bnt_snp_fv
memory_map
opt -fast
opt_clean -purge

[files]
rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_snp.sv
formal/bnt_fv_assert.sv
formal/bnt_fv_assume.sv
formal/bnt_fv_cover.sv
formal/bnt_snp_props.sv
formal/bnt_snp_fv.sv
