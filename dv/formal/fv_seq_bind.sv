bind sbr_seq fv_seq_sva #(
    .NUM_MEMS(NUM_MEMS)
) u_fv_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wake_req    (i_wake_req),
    .i_pwr_good    (i_pwr_good),
    .o_wake_ack    (o_wake_ack),
    .o_mem_ready   (o_mem_ready),
    .o_running     (o_running),
    .o_record_write(o_record_write),
    .o_record_copy (o_record_copy),
    .o_stop        (o_stop),
    .o_timeout     (o_timeout),
    .o_clear       (o_clear),
    .o_chain_start (o_chain_start),
    .o_chain_mode  (o_chain_mode),
    .i_bist_busy   (i_bist_busy),
    .i_chain_busy  (i_chain_busy),
    .i_live_state  (i_live_state)
);
