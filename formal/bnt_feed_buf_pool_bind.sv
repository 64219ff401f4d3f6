bind bnt_feed_buf_pool bnt_feed_buf_pool_props u_props (.*);
