bind sbr_link_rx fv_link_rx_sva u_fv_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_line_bit_valid(bit_valid),
    .i_line_bit      (bit_value),
    .i_line_sync     (sync_mark),
    .i_line_violation(violation),
    .o_bit_write     (o_bit_write),
    .o_bit_index     (o_bit_index),
    .o_bit           (o_bit),
    .o_push          (o_push),
    .o_push_kind     (o_push_kind),
    .o_abort         (o_abort),
    .o_crc_error     (o_crc_error),
    .o_stomped       (o_stomped)
);
