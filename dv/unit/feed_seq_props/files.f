rtl/feed/bnt_feed_pkg.sv
rtl/feed/bnt_feed_seq_pkg.sv
rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
rtl/bnt_rf_1r1w.sv
rtl/feed/bnt_feed_seq_hold.sv
rtl/feed/bnt_feed_seq_timer.sv
rtl/feed/bnt_feed_seq_decide.sv
rtl/feed/bnt_feed_seq.sv
rtl/sim/fakeregfile_128x64.sv
formal/bnt_feed_seq_props.sv
formal/bnt_feed_seq_bind.sv
dv/unit/feed_seq/tb_feed_seq.sv
dv/unit/feed_seq_props/tb_feed_seq_props.sv
