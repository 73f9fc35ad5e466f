bind sbr_link_tx fv_link_tx_sva u_fv_sva (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flit  (i_flit),
    .i_valid (i_valid),
    .o_ready (o_ready),
    .i_up    (i_up),
    .i_next  (next),
    .i_first (pair_r[1]),
    .i_second(pair_r[0])
);
