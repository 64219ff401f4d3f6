bind bnt_feed_seq bnt_feed_seq_props u_props (.*);
