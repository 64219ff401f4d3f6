rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
rtl/bnt_sram_1rw.sv
rtl/bnt_rf_1r1w.sv
rtl/feed/bnt_feed_pkg.sv
rtl/feed/bnt_feed_seq_pkg.sv
rtl/feed/bnt_feed_rx_parse.sv
rtl/feed/bnt_feed_rx_admit.sv
rtl/feed/bnt_feed_rx_align.sv
rtl/feed/bnt_feed_rx.sv
rtl/feed/bnt_feed_buf_pool.sv
rtl/feed/bnt_feed_buf_bank.sv
rtl/feed/bnt_feed_buf_walk.sv
rtl/feed/bnt_feed_buf.sv
rtl/feed/bnt_feed_seq_hold.sv
rtl/feed/bnt_feed_seq_timer.sv
rtl/feed/bnt_feed_seq_decide.sv
rtl/feed/bnt_feed_seq.sv
rtl/feed/bnt_feed_req.sv
rtl/feed/bnt_feed_out.sv
rtl/feed/bnt_feed_csr.sv
rtl/feed/bnt_feed.sv
