module fv_credit
  import sbr_pkg::*;
#(
    parameter int unsigned WIRE_DEPTH = 6
) (
    input logic i_clk,
    // sender choices
    input logic send_flit,
    input logic send_marker,
    input logic send_packet,
    input logic credit_wait,
    input logic tx_locked,
    input logic tx_frame_error,
    // receiver choices
    input logic rx_read,
    input logic rx_discard,
    input logic rx_send,
    input logic rx_frame_error,
    // wires
    input logic forward_move,
    input logic forward_lose,
    input logic reverse_move,
    input logic reverse_lose
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned TOTAL_W = 6;
  localparam int unsigned AGE_W = $clog2(RESYNC_TIMEOUT);
  localparam logic [COUNT_W-1:0] FLITS_MAX = COUNT_W'(7);
  localparam logic [CREDIT_W-1:0] DEPTH = CREDIT_W'(BUF_DEPTH);

  typedef enum logic [2:0] {
    ITEM_FLIT   = 3'd0,
    ITEM_MARKER = 3'd1,
    ITEM_TOKEN  = 3'd2,
    ITEM_RACK   = 3'd3,
    ITEM_RREQ   = 3'd4
  } item_e;

  typedef struct packed {
    item_e                  kind;
    logic                   id;
    logic [RACK_FREE_W-1:0] free;
  } item_t;

  // reset in the first cycle only
  logic first_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rst_n = !first_r;

  // sender and receiver ends of one direction
  logic                     tx_up;
  logic      [CREDIT_W-1:0] tx_credits;
  logic                     tx_credit_ok;
  logic                     tx_marker_req;
  logic                     tx_marker_id;
  logic                     tx_flit_sent;
  logic                     tx_marker_sent;
  logic                     tx_packet_sent;
  logic                     tx_rack;
  logic                     tx_token;
  logic                     tx_rreq;

  logic                     rx_insert_valid;
  sym_info_t                rx_insert_info;
  logic                     rx_insert_sent;
  logic                     rx_resync;
  logic                     rx_store;
  logic                     rx_token_return;
  logic                     rx_slot_freed;
  logic      [CREDIT_W-1:0] occupancy_r;

  // forward wire: flits and markers, reverse wire: tokens, acknowledges and requests
  item_t                    forward_r       [WIRE_DEPTH];
  logic      [ COUNT_W-1:0] forward_count_r;
  item_t                    reverse_r       [WIRE_DEPTH];
  logic      [ COUNT_W-1:0] reverse_count_r;
  logic                     forward_pop;
  logic                     forward_push;
  item_t                    forward_item;
  logic                     reverse_pop;
  logic                     reverse_push;
  item_t                    reverse_item;
  logic                     forward_arrive;
  logic                     reverse_arrive;
  logic                     reverse_keep;

  assign forward_pop = (forward_move || forward_lose) && forward_count_r != '0;
  assign reverse_pop = (reverse_move || reverse_lose) && reverse_count_r != '0;
  assign forward_arrive = forward_pop && !forward_lose;
  assign reverse_arrive = reverse_pop && !reverse_lose;

  // the sender does one thing per decision, a flit only on credit
  assign tx_flit_sent = send_flit && tx_credit_ok && forward_count_r < WIRE_DEPTH;
  assign tx_marker_sent = !send_flit && send_marker && tx_marker_req && forward_count_r < WIRE_DEPTH;
  assign tx_packet_sent = !send_flit && !send_marker && send_packet;
  assign forward_push = tx_flit_sent || tx_marker_sent;
  assign forward_item = '{
          kind: tx_marker_sent ? ITEM_MARKER : ITEM_FLIT,
          id: tx_marker_id,
          free: '0
      };

  assign tx_rack = reverse_arrive && reverse_r[0].kind == ITEM_RACK;
  assign tx_token = reverse_arrive && reverse_r[0].kind == ITEM_TOKEN;
  assign tx_rreq = reverse_arrive && reverse_r[0].kind == ITEM_RREQ;

  sbr_credit u_tx (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_rx_locked   (tx_locked),
      .i_rx_token    (tx_token),
      .i_rx_rreq     (tx_rreq),
      .i_rx_xoff     (1'b0),
      .i_rx_xon      (1'b0),
      .i_rx_resync   (1'b0),
      .i_rx_resync_id(1'b0),
      .i_rx_rack     (tx_rack),
      .i_rx_rack_id  (reverse_r[0].id),
      .i_rx_rack_free(reverse_r[0].free),
      .i_frame_error (tx_frame_error),
      .i_token_return(1'b0),
      .i_slot_freed  (1'b0),
      .i_occupancy   ('0),
      .i_stop_req    (1'b0),
      .i_flit_sent   (tx_flit_sent),
      .i_packet_sent (tx_packet_sent),
      .i_marker_sent (tx_marker_sent),
      .i_insert_sent (1'b0),
      .i_credit_wait (credit_wait && !tx_credit_ok),
      .o_up          (tx_up),
      .o_credits     (tx_credits),
      .o_credit_ok   (tx_credit_ok),
      .o_stop        (),
      .o_marker_req  (tx_marker_req),
      .o_marker_id   (tx_marker_id),
      .o_insert_valid(),
      .o_insert_info ()
  );

  // receiver: abstract buffer, real token and acknowledge logic
  assign rx_resync = forward_arrive && forward_r[0].kind == ITEM_MARKER;
  assign rx_store = forward_arrive && forward_r[0].kind == ITEM_FLIT && !rx_discard;
  assign rx_token_return = forward_arrive && forward_r[0].kind == ITEM_FLIT && rx_discard;
  assign rx_slot_freed = rx_read && occupancy_r != '0;
  assign rx_insert_sent = rx_send && rx_insert_valid && reverse_count_r < WIRE_DEPTH;

  always_comb begin
    reverse_item = '{kind: ITEM_RREQ, id: 1'b0, free: '0};
    reverse_keep = 1'b1;
    if (rx_insert_info[INFO_BITS-1]) begin
      reverse_item = '{
          kind: ITEM_RACK,
          id: rx_insert_info[RACK_ID_BIT],
          free: rx_insert_info[RACK_FREE_W-1:0]
      };
    end else if (rx_insert_info == SYM_TOKEN) begin
      reverse_item.kind = ITEM_TOKEN;
    end else if (rx_insert_info != SYM_RREQ) begin
      reverse_keep = 1'b0;
    end
  end

  assign reverse_push = rx_insert_sent && reverse_keep;

  sbr_credit u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_rx_locked   (1'b1),
      .i_rx_token    (1'b0),
      .i_rx_rreq     (1'b0),
      .i_rx_xoff     (1'b0),
      .i_rx_xon      (1'b0),
      .i_rx_resync   (rx_resync),
      .i_rx_resync_id(forward_r[0].id),
      .i_rx_rack     (1'b0),
      .i_rx_rack_id  (1'b0),
      .i_rx_rack_free('0),
      .i_frame_error (rx_frame_error),
      .i_token_return(rx_token_return),
      .i_slot_freed  (rx_slot_freed),
      .i_occupancy   (occupancy_r),
      .i_stop_req    (1'b0),
      .i_flit_sent   (1'b0),
      .i_packet_sent (1'b0),
      .i_marker_sent (1'b0),
      .i_insert_sent (rx_insert_sent),
      .i_credit_wait (1'b0),
      .o_up          (),
      .o_credits     (),
      .o_credit_ok   (),
      .o_stop        (),
      .o_marker_req  (),
      .o_marker_id   (),
      .o_insert_valid(rx_insert_valid),
      .o_insert_info (rx_insert_info)
  );

  // wires, first in first out, items lost only at the head
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      forward_count_r <= '0;
      reverse_count_r <= '0;
      occupancy_r     <= '0;
    end else begin
      forward_count_r <= forward_count_r - COUNT_W'(forward_pop) + COUNT_W'(forward_push);
      reverse_count_r <= reverse_count_r - COUNT_W'(reverse_pop) + COUNT_W'(reverse_push);
      occupancy_r <= occupancy_r + CREDIT_W'(rx_store) - CREDIT_W'(rx_slot_freed);
    end
  end

  // free slots are kept at zero, which keeps the state space small
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WIRE_DEPTH; i++) begin
        forward_r[i] <= '0;
        reverse_r[i] <= '0;
      end
    end else begin
      if (forward_pop) begin
        for (int i = 0; i < WIRE_DEPTH - 1; i++) begin
          forward_r[i] <= forward_r[i+1];
        end
        forward_r[WIRE_DEPTH-1] <= '0;
      end
      if (reverse_pop) begin
        for (int i = 0; i < WIRE_DEPTH - 1; i++) begin
          reverse_r[i] <= reverse_r[i+1];
        end
        reverse_r[WIRE_DEPTH-1] <= '0;
      end
      if (forward_push) begin
        forward_r[forward_count_r-COUNT_W'(forward_pop)] <= forward_item;
      end
      if (reverse_push) begin
        reverse_r[reverse_count_r-COUNT_W'(reverse_pop)] <= reverse_item;
      end
    end
  end

  // flits and tokens in flight, markers and acknowledges outstanding
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] tokens_in_flight;
  logic               marker_in_flight;
  logic               rack_in_flight;

  always_comb begin
    in_flight        = '0;
    tokens_in_flight = '0;
    marker_in_flight = 1'b0;
    rack_in_flight   = 1'b0;
    for (int i = 0; i < WIRE_DEPTH; i++) begin
      if (COUNT_W'(i) < forward_count_r) begin
        in_flight = in_flight + COUNT_W'(forward_r[i].kind == ITEM_FLIT);
        marker_in_flight = marker_in_flight || forward_r[i].kind == ITEM_MARKER;
      end
      if (COUNT_W'(i) < reverse_count_r) begin
        tokens_in_flight = tokens_in_flight + COUNT_W'(reverse_r[i].kind == ITEM_TOKEN);
        rack_in_flight   = rack_in_flight || reverse_r[i].kind == ITEM_RACK;
      end
    end
  end

  // owed tokens as the specification counts them
  logic [COUNT_W-1:0] owed_r;
  logic               token_sent;

  assign token_sent = rx_insert_sent && rx_insert_info == SYM_TOKEN;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owed_r <= '0;
    end else if (rx_resync) begin
      owed_r <= COUNT_W'(rx_slot_freed);
    end else begin
      owed_r <= owed_r + COUNT_W'(rx_slot_freed) + COUNT_W'(rx_token_return) - COUNT_W'(token_sent);
    end
  end

  // the marker the sender waits on, and the flits sent after it
  logic               outstanding_r;
  logic               outstanding_id_r;
  logic [COUNT_W-1:0] after_marker_r;
  logic [  AGE_W-1:0] age_r;
  logic               given_up;
  logic               rack_current;
  logic [COUNT_W-1:0] rack_after;
  logic [COUNT_W-1:0] rack_expect;

  assign rack_current = tx_rack && outstanding_r && reverse_r[0].id == outstanding_id_r;

  // The sender gives a marker up in the 1,024th cycle after it, as its timer
  // ends, so a RACK in the cycle after that is already stale.
  assign given_up = outstanding_r && age_r == '1 && !rack_current;
  assign rack_after = after_marker_r + COUNT_W'(tx_flit_sent);
  assign rack_expect = (COUNT_W'(reverse_r[0].free) > rack_after) ?
      COUNT_W'(reverse_r[0].free) - rack_after : '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      outstanding_r    <= 1'b0;
      outstanding_id_r <= 1'b0;
      after_marker_r   <= '0;
      age_r            <= '0;
    end else begin
      age_r <= tx_marker_sent ? '0 : age_r + AGE_W'(outstanding_r);
      if (!tx_locked) begin
        outstanding_r <= 1'b0;
      end else if (tx_marker_sent) begin
        outstanding_r    <= 1'b1;
        outstanding_id_r <= tx_marker_id;
        after_marker_r   <= '0;
      end else begin
        if (rack_current || given_up || tx_marker_req) begin
          outstanding_r <= 1'b0;
        end
        if (tx_flit_sent && after_marker_r != '1) begin
          after_marker_r <= after_marker_r + 1'b1;
        end
      end
    end
  end

  // A one-bit id tells a marker only from the one before it. The line returns
  // an acknowledge, or loses it, well inside the resync timeout and the lock
  // loss time, so the marker after next never meets the acknowledge of a
  // marker given up.
  logic same_id_in_flight;

  always_comb begin
    same_id_in_flight = u_rx.rack_pending_r && u_rx.rack_id_r == tx_marker_id;
    for (int i = 0; i < WIRE_DEPTH; i++) begin
      if (COUNT_W'(i) < forward_count_r && forward_r[i].kind == ITEM_MARKER
          && forward_r[i].id == tx_marker_id) begin
        same_id_in_flight = 1'b1;
      end
      if (COUNT_W'(i) < reverse_count_r && reverse_r[i].kind == ITEM_RACK
          && reverse_r[i].id == tx_marker_id) begin
        same_id_in_flight = 1'b1;
      end
    end
    if (rst_n && tx_marker_sent) assume (!same_id_in_flight);
  end

  // loss-free since the last completed resync
  logic loss;
  logic clean_r;
  logic loss_since_marker_r;

  assign loss = forward_pop && forward_lose || reverse_pop && reverse_lose || !tx_locked;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      clean_r             <= 1'b0;
      loss_since_marker_r <= 1'b1;
    end else begin
      if (loss) begin
        clean_r <= 1'b0;
      end else if (rack_current) begin
        clean_r <= !loss_since_marker_r;
      end
      if (loss) begin
        loss_since_marker_r <= 1'b1;
      end else if (tx_marker_sent) begin
        loss_since_marker_r <= 1'b0;
      end
    end
  end

  // count after an acknowledge
  logic                stale_q;
  logic                match_q;
  logic [ COUNT_W-1:0] expect_q;
  logic [CREDIT_W-1:0] spent_q;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stale_q  <= 1'b0;
      match_q  <= 1'b0;
      expect_q <= '0;
      spent_q  <= '0;
    end else begin
      stale_q  <= tx_rack && !rack_current && tx_locked;
      match_q  <= rack_current && tx_locked;
      expect_q <= rack_expect;
      spent_q  <= tx_credits - CREDIT_W'(tx_flit_sent);
    end
  end

  // credit sum
  logic [TOTAL_W-1:0] total;
  logic               settled;

  assign total = TOTAL_W'(tx_credits) + TOTAL_W'(in_flight) + TOTAL_W'(occupancy_r) + TOTAL_W'(owed_r)
      + TOTAL_W'(tokens_in_flight);
  assign settled = !outstanding_r && !tx_marker_req && !marker_in_flight && !rack_in_flight
      && !u_rx.rack_pending_r;

  always_comb begin
    if (rst_n) begin
      a_credits_bound : assert (tx_credits <= DEPTH);
      a_no_overflow : assert (!rx_store || occupancy_r < DEPTH);
      a_total_bound : assert (total <= TOTAL_W'(BUF_DEPTH));
      a_owed_model : assert (COUNT_W'(u_rx.owed_r) == owed_r);
      a_stale_rack_ignored : assert (!stale_q || tx_credits == spent_q);
      a_rack_sets_count : assert (!match_q || COUNT_W'(tx_credits) == expect_q);
      a_total_after_resync : assert (!(clean_r && settled) || total == TOTAL_W'(BUF_DEPTH));
    end
  end

  // Helper invariants for the induction. They name registers inside
  // sbr_credit and must follow any change to them.

  // the outstanding marker, its reply and the items on either side of it
  logic                   marker_out;
  logic                   marker_behind;
  logic                   rack_pending_out;
  logic                   rack_out;
  logic                   rack_behind;
  logic [RACK_FREE_W-1:0] rack_out_free;
  logic [    COUNT_W-1:0] flits_ahead;
  logic [    COUNT_W-1:0] flits_behind;
  logic [    COUNT_W-1:0] tokens_ahead;
  logic [    COUNT_W-1:0] tokens_behind;

  always_comb begin
    marker_out    = 1'b0;
    marker_behind = 1'b0;
    rack_out      = 1'b0;
    rack_behind   = 1'b0;
    rack_out_free = '0;
    flits_ahead   = '0;
    flits_behind  = '0;
    tokens_ahead  = '0;
    tokens_behind = '0;
    for (int i = 0; i < WIRE_DEPTH; i++) begin
      if (COUNT_W'(i) < forward_count_r) begin
        if (forward_r[i].kind == ITEM_FLIT) begin
          if (marker_out) begin
            flits_behind = flits_behind + 1'b1;
          end else begin
            flits_ahead = flits_ahead + 1'b1;
          end
        end
        if (forward_r[i].kind == ITEM_MARKER) begin
          marker_behind = marker_behind || marker_out;
          marker_out = marker_out || forward_r[i].id == outstanding_id_r;
        end
      end
      if (COUNT_W'(i) < reverse_count_r) begin
        if (reverse_r[i].kind == ITEM_TOKEN) begin
          if (rack_out) begin
            tokens_behind = tokens_behind + 1'b1;
          end else begin
            tokens_ahead = tokens_ahead + 1'b1;
          end
        end
        if (reverse_r[i].kind == ITEM_RACK) begin
          rack_behind = rack_behind || rack_out;
          if (!rack_out && reverse_r[i].id == outstanding_id_r) begin
            rack_out      = 1'b1;
            rack_out_free = reverse_r[i].free;
          end
        end
      end
    end
    rack_pending_out = u_rx.rack_pending_r && u_rx.rack_id_r == outstanding_id_r;
  end

  // credit sums while the marker, the pending RACK or the RACK is under way
  logic [TOTAL_W-1:0] credits_wide;
  logic [TOTAL_W-1:0] after_wide;
  logic [TOTAL_W-1:0] held;
  logic [TOTAL_W-1:0] marker_sum;
  logic [TOTAL_W-1:0] pending_spend;
  logic [TOTAL_W-1:0] pending_sum;
  logic [TOTAL_W-1:0] rack_spend;
  logic [TOTAL_W-1:0] rack_sum;
  logic [TOTAL_W-1:0] base;
  logic [COUNT_W-1:0] flits_capped;

  assign credits_wide = TOTAL_W'(tx_credits);
  assign after_wide = TOTAL_W'(after_marker_r);
  assign held = TOTAL_W'(occupancy_r) + TOTAL_W'(owed_r);
  assign marker_sum = credits_wide + TOTAL_W'(flits_ahead) + held + TOTAL_W'(tokens_in_flight)
      + after_wide;
  assign pending_spend = credits_wide + TOTAL_W'(tokens_in_flight) + after_wide;
  assign pending_sum = TOTAL_W'(in_flight) + held + TOTAL_W'(u_rx.rack_free_r);
  assign rack_spend = credits_wide + TOTAL_W'(tokens_ahead) + after_wide;
  assign rack_sum = TOTAL_W'(in_flight) + held + TOTAL_W'(tokens_behind) + TOTAL_W'(rack_out_free);
  assign base = TOTAL_W'(BUF_DEPTH) + after_wide;
  assign flits_capped = (after_marker_r > FLITS_MAX) ? FLITS_MAX : after_marker_r;

  always_comb begin
    if (rst_n) begin
      h_wires : assert (forward_count_r <= WIRE_DEPTH && reverse_count_r <= WIRE_DEPTH);
      h_one_resync : assert (!(u_tx.marker_req_r && u_tx.waiting_r));
      h_waiting : assert (outstanding_r == u_tx.waiting_r);
      h_sender :
      assert (!outstanding_r || u_tx.id_r == outstanding_id_r && u_tx.timer_r == age_r
          && COUNT_W'(u_tx.flits_r) == flits_capped);
      h_marker_last : assert (!(outstanding_r && marker_out && marker_behind));
      h_reply_last :
      assert (!(outstanding_r && (rack_pending_out || rack_out) && marker_in_flight));
      h_rack_last : assert (!(outstanding_r && rack_out && (u_rx.rack_pending_r || rack_behind)));
      h_marker_sum :
      assert (!(outstanding_r && marker_out) || marker_sum <= TOTAL_W'(BUF_DEPTH)
          && flits_behind <= after_marker_r
          && (loss_since_marker_r || flits_behind == after_marker_r));
      h_pending_sum :
      assert (!(outstanding_r && rack_pending_out) || pending_spend <= TOTAL_W'(u_rx.rack_free_r)
          && pending_sum <= base && (loss_since_marker_r || pending_sum == base));
      h_rack_sum :
      assert (!(outstanding_r && rack_out) || rack_spend <= TOTAL_W'(rack_out_free)
          && rack_sum <= base && (loss_since_marker_r || rack_sum == base));
      h_clean_idle :
      assert (!(clean_r && !outstanding_r && !tx_marker_req)
          || !marker_in_flight && !rack_in_flight && !u_rx.rack_pending_r);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_clean_full : cover (clean_r && settled && tx_credits == '0 && occupancy_r == DEPTH);
      c_stale_rack : cover (tx_rack && !rack_current && tx_locked);
      c_token_crosses : cover (rack_current && tokens_in_flight != '0 && clean_r);
    end
  end

endmodule
