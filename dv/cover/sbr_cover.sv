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
    .i_retag     (i_abort && count_nxt != '0),
    .i_read_entry(read_entry),
    .i_pending   (pending_r)
);

module sbr_cover_cmd
  import sbr_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input flit_t     i_cmd_flit,
    input logic      i_cmd_valid,
    input logic      o_cmd_ready,
    input logic      o_rsp_valid,
    input logic      i_rsp_ready,
    input rsp_code_e o_rsp_code
);
  cmd_hdr_t header;
  opcode_e  opcode_r;
  logic     answer;
  logic     load;
  logic     commit;
  logic     read;

  assign header = cmd_hdr_t'(i_cmd_flit.data);
  assign answer = i_rst_n && o_rsp_valid && i_rsp_ready;

  // the engine answers one command at a time, so a response belongs to the last header taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opcode_r <= OP_PING;
    end else if (i_cmd_valid && o_cmd_ready && i_cmd_flit.kind == KIND_HEAD) begin
      opcode_r <= opcode_e'(header.opcode);
    end
  end

  assign load   = answer && opcode_r == OP_SHIFT_LOAD;
  assign commit = answer && opcode_r == OP_SHIFT_COMMIT;
  assign read   = answer && opcode_r == OP_SHIFT_READ;

  // response codes of the shift commands
  c_load_ok :
  cover property (@(posedge i_clk) load && o_rsp_code == RSP_OK);
  c_load_busy :
  cover property (@(posedge i_clk) load && o_rsp_code == RSP_BUSY);
  c_load_bad_len :
  cover property (@(posedge i_clk) load && o_rsp_code == RSP_BAD_LEN);
  c_commit_ok :
  cover property (@(posedge i_clk) commit && o_rsp_code == RSP_OK);
  c_commit_seq_err :
  cover property (@(posedge i_clk) commit && o_rsp_code == RSP_SEQ_ERR);
  c_commit_busy :
  cover property (@(posedge i_clk) commit && o_rsp_code == RSP_BUSY);
  c_commit_bad_addr :
  cover property (@(posedge i_clk) commit && o_rsp_code == RSP_BAD_ADDR);
  c_commit_bad_len :
  cover property (@(posedge i_clk) commit && o_rsp_code == RSP_BAD_LEN);
  c_commit_no_power :
  cover property (@(posedge i_clk) commit && o_rsp_code == RSP_NO_POWER);
  c_commit_not_ready :
  cover property (@(posedge i_clk) commit && o_rsp_code == RSP_NOT_READY);
  c_read_ok :
  cover property (@(posedge i_clk) read && o_rsp_code == RSP_OK);
  c_read_busy :
  cover property (@(posedge i_clk) read && o_rsp_code == RSP_BUSY);
  c_read_aborted :
  cover property (@(posedge i_clk) read && o_rsp_code == RSP_ABORTED);
  c_read_not_ready :
  cover property (@(posedge i_clk) read && o_rsp_code == RSP_NOT_READY);
  c_read_bad_len :
  cover property (@(posedge i_clk) read && o_rsp_code == RSP_BAD_LEN);
endmodule

module sbr_cover_shift
  import sbr_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_start,
    input logic                   i_start_bank,
    input logic [SHIFT_LEN_W-1:0] i_start_length,
    input logic                   i_start_capture,
    input logic                   i_stop,
    input logic                   o_busy,
    input logic                   o_seg_shift,
    input logic                   o_seg_capture,
    input logic                   o_abort
);
  logic start;
  logic shifted_r;

  assign start = i_rst_n && i_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) shifted_r <= 1'b0;
    else if (o_seg_shift) shifted_r <= 1'b1;
  end

  // commit lengths at word and chunk boundaries
  c_length_1 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd1);
  c_length_31 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd31);
  c_length_32 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd32);
  c_length_33 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd33);
  c_length_255 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd255);
  c_length_256 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd256);
  c_length_257 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd257);
  c_length_4095 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd4095);
  c_length_4096 :
  cover property (@(posedge i_clk) start && i_start_length == 13'd4096);
  c_commit_bank0_capture :
  cover property (@(posedge i_clk) start && !i_start_bank && i_start_capture);
  c_commit_bank1_capture :
  cover property (@(posedge i_clk) start && i_start_bank && i_start_capture);

  // stops
  c_stop_before_shift :
  cover property (@(posedge i_clk) i_rst_n && i_stop && o_busy && !shifted_r && !o_seg_shift);
  c_stop_mid_shift :
  cover property (@(posedge i_clk) i_rst_n && i_stop && o_seg_shift);
  c_stop_at_capture :
  cover property (@(posedge i_clk) i_rst_n && i_stop && o_seg_capture);
  c_abort :
  cover property (@(posedge i_clk) i_rst_n && o_abort);
endmodule

module sbr_cover_seq
  import sbr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_start_run,
    input logic                    o_mem_ready,
    input logic                    o_running,
    input logic                    o_stop,
    input logic                    o_timeout,
    input logic [SEQ_STATUS_W-1:0] o_status,
    input logic [       IRQ_W-1:0] o_irq_events
);
  seq_state_e state;
  logic       fallback_r;

  assign state = seq_state_e'(o_status[2:0]);

  always_ff @(posedge i_clk) begin
    fallback_r <= o_status[SEQ_STATUS_FALLBACK];
  end

  // sequencer states
  c_seq_idle :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_IDLE);
  c_seq_chain_clear :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_CHAIN_CLEAR);
  c_seq_first_pass :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_FIRST_PASS);
  c_seq_repair_chain :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_REPAIR_CHAIN);
  c_seq_rerun :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_RERUN);
  c_seq_reload :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_RELOAD);
  c_seq_ready :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_READY);
  c_seq_stopping :
  cover property (@(posedge i_clk) i_rst_n && state == SEQ_STOPPING);

  // special outcomes
  c_chain_fail_clear :
  cover property (@(posedge i_clk) i_rst_n && o_irq_events[IRQ_CHAIN] && state == SEQ_CHAIN_CLEAR);
  c_chain_fail_repair :
  cover property (@(posedge i_clk) i_rst_n && o_irq_events[IRQ_CHAIN] && state == SEQ_REPAIR_CHAIN);
  c_chain_fail_reload :
  cover property (@(posedge i_clk) i_rst_n && o_irq_events[IRQ_CHAIN] && state == SEQ_RELOAD);
  c_reload_fallback :
  cover property (@(posedge i_clk) i_rst_n && o_status[SEQ_STATUS_FALLBACK] && !fallback_r);
  c_watchdog_expiry :
  cover property (@(posedge i_clk) i_rst_n && o_timeout);
  c_power_off_running :
  cover property (@(posedge i_clk) i_rst_n && o_stop && o_running);
  c_stop_twice :
  cover property (@(posedge i_clk) i_rst_n && o_stop ##1 o_stop);
  c_start_bit_rerun :
  cover property (@(posedge i_clk) i_rst_n && i_start_run && o_mem_ready);
endmodule

bind sbr_iae_cmd sbr_cover_cmd u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cmd_flit (i_cmd_flit),
    .i_cmd_valid(i_cmd_valid),
    .o_cmd_ready(o_cmd_ready),
    .o_rsp_valid(o_rsp_valid),
    .i_rsp_ready(i_rsp_ready),
    .o_rsp_code (o_rsp_code)
);

bind sbr_iae_shift sbr_cover_shift u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (i_start),
    .i_start_bank   (i_start_bank),
    .i_start_length (i_start_length),
    .i_start_capture(i_start_capture),
    .i_stop         (i_stop),
    .o_busy         (o_busy),
    .o_seg_shift    (o_seg_shift),
    .o_seg_capture  (o_seg_capture),
    .o_abort        (o_abort)
);

bind sbr_seq sbr_cover_seq u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start_run (i_start_run),
    .o_mem_ready (o_mem_ready),
    .o_running   (o_running),
    .o_stop      (o_stop),
    .o_timeout   (o_timeout),
    .o_status    (o_status),
    .o_irq_events(o_irq_events)
);
