rtl/feed/bnt_feed_pkg.sv
rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_sram_1rw.sv
rtl/feed/bnt_feed_buf_pool.sv
rtl/feed/bnt_feed_buf_walk.sv
rtl/feed/bnt_feed_buf_bank.sv
rtl/feed/bnt_feed_buf.sv
rtl/sim/fakeram7_256x256.sv
formal/bnt_feed_buf_pool_props.sv
formal/bnt_feed_buf_pool_bind.sv
dv/unit/feed_buf/tb_feed_buf.sv
dv/unit/feed_buf_props/tb_feed_buf_props.sv
