rtl/feed/bnt_feed_pkg.sv
rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/feed/bnt_feed_rx_parse.sv
rtl/feed/bnt_feed_rx_admit.sv
rtl/feed/bnt_feed_rx_align.sv
rtl/feed/bnt_feed_rx.sv
dv/unit/feed_rx/tb_feed_rx.sv
