bind sbr_credit fv_credit_sva u_fv_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rx_locked   (i_rx_locked),
    .i_rx_token    (i_rx_token),
    .i_rx_rack     (i_rx_rack),
    .i_rx_rack_id  (i_rx_rack_id),
    .i_rx_rack_free(i_rx_rack_free),
    .i_flit_sent   (i_flit_sent),
    .i_marker_sent (i_marker_sent),
    .o_credit_ok   (o_credit_ok),
    .o_credits     (o_credits),
    .o_marker_req  (o_marker_req),
    .o_marker_id   (o_marker_id)
);
