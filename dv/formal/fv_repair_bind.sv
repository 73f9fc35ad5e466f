bind sbr_repair fv_repair_sva #(
    .NUM_MEMS    (NUM_MEMS),
    .ADDR_W      (ADDR_W),
    .MEM_COL_BITS(MEM_COL_BITS)
) u_fv_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_stop        (i_stop),
    .i_timeout     (i_timeout),
    .i_record_state(i_record_state),
    .i_record_row  (i_record_row),
    .i_chain_start (i_chain_start),
    .i_chain_mode  (i_chain_mode),
    .o_chain_busy  (o_chain_busy),
    .o_chain_done  (o_chain_done),
    .o_chain_ok    (o_chain_ok),
    .o_live_state  (o_live_state),
    .o_live_row    (o_live_row),
    .o_rep_shift   (o_rep_shift),
    .o_rep_sdi     (o_rep_sdi),
    .o_rep_update  (o_rep_update),
    .i_rep_sdo     (i_rep_sdo)
);
