module sbr_credit
  import sbr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_rx_locked,
    input  logic                        i_rx_token,
    input  logic                        i_rx_rreq,
    input  logic                        i_rx_xoff,
    input  logic                        i_rx_xon,
    input  logic                        i_rx_resync,
    input  logic                        i_rx_resync_id,
    input  logic                        i_rx_rack,
    input  logic                        i_rx_rack_id,
    input  logic      [RACK_FREE_W-1:0] i_rx_rack_free,
    input  logic                        i_frame_error,
    input  logic                        i_token_return,
    input  logic                        i_slot_freed,
    input  logic      [   CREDIT_W-1:0] i_occupancy,
    input  logic                        i_stop_req,
    input  logic                        i_flit_sent,
    input  logic                        i_packet_sent,
    input  logic                        i_marker_sent,
    input  logic                        i_insert_sent,
    input  logic                        i_credit_wait,
    output logic                        o_up,
    output logic      [   CREDIT_W-1:0] o_credits,
    output logic                        o_credit_ok,
    output logic                        o_stop,
    output logic                        o_marker_req,
    output logic                        o_marker_id,
    output logic                        o_insert_valid,
    output sym_info_t                   o_insert_info
);

  localparam int unsigned OWED_W = 3;
  localparam int unsigned FLITS_W = 3;
  localparam int unsigned PACKETS_W = $clog2(RESYNC_PACKETS);
  localparam int unsigned TIMER_W = $clog2(RESYNC_TIMEOUT);
  localparam int unsigned LEASE_W = $clog2(XOFF_LEASE);
  localparam int unsigned REPEAT_W = $clog2(XOFF_REPEAT);
  localparam logic [CREDIT_W-1:0] DEPTH = CREDIT_W'(BUF_DEPTH);
  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam logic [FLITS_W-1:0] FLITS_MAX = '1;

  // receiver side
  logic [     OWED_W-1:0] owed_r;
  logic [     OWED_W-1:0] owed_nxt;
  logic                   rack_pending_r;
  logic                   rack_id_r;
  logic [RACK_FREE_W-1:0] rack_free_r;
  logic                   rreq_pending_r;
  logic                   stop_req_r;
  logic                   stop_pending_r;
  logic [   REPEAT_W-1:0] repeat_r;

  logic                   send_rack;
  logic                   send_token;
  logic                   send_rreq;
  logic                   send_stop;
  logic [            1:0] owed_add;
  logic [       OWED_W:0] owed_sum;

  // sender side
  logic                   up_r;
  logic                   up_nxt;
  logic [   CREDIT_W-1:0] credits_r;
  logic [   CREDIT_W-1:0] credits_nxt;
  logic                   id_r;
  logic                   id_nxt;
  logic                   marker_req_r;
  logic                   marker_req_nxt;
  logic                   waiting_r;
  logic                   waiting_nxt;
  logic                   again_r;
  logic                   again_nxt;
  logic [    FLITS_W-1:0] flits_r;
  logic [    FLITS_W-1:0] flits_nxt;
  logic [    TIMER_W-1:0] timer_r;
  logic [    TIMER_W-1:0] timer_nxt;
  logic [  PACKETS_W-1:0] packets_r;
  logic                   stopped_r;
  logic [    LEASE_W-1:0] lease_r;

  logic                   rack_match;
  logic                   timer_done;
  logic                   trigger;
  logic                   event_trigger;
  logic                   every_16th;
  logic [    FLITS_W-1:0] flits_at_rack;
  logic [      FLITS_W:0] rack_credits;
  logic [   CREDIT_W-1:0] credits_spent;

  // inserted symbol choice
  assign send_rack = rack_pending_r;
  assign send_token = !send_rack && (owed_r != '0);
  assign send_rreq = !send_rack && !send_token && rreq_pending_r;
  assign send_stop = !send_rack && !send_token && !send_rreq && stop_pending_r;

  assign o_insert_valid = rack_pending_r || (owed_r != '0) || rreq_pending_r || stop_pending_r;

  always_comb begin
    o_insert_info = stop_req_r ? SYM_XOFF : SYM_XON;
    if (send_rack) begin
      o_insert_info = sym_rack(rack_id_r, rack_free_r);
    end else if (send_token) begin
      o_insert_info = SYM_TOKEN;
    end else if (send_rreq) begin
      o_insert_info = SYM_RREQ;
    end
  end

  // owed tokens
  assign owed_add = {1'b0, i_slot_freed} + {1'b0, i_token_return};

  assign owed_sum = {1'b0, owed_r} + (OWED_W + 1)'(owed_add) -
      (OWED_W + 1)'(i_insert_sent && send_token);

  // a slot read in the marker cycle still counts as occupied in the reply,
  // so its token stays owed
  assign owed_nxt = i_rx_resync ? OWED_W'(i_slot_freed) :
      owed_sum[OWED_W] ? OWED_MAX : owed_sum[OWED_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r         <= '0;
      rack_pending_r <= 1'b0;
      rack_id_r      <= 1'b0;
      rack_free_r    <= '0;
      rreq_pending_r <= 1'b0;
      stop_req_r     <= 1'b0;
      stop_pending_r <= 1'b0;
      repeat_r       <= '0;
    end else begin
      owed_r <= owed_nxt;

      if (i_rx_resync) begin
        rack_pending_r <= 1'b1;
        rack_id_r      <= i_rx_resync_id;
        rack_free_r    <= RACK_FREE_W'(DEPTH - i_occupancy);
      end else if (i_insert_sent && send_rack) begin
        rack_pending_r <= 1'b0;
      end

      if (i_frame_error) begin
        rreq_pending_r <= 1'b1;
      end else if (i_insert_sent && send_rreq) begin
        rreq_pending_r <= 1'b0;
      end

      // xoff lease renewal and the single xon
      stop_req_r <= i_stop_req;
      repeat_r   <= (i_stop_req && stop_req_r) ? repeat_r + 1'b1 : '0;
      if (i_stop_req != stop_req_r) begin
        stop_pending_r <= 1'b1;
      end else if (i_stop_req && repeat_r == '1) begin
        stop_pending_r <= 1'b1;
      end else if (i_insert_sent && send_stop) begin
        stop_pending_r <= 1'b0;
      end
    end
  end

  // credit count and resync
  assign rack_match = i_rx_rack && waiting_r && (i_rx_rack_id == id_r);
  assign timer_done = (timer_r == '1);
  assign every_16th = i_packet_sent && (packets_r == '1);
  assign event_trigger = every_16th || i_frame_error || i_rx_rreq;

  // training is a level, not an event, so it never queues a second resync
  assign trigger = event_trigger || !up_r || timer_done;
  assign flits_at_rack = (flits_r == FLITS_MAX) ? flits_r : flits_r + FLITS_W'(i_flit_sent);
  assign rack_credits = {1'b0, i_rx_rack_free} - {1'b0, flits_at_rack};
  assign credits_spent = credits_r - CREDIT_W'(i_flit_sent);

  always_comb begin
    up_nxt         = up_r;
    credits_nxt    = credits_spent;
    id_nxt         = id_r;
    marker_req_nxt = marker_req_r;
    waiting_nxt    = waiting_r;
    again_nxt      = again_r;
    flits_nxt      = flits_r;
    timer_nxt      = '0;

    if (i_rx_token && up_r && credits_spent != DEPTH) begin
      credits_nxt = credits_spent + 1'b1;
    end

    if (waiting_r && i_flit_sent && flits_r != FLITS_MAX) begin
      flits_nxt = flits_r + 1'b1;
    end

    // timer: acknowledge wait, or starvation while no resync is out
    if (waiting_r) begin
      timer_nxt = timer_r + 1'b1;
    end else if (up_r && !marker_req_r && credits_r == '0 && i_credit_wait) begin
      timer_nxt = timer_r + 1'b1;
    end

    if (i_marker_sent) begin
      marker_req_nxt = 1'b0;
      waiting_nxt    = 1'b1;
      flits_nxt      = '0;
      timer_nxt      = '0;
    end else if (rack_match) begin
      up_nxt         = 1'b1;
      credits_nxt    = rack_credits[FLITS_W] ? '0 : CREDIT_W'(rack_credits);
      waiting_nxt    = 1'b0;
      timer_nxt      = '0;
      marker_req_nxt = again_r || event_trigger;
      again_nxt      = 1'b0;
    end else if (waiting_r && timer_done) begin
      waiting_nxt    = 1'b0;
      marker_req_nxt = 1'b1;
      again_nxt      = 1'b0;
    end else if (waiting_r) begin
      again_nxt = again_r || event_trigger;
    end else if (trigger) begin
      marker_req_nxt = 1'b1;
    end

    if (!i_rx_locked) begin
      up_nxt         = 1'b0;
      credits_nxt    = '0;
      marker_req_nxt = 1'b0;
      waiting_nxt    = 1'b0;
      again_nxt      = 1'b0;
      timer_nxt      = '0;
    end

    // every marker carries a new id, so a late acknowledge of a marker given up
    // is never taken. A request dropped unsent (lock lost) takes its toggle
    // back, or the next marker would repeat the id of the last one sent.
    if (marker_req_nxt != marker_req_r && !i_marker_sent) begin
      id_nxt = !id_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r         <= 1'b0;
      credits_r    <= '0;
      id_r         <= 1'b0;
      marker_req_r <= 1'b0;
      waiting_r    <= 1'b0;
      again_r      <= 1'b0;
      flits_r      <= '0;
      timer_r      <= '0;
      packets_r    <= '0;
      stopped_r    <= 1'b0;
      lease_r      <= '0;
    end else begin
      up_r         <= up_nxt;
      credits_r    <= credits_nxt;
      id_r         <= id_nxt;
      marker_req_r <= marker_req_nxt;
      waiting_r    <= waiting_nxt;
      again_r      <= again_nxt;
      flits_r      <= flits_nxt;
      timer_r      <= timer_nxt;

      if (i_packet_sent) begin
        packets_r <= packets_r + 1'b1;
      end

      // xoff lease from the far receiver
      if (!i_rx_locked || i_rx_xon) begin
        stopped_r <= 1'b0;
      end else if (i_rx_xoff) begin
        stopped_r <= 1'b1;
      end else if (stopped_r && lease_r == '1) begin
        stopped_r <= 1'b0;
      end
      lease_r <= (stopped_r && !i_rx_xoff) ? lease_r + 1'b1 : '0;
    end
  end

  assign o_up = up_r;
  assign o_credits = credits_r;
  assign o_credit_ok = up_r && (credits_r != '0);
  assign o_stop = stopped_r;
  assign o_marker_req = marker_req_r;
  assign o_marker_id = id_r;

`ifndef SYNTHESIS
  initial begin
    assert (RESYNC_TIMEOUT == 2 ** TIMER_W && XOFF_LEASE == 2 ** LEASE_W &&
            XOFF_REPEAT == 2 ** REPEAT_W && RESYNC_PACKETS == 2 ** PACKETS_W)
    else $error("resync and stop intervals must be powers of two");
  end

  a_credits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= DEPTH);

  a_down_has_no_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !up_r |-> credits_r == '0);

  a_no_flit_without_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flit_sent |-> o_credit_ok);

  a_marker_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_sent |-> marker_req_r);

  a_one_resync_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(marker_req_r && waiting_r));

  a_insert_only_when_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert_sent |-> o_insert_valid);

  a_rack_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rack_free_r <= RACK_FREE_W'(BUF_DEPTH));
`endif

endmodule
