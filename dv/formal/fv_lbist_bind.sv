bind sbr_lbist fv_lbist_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_fv_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pwr_good  (i_pwr_good),
    .i_wake_req  (i_wake_req),
    .i_ctl_sel   (i_ctl_sel),
    .i_dat_sel   (i_dat_sel),
    .i_seg_shift (i_seg_shift),
    .i_seg_update(i_seg_update),
    .o_dat_busy  (o_dat_busy),
    .o_test_mode (o_test_mode),
    .o_scan_en   (o_scan_en),
    .o_clk_en    (o_clk_en),
    .o_chain_si  (o_chain_si),
    .i_state     (u_seq.state_r),
    .i_ctl_reg   (u_ctrl.shift_r),
    .i_cfg       (cfg),
    .i_mask      (mask),
    .i_gen       (u_gen.gen_r)
);
