bind sbr_router fv_router_sva u_fv_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_up_flit     (i_up_flit),
    .i_up_valid    (i_up_valid),
    .o_up_ready    (o_up_ready),
    .o_dn_flit     (o_dn_flit),
    .o_dn_valid    (o_dn_valid),
    .i_dn_ready    (i_dn_ready),
    .i_dn_tx_up    (i_dn_tx_up),
    .o_cmd_flit    (o_cmd_flit),
    .o_cmd_valid   (o_cmd_valid),
    .i_cmd_ready   (i_cmd_ready),
    .o_cmd_no_route(o_cmd_no_route)
);

bind sbr_resp_arb fv_resp_arb_sva u_fv_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_local_flit (i_local_flit),
    .i_local_valid(i_local_valid),
    .o_local_ready(o_local_ready),
    .i_fwd_flit   (i_fwd_flit),
    .i_fwd_valid  (i_fwd_valid),
    .o_fwd_ready  (o_fwd_ready),
    .o_up_flit    (o_up_flit),
    .o_up_valid   (o_up_valid),
    .i_up_ready   (i_up_ready)
);
