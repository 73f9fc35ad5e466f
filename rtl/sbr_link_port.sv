module sbr_link_port
  import sbr_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_rx,
    output logic           o_tx,
    output flit_t          o_rx_flit,
    output logic           o_rx_valid,
    input  logic           i_rx_ready,
    input  flit_t          i_tx_flit,
    input  logic           i_tx_valid,
    output logic           o_tx_ready,
    input  logic           i_stop_req,
    input  logic           i_counters_clear,
    output link_state_t    o_state,
    output link_counters_t o_counters,
    output logic           o_link_event
);

  localparam int unsigned FLIT_INDEX_W = $clog2(FLIT_W);

  // receive path
  logic                              bit_write;
  logic           [FLIT_INDEX_W-1:0] bit_index;
  logic                              flit_bit;
  logic                              push;
  flit_kind_e                        push_kind;
  logic                              abort;
  logic                              buffer_full;
  logic                              token_return;
  logic                              rx_token;
  logic                              rx_rreq;
  logic                              rx_xoff;
  logic                              rx_xon;
  logic                              rx_resync;
  logic                              rx_resync_id;
  logic                              rx_rack;
  logic                              rx_rack_id;
  logic           [ RACK_FREE_W-1:0] rx_rack_free;
  logic                              frame_error;
  logic                              crc_error;
  logic                              stomped;
  logic                              locked;
  logic           [    CREDIT_W-1:0] occupancy;
  logic                              slot_freed;

  // send path
  logic                              up;
  logic           [    CREDIT_W-1:0] credits;
  logic                              credit_ok;
  logic                              stop;
  logic                              marker_req;
  logic                              marker_id;
  logic                              marker_sent;
  logic                              insert_valid;
  sym_info_t                         insert_info;
  logic                              insert_sent;
  logic                              flit_sent;
  logic                              packet_sent;
  logic                              credit_wait;

  link_counters_t                    counters_r;

  sbr_link_rx u_link_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx          (i_rx),
      .o_bit_write   (bit_write),
      .o_bit_index   (bit_index),
      .o_bit         (flit_bit),
      .o_push        (push),
      .o_push_kind   (push_kind),
      .o_abort       (abort),
      .i_buf_full    (buffer_full),
      .o_token_return(token_return),
      .o_rx_token    (rx_token),
      .o_rx_rreq     (rx_rreq),
      .o_rx_xoff     (rx_xoff),
      .o_rx_xon      (rx_xon),
      .o_rx_resync   (rx_resync),
      .o_rx_resync_id(rx_resync_id),
      .o_rx_rack     (rx_rack),
      .o_rx_rack_id  (rx_rack_id),
      .o_rx_rack_free(rx_rack_free),
      .o_frame_error (frame_error),
      .o_crc_error   (crc_error),
      .o_stomped     (stomped),
      .o_locked      (locked)
  );

  sbr_rx_fifo u_rx_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bit_write (bit_write),
      .i_bit_index (bit_index),
      .i_bit       (flit_bit),
      .i_push      (push),
      .i_push_kind (push_kind),
      .i_abort     (abort),
      .o_full      (buffer_full),
      .o_flit      (o_rx_flit),
      .o_valid     (o_rx_valid),
      .i_ready     (i_rx_ready),
      .o_count     (occupancy),
      .o_slot_freed(slot_freed)
  );

  sbr_credit u_credit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_locked   (locked),
      .i_rx_token    (rx_token),
      .i_rx_rreq     (rx_rreq),
      .i_rx_xoff     (rx_xoff),
      .i_rx_xon      (rx_xon),
      .i_rx_resync   (rx_resync),
      .i_rx_resync_id(rx_resync_id),
      .i_rx_rack     (rx_rack),
      .i_rx_rack_id  (rx_rack_id),
      .i_rx_rack_free(rx_rack_free),
      .i_frame_error (frame_error),
      .i_token_return(token_return),
      .i_slot_freed  (slot_freed),
      .i_occupancy   (occupancy),
      .i_stop_req    (i_stop_req),
      .i_flit_sent   (flit_sent),
      .i_packet_sent (packet_sent),
      .i_marker_sent (marker_sent),
      .i_insert_sent (insert_sent),
      .i_credit_wait (credit_wait),
      .o_up          (up),
      .o_credits     (credits),
      .o_credit_ok   (credit_ok),
      .o_stop        (stop),
      .o_marker_req  (marker_req),
      .o_marker_id   (marker_id),
      .o_insert_valid(insert_valid),
      .o_insert_info (insert_info)
  );

  sbr_link_tx u_link_tx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flit        (i_tx_flit),
      .i_valid       (i_tx_valid),
      .o_ready       (o_tx_ready),
      .i_up          (up),
      .i_credit_ok   (credit_ok),
      .i_stop        (stop),
      .i_marker_req  (marker_req),
      .i_marker_id   (marker_id),
      .o_marker_sent (marker_sent),
      .i_insert_valid(insert_valid),
      .i_insert_info (insert_info),
      .o_insert_sent (insert_sent),
      .o_flit_sent   (flit_sent),
      .o_packet_sent (packet_sent),
      .o_credit_wait (credit_wait),
      .o_tx          (o_tx)
  );

  // error counters; a clear in the same cycle as an event leaves a count of one
  function automatic logic [7:0] count_event(logic [7:0] value, logic clear, logic event_seen);
    if (clear) begin
      return {7'd0, event_seen};
    end
    return (event_seen && value != 8'hff) ? value + 8'd1 : value;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counters_r <= '0;
    end else begin
      counters_r.crc_errors <= count_event(counters_r.crc_errors, i_counters_clear, crc_error);
      counters_r.stomped <= count_event(counters_r.stomped, i_counters_clear, stomped);
      counters_r.frame_errors <= count_event(
          counters_r.frame_errors, i_counters_clear, frame_error
      );
    end
  end

  assign o_counters = counters_r;
  assign o_link_event = crc_error || stomped || frame_error;

  assign o_state = '{rx_locked: locked, tx_up: up, credits: credits};

`ifndef SYNTHESIS
  a_state_down_no_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_state.tx_up |-> o_state.credits == '0);

  a_tx_up_needs_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_state.tx_up |-> $past(locked));
`endif

endmodule
