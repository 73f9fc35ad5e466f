bind sbr_iae_shift fv_iae_shift_sva #(
    .NUM_SEGS(NUM_SEGS)
) u_fv_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (i_start),
    .i_start_bank   (i_start_bank),
    .i_start_seg    (i_start_seg),
    .i_start_length (i_start_length),
    .i_start_capture(i_start_capture),
    .i_stop         (i_stop),
    .o_busy         (o_busy),
    .o_bank         (o_bank),
    .o_last_chunk   (o_last_chunk),
    .o_done         (o_done),
    .o_abort        (o_abort),
    .o_ram_req      (o_ram_req),
    .o_ram_we       (o_ram_we),
    .o_ram_addr     (o_ram_addr),
    .o_ram_wdata    (o_ram_wdata),
    .i_ram_rdata    (i_ram_rdata),
    .o_seg_sel      (o_seg_sel),
    .o_seg_capture  (o_seg_capture),
    .o_seg_shift    (o_seg_shift),
    .o_seg_update   (o_seg_update),
    .o_seg_tdi      (o_seg_tdi),
    .i_seg_tdo      (i_seg_tdo)
);
