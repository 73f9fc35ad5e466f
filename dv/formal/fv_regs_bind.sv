bind sbr_regs fv_regs_sva #(
    .NUM_MEMS(NUM_MEMS)
) u_fv_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_pkt_req       (i_pkt_req),
    .i_apb_req       (i_apb_req),
    .i_link_event    (i_link_event),
    .i_irq_events    (i_irq_events),
    .i_record_load   (i_record_load),
    .o_up_stop_req   (o_up_stop_req),
    .o_dn_stop_req   (o_dn_stop_req),
    .o_counters_clear(o_counters_clear),
    .o_boot_reload   (o_boot_reload),
    .o_start_run     (o_start_run),
    .o_bg_solid      (o_bg_solid),
    .o_bg_checker    (o_bg_checker),
    .o_wdog_exp      (o_wdog_exp),
    .o_march_len     (o_march_len),
    .o_march         (o_march),
    .o_record_state  (o_record_state),
    .o_record_row    (o_record_row),
    .irq_status_r    (irq_status_r),
    .irq_enable_r    (irq_enable_r)
);
