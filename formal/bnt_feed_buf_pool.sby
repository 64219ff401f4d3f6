[tasks]
safety
cover

[options]
timeout 600
safety: mode prove
safety: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_verilog -sv -formal bnt_fv_assert.sv bnt_fv_assume.sv bnt_fv_cover.sv
safety: read_slang --ignore-assertions -D FORMAL --top bnt_feed_buf_pool_fv bnt_pkg.sv bnt_feed_pkg.sv bnt_feed_buf_pool.sv bnt_feed_buf_pool_props.sv bnt_feed_buf_pool_fv.sv
cover: read_slang --ignore-assertions -D FORMAL --top bnt_feed_buf_pool_fv -G FILL=1 bnt_pkg.sv bnt_feed_pkg.sv bnt_feed_buf_pool.sv bnt_feed_buf_pool_props.sv bnt_feed_buf_pool_fv.sv
prep -flatten -top bnt_feed_buf_pool_fv
memory_map
opt -fast
opt_clean -purge

[files]
rtl/bnt_pkg.sv
build/formal/pkg/bnt_feed_pkg.sv
rtl/feed/bnt_feed_buf_pool.sv
formal/bnt_fv_assert.sv
formal/bnt_fv_assume.sv
formal/bnt_fv_cover.sv
formal/bnt_feed_buf_pool_props.sv
formal/bnt_feed_buf_pool_fv.sv
