[tasks]
safety
cover

[options]
timeout 600
safety: mode bmc
safety: depth 9
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_verilog -sv -formal bnt_fv_assert.sv bnt_fv_assume.sv bnt_fv_cover.sv
read_slang --ignore-assertions -D FORMAL --top bnt_feed_seq_fv bnt_pkg.sv bnt_feed_pkg.sv bnt_feed_seq_pkg.sv bnt_fifo.sv bnt_rr_arb.sv fakeregfile_128x64.sv bnt_rf_1r1w.sv bnt_feed_seq_hold.sv bnt_feed_seq_timer.sv bnt_feed_seq_decide.sv bnt_feed_seq.sv bnt_feed_seq_props.sv bnt_feed_seq_fv.sv
prep -flatten -top bnt_feed_seq_fv
memory_map
opt -fast
opt_clean -purge

[files]
rtl/bnt_pkg.sv
build/formal/pkg/bnt_feed_pkg.sv
rtl/feed/bnt_feed_seq_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
formal/fakeregfile_128x64.sv
rtl/bnt_rf_1r1w.sv
rtl/feed/bnt_feed_seq_hold.sv
rtl/feed/bnt_feed_seq_timer.sv
rtl/feed/bnt_feed_seq_decide.sv
rtl/feed/bnt_feed_seq.sv
formal/bnt_fv_assert.sv
formal/bnt_fv_assume.sv
formal/bnt_fv_cover.sv
formal/bnt_feed_seq_props.sv
formal/bnt_feed_seq_fv.sv
