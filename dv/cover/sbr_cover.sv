// cover points of the test plan, bound into the design and read from the coverage database.
// Labelled cover properties stand in for covergroups, because the open simulator
// samples every instance of a covergroup from the same one instance.

module sbr_cover_top
  import sbr_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic  [3:0] i_hub_id,
    input flit_t       i_up_flit,
    input logic        i_up_valid,
    input logic        i_up_ready,
    input logic        i_flit_moved,
    input logic        i_psel
);
  localparam int unsigned QUIET_CYCLES = 512;

  rsp_hdr_t                             header;
  rsp_code_e                            code;
  logic                                 header_seen;
  logic                                 rst_n_r;
  logic      [$clog2(QUIET_CYCLES)-1:0] recent_r;
  logic                                 reset_busy;
  logic                                 first_access;

  assign header = rsp_hdr_t'(i_up_flit.data);
  assign code = rsp_code_e'(header.code);
  assign header_seen = i_rst_n && i_up_valid && i_up_ready && (i_up_flit.kind == KIND_HEAD);

  // a flit moved on one of the hub streams within the last two flit times
  always_ff @(posedge i_clk) begin
    rst_n_r  <= i_rst_n;
    recent_r <= i_flit_moved ? '1 : (recent_r != '0) ? recent_r - 1'b1 : '0;
  end

  assign reset_busy   = rst_n_r && !i_rst_n && (recent_r != '0);
  assign first_access = !rst_n_r && i_rst_n && i_psel;

  // response codes leaving upstream
  c_rsp_ok :
  cover property (@(posedge i_clk) header_seen && code == RSP_OK);
  c_rsp_seq_err :
  cover property (@(posedge i_clk) header_seen && code == RSP_SEQ_ERR);
  c_rsp_busy :
  cover property (@(posedge i_clk) header_seen && code == RSP_BUSY);
  c_rsp_aborted :
  cover property (@(posedge i_clk) header_seen && code == RSP_ABORTED);
  c_rsp_no_route :
  cover property (@(posedge i_clk) header_seen && code == RSP_NO_ROUTE);
  c_rsp_bad_opcode :
  cover property (@(posedge i_clk) header_seen && code == RSP_BAD_OPCODE);
  c_rsp_bad_len :
  cover property (@(posedge i_clk) header_seen && code == RSP_BAD_LEN);
  c_rsp_bad_addr :
  cover property (@(posedge i_clk) header_seen && code == RSP_BAD_ADDR);
  c_rsp_not_ready :
  cover property (@(posedge i_clk) header_seen && code == RSP_NOT_READY);
  c_rsp_no_power :
  cover property (@(posedge i_clk) header_seen && code == RSP_NO_POWER);
  c_rsp_refused :
  cover property (@(posedge i_clk) header_seen && code == RSP_REFUSED);

  // the chain testbench numbers its hubs 1 to 3
  c_reset_busy_hub1 :
  cover property (@(posedge i_clk) reset_busy && i_hub_id == 4'd1);
  c_reset_busy_hub2 :
  cover property (@(posedge i_clk) reset_busy && i_hub_id == 4'd2);
  c_reset_busy_hub3 :
  cover property (@(posedge i_clk) reset_busy && i_hub_id == 4'd3);
  c_first_access_hub1 :
  cover property (@(posedge i_clk) first_access && i_hub_id == 4'd1);
  c_first_access_hub2 :
  cover property (@(posedge i_clk) first_access && i_hub_id == 4'd2);
  c_first_access_hub3 :
  cover property (@(posedge i_clk) first_access && i_hub_id == 4'd3);
endmodule

module sbr_cover_rx
  import sbr_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_locked,
    input logic      i_symbol,
    input sym_info_t i_info
);
  logic seen;
  logic rack;

  assign seen = i_rst_n && i_locked && i_symbol;
  assign rack = i_info[INFO_BITS-1] && (i_info[RACK_FREE_W-1:0] <= RACK_FREE_W'(BUF_DEPTH));

  c_sym_idle :
  cover property (@(posedge i_clk) seen && i_info == SYM_IDLE);
  c_sym_start :
  cover property (@(posedge i_clk) seen && i_info == SYM_START);
  c_sym_end :
  cover property (@(posedge i_clk) seen && i_info == SYM_END);
  c_sym_abort :
  cover property (@(posedge i_clk) seen && i_info == SYM_ABORT);
  c_sym_resync0 :
  cover property (@(posedge i_clk) seen && i_info == SYM_RESYNC0);
  c_sym_resync1 :
  cover property (@(posedge i_clk) seen && i_info == SYM_RESYNC1);
  c_sym_token :
  cover property (@(posedge i_clk) seen && i_info == SYM_TOKEN);
  c_sym_rreq :
  cover property (@(posedge i_clk) seen && i_info == SYM_RREQ);
  c_sym_xoff :
  cover property (@(posedge i_clk) seen && i_info == SYM_XOFF);
  c_sym_xon :
  cover property (@(posedge i_clk) seen && i_info == SYM_XON);
  c_sym_rack_id0 :
  cover property (@(posedge i_clk) seen && rack && !i_info[RACK_ID_BIT]);
  c_sym_rack_id1 :
  cover property (@(posedge i_clk) seen && rack && i_info[RACK_ID_BIT]);
endmodule

module sbr_cover_credit (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_locked,
    input logic i_rx_xoff,
    input logic i_rx_xon,
    input logic i_rx_rreq,
    input logic i_frame_error,
    input logic i_flit_sent,
    input logic i_packet_sent,
    input logic i_up,
    input logic i_stop,
    input logic i_marker_req,
    input logic i_every_16th,
    input logic i_timer_done,
    input logic i_waiting,
    input logic i_again,
    input logic i_rack_match
);
  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_PACKETS  = 3'd1,
    CAUSE_FRAME    = 3'd2,
    CAUSE_RREQ     = 3'd3,
    CAUSE_STARVE   = 3'd4,
    CAUSE_TRAINING = 3'd5,
    CAUSE_RETRY    = 3'd6,
    CAUSE_QUEUED   = 3'd7
  } cause_e;

  cause_e cause;
  cause_e cause_r;
  logic   marker_req_r;
  logic   marker_rise;
  logic   in_packet_r;
  logic   xoff_seen;
  logic   stop_r;
  logic   xon_r;

  // a marker request rises in the cycle after its cause
  always_comb begin
    cause = CAUSE_NONE;
    if (i_waiting && i_rack_match && (i_again || i_every_16th || i_frame_error || i_rx_rreq))
      cause = CAUSE_QUEUED;
    else if (i_waiting && i_timer_done) cause = CAUSE_RETRY;
    else if (!i_waiting && !i_up) cause = CAUSE_TRAINING;
    else if (!i_waiting && i_every_16th) cause = CAUSE_PACKETS;
    else if (!i_waiting && i_frame_error) cause = CAUSE_FRAME;
    else if (!i_waiting && i_rx_rreq) cause = CAUSE_RREQ;
    else if (!i_waiting && i_timer_done) cause = CAUSE_STARVE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_r      <= CAUSE_NONE;
      marker_req_r <= 1'b0;
      in_packet_r  <= 1'b0;
      stop_r       <= 1'b0;
      xon_r        <= 1'b0;
    end else begin
      cause_r      <= cause;
      marker_req_r <= i_marker_req;
      stop_r       <= i_stop;
      xon_r        <= i_rx_xon;
      if (i_packet_sent || !i_rx_locked) in_packet_r <= 1'b0;
      else if (i_flit_sent) in_packet_r <= 1'b1;
    end
  end

  assign marker_rise = i_rst_n && i_marker_req && !marker_req_r;
  assign xoff_seen   = i_rst_n && i_rx_locked && i_rx_xoff;

  // resync by trigger
  c_resync_packets :
  cover property (@(posedge i_clk) marker_rise && cause_r == CAUSE_PACKETS);
  c_resync_frame_error :
  cover property (@(posedge i_clk) marker_rise && cause_r == CAUSE_FRAME);
  c_resync_rreq :
  cover property (@(posedge i_clk) marker_rise && cause_r == CAUSE_RREQ);
  c_resync_starvation :
  cover property (@(posedge i_clk) marker_rise && cause_r == CAUSE_STARVE);
  c_resync_training :
  cover property (@(posedge i_clk) marker_rise && cause_r == CAUSE_TRAINING);
  c_resync_retry :
  cover property (@(posedge i_clk) marker_rise && cause_r == CAUSE_RETRY);
  c_resync_queued :
  cover property (@(posedge i_clk) marker_rise && cause_r == CAUSE_QUEUED);

  // stop and start at the sender
  c_xoff_mid_packet :
  cover property (@(posedge i_clk) xoff_seen && !i_packet_sent && (in_packet_r || i_flit_sent));
  c_xoff_at_packet_end :
  cover property (@(posedge i_clk) xoff_seen && i_packet_sent);
  c_xoff_between_packets :
  cover property (@(posedge i_clk) xoff_seen && !i_packet_sent && !in_packet_r && !i_flit_sent);
  c_stop_lease_expired :
  cover property (@(posedge i_clk) i_rst_n && stop_r && !i_stop && !xon_r && i_rx_locked);
endmodule

module sbr_cover_fifo (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_push,
    input logic i_retag,
    input logic i_read_entry,
    input logic i_pending
);
  logic abort_seen;

  assign abort_seen = i_rst_n && i_abort;

  // bad end of an aborted packet
  c_abort_retag :
  cover property (@(posedge i_clk) abort_seen && i_retag);
  c_abort_retag_push :
  cover property (@(posedge i_clk) abort_seen && i_retag && i_push);
  c_abort_pending :
  cover property (@(posedge i_clk) abort_seen && !i_retag && !i_read_entry);
  c_abort_pending_last_leaving :
  cover property (@(posedge i_clk) abort_seen && !i_retag && i_read_entry);
  c_abort_while_pending :
  cover property (@(posedge i_clk) abort_seen && i_pending);
endmodule

bind sbr_top sbr_cover_top u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hub_id(HUB_ID),
    .i_up_flit(up_tx_flit),
    .i_up_valid(up_tx_valid),
    .i_up_ready(up_tx_ready),
    .i_flit_moved((up_rx_valid && up_rx_ready) || (up_tx_valid && up_tx_ready) ||
                  (dn_rx_valid && dn_rx_ready) || (dn_tx_valid && dn_tx_ready)),
    .i_psel(i_psel)
);

bind sbr_link_rx sbr_cover_rx u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_locked(o_locked),
    .i_symbol(valid_symbol),
    .i_info  (info)
);

bind sbr_credit sbr_cover_credit u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_rx_locked  (i_rx_locked),
    .i_rx_xoff    (i_rx_xoff),
    .i_rx_xon     (i_rx_xon),
    .i_rx_rreq    (i_rx_rreq),
    .i_frame_error(i_frame_error),
    .i_flit_sent  (i_flit_sent),
    .i_packet_sent(i_packet_sent),
    .i_up         (o_up),
    .i_stop       (o_stop),
    .i_marker_req (o_marker_req),
    .i_every_16th (every_16th),
    .i_timer_done (timer_done),
    .i_waiting    (waiting_r),
    .i_again      (again_r),
    .i_rack_match (rack_match)
);

bind sbr_rx_fifo sbr_cover_fifo u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_abort     (i_abort),
    .i_push      (i_push),
    .i_retag     (retag),
    .i_read_entry(read_entry),
    .i_pending   (pending_r)
);
