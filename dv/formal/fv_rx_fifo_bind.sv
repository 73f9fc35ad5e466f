bind sbr_rx_fifo fv_rx_fifo_sva #(
    .DEPTH(DEPTH)
) u_fv_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_bit_write (i_bit_write),
    .i_bit_index (i_bit_index),
    .i_bit       (i_bit),
    .i_push      (i_push),
    .i_push_kind (i_push_kind),
    .i_abort     (i_abort),
    .o_full      (o_full),
    .o_flit      (o_flit),
    .o_valid     (o_valid),
    .i_ready     (i_ready),
    .o_count     (o_count),
    .o_slot_freed(o_slot_freed)
);
