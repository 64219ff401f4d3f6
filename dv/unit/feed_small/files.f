rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
rtl/feed/bnt_feed_pkg.sv
rtl/feed/bnt_feed_req.sv
rtl/feed/bnt_feed_out.sv
rtl/feed/bnt_feed_csr.sv
dv/unit/feed_small/tb_feed_small.sv
