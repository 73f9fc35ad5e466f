`timescale 1ns / 1ps

module sbr_tester #(
    parameter real CLK_PERIOD_NS = 2.0833,
    parameter int unsigned SEED = 1,
    parameter int RATE_PPM = 0,
    parameter real START_DELAY_NS = 0.0
) (
    output logic o_tx,
    input  logic i_rx
);

  logic tx_wire = 1'b0;
  bit   tx_level = 1'b0;

  assign o_tx = tx_wire;

  // line and protocol constants
  localparam int unsigned HALF_CYCLES = 4;
  localparam int unsigned FLIT_BITS = 32;
  localparam int unsigned MAX_PAYLOAD = 8;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned DOWN_CYCLES = 256;
  localparam int unsigned PACKETS_PER_RESYNC = 16;
  localparam int unsigned RESYNC_TIMEOUT = 1024;
  localparam int unsigned XOFF_REPEAT = 256;
  localparam int unsigned XOFF_LEASE = 1024;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hffff;

  localparam logic [4:0] INFO_IDLE = 5'h01;
  localparam logic [4:0] INFO_START = 5'h02;
  localparam logic [4:0] INFO_END = 5'h03;
  localparam logic [4:0] INFO_ABORT = 5'h04;
  localparam logic [4:0] INFO_RESYNC = 5'h06;
  localparam logic [4:0] INFO_TOKEN = 5'h08;
  localparam logic [4:0] INFO_RREQ = 5'h09;
  localparam logic [4:0] INFO_XOFF = 5'h0a;
  localparam logic [4:0] INFO_XON = 5'h0b;
  localparam logic [4:0] INFO_RACK = 5'h10;

  // packet outcomes
  localparam int unsigned ST_GOOD = 0;
  localparam int unsigned ST_BAD_CRC = 1;
  localparam int unsigned ST_STOMPED = 2;
  localparam int unsigned ST_ABORTED = 3;

  // receive packet states
  localparam int unsigned RX_OUT = 0;
  localparam int unsigned RX_IN = 1;
  localparam int unsigned RX_TRAILER_DONE = 2;
  localparam int unsigned RX_DISCARD = 3;

  // buffer entry kinds
  localparam int unsigned KIND_HEAD = 0;
  localparam int unsigned KIND_BODY = 1;
  localparam int unsigned KIND_END = 2;
  localparam int NO_END = -1;

  // counters
  int unsigned n_frame_errors = 0;
  int unsigned n_crc_errors = 0;
  int unsigned n_stomped = 0;
  int unsigned n_aborted = 0;
  int unsigned n_resyncs = 0;
  int unsigned n_good = 0;
  int unsigned n_sent = 0;
  int unsigned n_tokens_sent = 0;
  int unsigned n_tokens_received = 0;
  int unsigned n_racks_sent = 0;
  int unsigned n_racks_taken = 0;
  int unsigned n_xoff_received = 0;
  int unsigned n_lock_losses = 0;
  int unsigned n_gave_up = 0;
  int unsigned busy_cycles = 0;
  int unsigned total_cycles = 0;
  longint unsigned cycle = 0;

  // clock
  logic clk = 1'b0;
  real half_period_ns;
  real next_edge_ns;

  function automatic real half_period(int ppm);
    return CLK_PERIOD_NS / (2.0 * (1.0 + real'(ppm) * 1.0e-6));
  endfunction

  initial begin
    half_period_ns = half_period(RATE_PPM);
    #(START_DELAY_NS);
    next_edge_ns = $realtime;
    forever begin
      next_edge_ns = next_edge_ns + half_period_ns;
      #(next_edge_ns - $realtime);
      clk = ~clk;
    end
  end

  task automatic set_rate_ppm(input int ppm);
    half_period_ns = half_period(ppm);
  endtask

  // noise generator
  longint unsigned rng = 64'h9e37_79b9_7f4a_7c15 ^ longint'(SEED);
  longint unsigned flip_threshold = 0;

  function automatic longint unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  // shared helpers
  function automatic logic [15:0] crc_bit(logic [15:0] crc, logic b);
    return {crc[14:0], 1'b0} ^ ((crc[15] ^ b) ? CRC_POLY : 16'h0000);
  endfunction

  function automatic logic [15:0] crc_word(logic [15:0] crc, logic [31:0] word);
    logic [15:0] c = crc;
    for (int i = 0; i < FLIT_BITS; i++) c = crc_bit(c, word[i]);
    return c;
  endfunction

  function automatic logic [5:0] code_word(logic [4:0] info);
    return {^info, info};
  endfunction

  function automatic bit info_assigned(logic [4:0] info);
    if (info >= INFO_IDLE && info <= INFO_ABORT) return 1'b1;
    if (info >= INFO_RESYNC && info <= INFO_XON) return 1'b1;
    if (info[4] && info[2:0] <= 3'd4) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit is_boundary(logic [4:0] info);
    return info >= INFO_IDLE && info <= INFO_RESYNC + 5'd1;
  endfunction

  // sender state

  logic [31:0] tx_queue_words[$];
  int unsigned tx_queue_len[$];
  int unsigned tx_queue_mode[$];

  logic [31:0] cur_words[$];
  int unsigned cur_mode = 0;
  int unsigned cur_index = 0;
  bit cur_active = 1'b0;
  logic [15:0] cur_crc = CRC_INIT;

  // headers of packets that the sender ended with ABORT or lost on its own, oldest first
  logic [31:0] gave_up_heads[$];

  logic [31:0] flit_shift = '0;
  int unsigned flit_bits_left = 0;

  int unsigned credits = 0;
  bit tx_up = 1'b0;
  bit ending = 1'b0;
  int unsigned packets_since_resync = 0;
  int unsigned starve_timer = 0;

  bit resync_due = 1'b0;
  bit resync_outstanding = 1'b0;
  bit resync_again = 1'b0;
  bit resync_id = 1'b0;
  int unsigned resync_flits = 0;
  int unsigned resync_timer = 0;

  bit stopped = 1'b0;
  int unsigned lease_timer = 0;

  // half-bits of the unit on the wire
  bit [15:0] unit_halves = '0;
  int unsigned unit_count = 0;
  int unsigned unit_index = 0;
  int unsigned half_phase = 0;
  int unsigned force_low_cycles = 0;

  // receiver-side symbols waiting for the wire
  bit rack_pending = 1'b0;
  bit rack_id = 1'b0;
  int unsigned rack_free = 0;
  int unsigned tokens_owed = 0;
  int unsigned forged_tokens = 0;
  bit rreq_pending = 1'b0;
  bit xoff_pending = 1'b0;
  bit xon_pending = 1'b0;
  bit stop_request = 1'b0;
  int unsigned xoff_timer = 0;

  // single-symbol faults
  int unsigned drop_tokens_sent = 0;
  int unsigned drop_racks_sent = 0;
  int unsigned drop_markers_sent = 0;
  int unsigned drop_tokens_received = 0;

  // receiver state

  bit rx_meta = 1'b0;
  bit rx_sync = 1'b0;
  bit dec_prev = 1'b0;
  bit dec_aligned = 1'b0;
  int unsigned dec_count = 0;
  int unsigned dec_high = 0;
  int unsigned dec_run = 0;
  bit dec_in_symbol = 1'b0;
  int unsigned dec_symbol_bits = 0;
  logic [5:0] dec_code = '0;

  bit rx_locked = 1'b0;
  int unsigned lock_count = 0;
  int unsigned quiet_timer = 0;

  int unsigned rx_state = RX_OUT;
  logic [31:0] rx_shift = '0;
  int unsigned rx_bits = 0;
  int unsigned rx_flit_index = 0;
  int unsigned rx_length = 0;
  logic [15:0] rx_crc = CRC_INIT;
  bit rx_head_stored = 1'b0;
  int unsigned discard_bits = 0;
  bit discard_partial = 1'b0;

  logic [31:0] buf_data[$];
  int unsigned buf_kind[$];
  int buf_end[$];
  bit pending_end = 1'b0;
  int unsigned pending_status = 0;
  bit hold = 1'b0;

  logic [31:0] asm_words[$];
  bit asm_open = 1'b0;
  logic [31:0] rx_store_words[$];
  int unsigned rx_store_len[$];
  int unsigned rx_store_status[$];

  bit measuring = 1'b0;
  longint unsigned last_event_cycle = 0;

  // wire encoder

  function automatic void load_symbol(logic [4:0] info);
    logic [5:0] code = code_word(info);
    unit_halves[0] = 1'b1;
    unit_halves[1] = 1'b1;
    unit_halves[2] = 1'b1;
    unit_halves[3] = 1'b0;
    for (int i = 0; i < 6; i++) begin
      unit_halves[4+2*i]   = ~code[i];
      unit_halves[4+2*i+1] = code[i];
    end
    unit_count = 16;
    unit_index = 0;
  endfunction

  function automatic void load_bit(logic b);
    unit_halves[0] = ~b;
    unit_halves[1] = b;
    unit_count = 2;
    unit_index = 0;
  endfunction

  function automatic void trigger_resync(bit late_kind);
    if (!resync_outstanding) resync_due = 1'b1;
    else if (late_kind) resync_again = 1'b1;
  endfunction

  function automatic logic [31:0] next_flit();
    int unsigned payload = cur_words.size();
    if (cur_index < payload) return cur_words[cur_index];
    case (cur_mode)
      1: return {16'h0000, ~cur_crc};
      2: return {16'h0000, cur_crc ^ 16'h0001};
      default: return {16'h0000, cur_crc};
    endcase
  endfunction

  // only failures of the sender count, not packets sent with ABORT on request
  function automatic void give_up_packet();
    if (cur_words.size() > 0) gave_up_heads.push_back(cur_words[0]);
    n_gave_up++;
  endfunction

  function automatic void finish_sent_packet();
    cur_active = 1'b0;
    ending = 1'b1;
    n_sent++;
    packets_since_resync++;
    if (packets_since_resync >= PACKETS_PER_RESYNC) begin
      packets_since_resync = 0;
      trigger_resync(1'b0);
    end
  endfunction

  // the choice made at every bit boundary
  function automatic void choose_unit();
    ending = 1'b0;

    // inserted symbols
    if (rack_pending) begin
      rack_pending = 1'b0;
      if (drop_racks_sent > 0) drop_racks_sent--;
      else begin
        load_symbol(INFO_RACK | (5'(rack_id) << 3) | 5'(rack_free));
        n_racks_sent++;
        return;
      end
    end
    while (tokens_owed > 0 && drop_tokens_sent > 0) begin
      tokens_owed--;
      drop_tokens_sent--;
    end
    if (tokens_owed > 0 || forged_tokens > 0) begin
      if (forged_tokens > 0) forged_tokens--;
      else tokens_owed--;
      load_symbol(INFO_TOKEN);
      n_tokens_sent++;
      return;
    end
    if (rreq_pending) begin
      rreq_pending = 1'b0;
      load_symbol(INFO_RREQ);
      return;
    end
    if (xoff_pending) begin
      xoff_pending = 1'b0;
      load_symbol(INFO_XOFF);
      return;
    end
    if (xon_pending) begin
      xon_pending = 1'b0;
      load_symbol(INFO_XON);
      return;
    end

    // rest of a flit
    if (flit_bits_left > 0) begin
      load_bit(flit_shift[0]);
      flit_shift = flit_shift >> 1;
      flit_bits_left--;
      return;
    end

    // flit boundary
    if (cur_active && !tx_up) begin
      load_symbol(INFO_ABORT);
      give_up_packet();
      finish_sent_packet();
      return;
    end
    if (cur_active && cur_index > cur_words.size()) begin
      load_symbol(INFO_END);
      finish_sent_packet();
      return;
    end
    if (resync_due) begin
      resync_due = 1'b0;
      resync_outstanding = 1'b1;
      resync_again = 1'b0;
      resync_flits = 0;
      resync_timer = 0;
      n_resyncs++;
      resync_id = ~resync_id;
      if (drop_markers_sent > 0) drop_markers_sent--;
      else begin
        load_symbol(INFO_RESYNC | 5'(resync_id));
        return;
      end
    end
    if (cur_active) begin
      if (cur_mode == 3 && cur_index == 1) begin
        load_symbol(INFO_ABORT);
        finish_sent_packet();
        return;
      end
      if (credits > 0) begin
        credits--;
        if (resync_outstanding) resync_flits++;
        flit_shift = next_flit();
        cur_index++;
        load_bit(flit_shift[0]);
        flit_shift = flit_shift >> 1;
        flit_bits_left = FLIT_BITS - 1;
        return;
      end
      load_symbol(INFO_IDLE);
      return;
    end
    if (tx_up && !stopped && tx_queue_len.size() > 0) begin
      int unsigned count = tx_queue_len.pop_front();
      cur_mode = tx_queue_mode.pop_front();
      cur_words.delete();
      cur_crc = CRC_INIT;
      for (int i = 0; i < count; i++) begin
        cur_words.push_back(tx_queue_words.pop_front());
        cur_crc = crc_word(cur_crc, cur_words[i]);
      end
      cur_index  = 0;
      cur_active = 1'b1;
      load_symbol(INFO_START);
      return;
    end
    load_symbol(INFO_IDLE);
  endfunction

  function automatic void tx_cycle();
    bit level;

    // sender timers
    if (resync_outstanding) begin
      resync_timer++;
      if (resync_timer >= RESYNC_TIMEOUT) begin
        resync_outstanding = 1'b0;
        resync_due = 1'b1;
      end
    end
    if (!tx_up && rx_locked && !resync_outstanding && force_low_cycles == 0) resync_due = 1'b1;
    if (tx_up && credits == 0 && cur_active && cur_index <= cur_words.size() &&
        !(cur_mode == 3 && cur_index == 1)) begin
      starve_timer++;
      if (starve_timer >= RESYNC_TIMEOUT) begin
        starve_timer = 0;
        trigger_resync(1'b0);
      end
    end else starve_timer = 0;
    if (stopped) begin
      lease_timer++;
      if (lease_timer >= XOFF_LEASE) stopped = 1'b0;
    end
    if (stop_request) begin
      xoff_timer++;
      if (xoff_timer >= XOFF_REPEAT) begin
        xoff_timer   = 0;
        xoff_pending = 1'b1;
      end
    end

    // wire held low
    if (force_low_cycles > 0) begin
      force_low_cycles--;
      tx_level = 1'b0;
      return;
    end

    if (half_phase == 0) begin
      if (unit_index >= unit_count) choose_unit();
      level = unit_halves[unit_index];
      if (flip_threshold != 0 && (next_random() >> 32) < flip_threshold) level = ~level;
      tx_level = level;
    end
    half_phase++;
    if (half_phase == HALF_CYCLES) begin
      half_phase = 0;
      unit_index++;
    end
  endfunction

  // receive buffer

  function automatic bit buffer_full();
    return buf_data.size() >= DEPTH;
  endfunction

  function automatic void push_entry(logic [31:0] data, int unsigned kind, int end_status);
    buf_data.push_back(data);
    buf_kind.push_back(kind);
    buf_end.push_back(end_status);
  endfunction

  // a packet whose header is in the buffer ends bad without a slot
  function automatic void end_open_packet(int unsigned status);
    if (!rx_head_stored) return;
    rx_head_stored = 1'b0;
    if (buf_data.size() > 0) buf_end[buf_end.size()-1] = int'(status);
    else begin
      pending_end = 1'b1;
      pending_status = status;
    end
  endfunction

  function automatic void deliver(int unsigned status);
    if (!asm_open) return;
    asm_open = 1'b0;
    foreach (asm_words[i]) rx_store_words.push_back(asm_words[i]);
    rx_store_len.push_back(asm_words.size());
    rx_store_status.push_back(status);
    if (status == ST_GOOD) n_good++;
    if (status == ST_ABORTED) n_aborted++;
  endfunction

  function automatic void read_buffer();
    logic [31:0] data;
    int unsigned kind;
    int end_status;
    if (hold) return;
    if (pending_end) begin
      pending_end = 1'b0;
      deliver(pending_status);
      return;
    end
    if (buf_data.size() == 0) return;
    data = buf_data.pop_front();
    kind = buf_kind.pop_front();
    end_status = buf_end.pop_front();
    tokens_owed++;
    if (kind == KIND_HEAD) begin
      deliver(ST_ABORTED);
      asm_words.delete();
      asm_words.push_back(data);
      asm_open = 1'b1;
    end else if (kind == KIND_BODY && asm_open) asm_words.push_back(data);
    if (end_status != NO_END) deliver(int'(end_status));
  endfunction

  // receive link layer

  function automatic void framing_error();
    n_frame_errors++;
    rreq_pending = 1'b1;
    trigger_resync(1'b1);
    if (rx_state == RX_IN) begin
      end_open_packet(ST_ABORTED);
      discard_partial = rx_bits != 0;
      discard_bits = rx_bits;
    end else begin
      discard_partial = 1'b0;
      discard_bits = 0;
    end
    rx_state = RX_DISCARD;
  endfunction

  function automatic void start_packet();
    rx_state = RX_IN;
    rx_bits = 0;
    rx_flit_index = 0;
    rx_length = 0;
    rx_crc = CRC_INIT;
    rx_head_stored = 1'b0;
  endfunction

  function automatic void flit_arrived(logic [31:0] flit);
    int unsigned status;
    if (rx_flit_index == 0 && int'(flit[23:20]) > int'(MAX_PAYLOAD)) begin
      tokens_owed++;
      framing_error();
      return;
    end
    if (rx_flit_index == 0) rx_length = int'(flit[23:20]);
    if (buffer_full()) begin
      tokens_owed++;
      framing_error();
      return;
    end
    if (rx_flit_index <= rx_length) begin
      rx_crc = crc_word(rx_crc, flit);
      push_entry(flit, (rx_flit_index == 0) ? KIND_HEAD : KIND_BODY, NO_END);
      if (rx_flit_index == 0) rx_head_stored = 1'b1;
      rx_flit_index++;
      return;
    end
    if (flit == {16'h0000, rx_crc}) status = ST_GOOD;
    else if (flit == {16'h0000, ~rx_crc}) begin
      status = ST_STOMPED;
      n_stomped++;
    end else begin
      status = ST_BAD_CRC;
      n_crc_errors++;
    end
    push_entry(flit, KIND_END, int'(status));
    rx_head_stored = 1'b0;
    rx_state = RX_TRAILER_DONE;
  endfunction

  function automatic void link_data_bit(logic b);
    if (!rx_locked) return;
    quiet_timer = 0;
    case (rx_state)
      RX_IN: begin
        rx_shift = {b, rx_shift[31:1]};
        rx_bits++;
        if (rx_bits == FLIT_BITS) begin
          rx_bits = 0;
          flit_arrived(rx_shift);
        end
      end
      RX_DISCARD: begin
        discard_bits++;
        if (discard_bits == FLIT_BITS) begin
          discard_bits = 0;
          if (!discard_partial) tokens_owed++;
          discard_partial = 1'b0;
        end
      end
      default: begin
        framing_error();
        discard_bits = 1;
      end
    endcase
  endfunction

  function automatic void link_inserted(logic [4:0] info);
    if (info == INFO_TOKEN) begin
      n_tokens_received++;
      if (drop_tokens_received > 0) drop_tokens_received--;
      else if (tx_up && credits < DEPTH) credits++;
    end else if (info == INFO_RREQ) trigger_resync(1'b1);
    else if (info == INFO_XOFF) begin
      n_xoff_received++;
      stopped = 1'b1;
      lease_timer = 0;
    end else if (info == INFO_XON) stopped = 1'b0;
    else if (info[4]) begin
      if (resync_outstanding && info[3] == resync_id) begin
        n_racks_taken++;
        credits = (int'(info[2:0]) > int'(resync_flits)) ? int'(info[2:0]) - resync_flits : 0;
        tx_up = 1'b1;
        resync_outstanding = 1'b0;
        if (resync_again) begin
          resync_again = 1'b0;
          resync_due   = 1'b1;
        end
      end
    end
  endfunction

  function automatic void link_boundary(logic [4:0] info);
    if (info == INFO_RESYNC || info == INFO_RESYNC + 5'd1) begin
      rack_pending = 1'b1;
      rack_id = info[0];
      rack_free = DEPTH - buf_data.size();
      tokens_owed = 0;
    end
    if (rx_state == RX_IN && rx_bits != 0) begin
      framing_error();
      return;
    end
    if (rx_state == RX_DISCARD) begin
      discard_bits = 0;
      discard_partial = 1'b0;
    end
    case (info)
      INFO_START: begin
        if (rx_state == RX_OUT || rx_state == RX_DISCARD) start_packet();
        else framing_error();
      end
      INFO_END: begin
        if (rx_state == RX_TRAILER_DONE) rx_state = RX_OUT;
        else if (rx_state != RX_DISCARD) framing_error();
      end
      INFO_ABORT: begin
        if (rx_state == RX_IN) begin
          end_open_packet(ST_ABORTED);
          rx_state = RX_OUT;
        end else if (rx_state == RX_TRAILER_DONE) framing_error();
      end
      default: begin
        if (rx_state == RX_TRAILER_DONE) framing_error();
      end
    endcase
  endfunction

  function automatic void link_symbol(logic [5:0] code);
    bit valid = (^code == 1'b0) && info_assigned(code[4:0]);
    if (!rx_locked) begin
      if (valid) begin
        lock_count++;
        if (lock_count >= 2) begin
          rx_locked = 1'b1;
          quiet_timer = 0;
          rx_state = RX_DISCARD;
          discard_bits = 0;
          discard_partial = 1'b1;
        end
      end else lock_count = 0;
      return;
    end
    if (!valid) begin
      framing_error();
      return;
    end
    quiet_timer = 0;
    if (is_boundary(code[4:0])) link_boundary(code[4:0]);
    else link_inserted(code[4:0]);
  endfunction

  function automatic void link_violation();
    if (!rx_locked) begin
      lock_count = 0;
      return;
    end
    framing_error();
  endfunction

  function automatic void lock_lost();
    if (rx_state == RX_IN || rx_state == RX_TRAILER_DONE) framing_error();
    rx_locked  = 1'b0;
    lock_count = 0;
    n_lock_losses++;
    rx_state = RX_DISCARD;
    tx_up = 1'b0;
    credits = 0;
    resync_due = 1'b0;
    resync_outstanding = 1'b0;
    resync_again = 1'b0;
  endfunction

  // busy accounting: the time since the previous decoded event goes to this one
  function automatic void account(bit idle);
    if (measuring && !idle) busy_cycles += int'(cycle - last_event_cycle);
    last_event_cycle = cycle;
  endfunction

  // oversampling decoder

  function automatic void decoded_bit(logic b);
    if (dec_in_symbol) begin
      dec_code[dec_symbol_bits] = b;
      dec_symbol_bits++;
      if (dec_symbol_bits == 6) begin
        dec_in_symbol = 1'b0;
        account(dec_code == code_word(INFO_IDLE));
        link_symbol(dec_code);
      end
    end else begin
      account(1'b0);
      link_data_bit(b);
    end
  endfunction

  function automatic void decoded_sync();
    if (dec_in_symbol) begin
      account(1'b0);
      link_violation();
    end
    dec_in_symbol   = 1'b1;
    dec_symbol_bits = 0;
  endfunction

  function automatic void decoded_violation();
    dec_aligned   = 1'b0;
    dec_in_symbol = 1'b0;
    account(1'b0);
    link_violation();
  endfunction

  function automatic void rx_cycle();
    bit level = rx_sync;
    bit toggled;
    bit used = 1'b0;
    rx_sync = rx_meta;
    rx_meta = i_rx;
    toggled = level != dec_prev;

    if (dec_aligned) begin
      dec_count++;
      if (toggled) begin
        used = 1'b1;
        if (dec_count >= 2 && dec_count <= 5) begin
        end else if (dec_count >= 6 && dec_count <= 10) begin
          dec_count = 0;
          decoded_bit(level);
        end else if (!level && dec_count >= 14 && dec_count <= 18) begin
          dec_count = 0;
          decoded_sync();
        end else begin
          decoded_violation();
          used = 1'b0;
        end
      end else if (!level && dec_count >= 11) decoded_violation();
      else if (level && dec_count > 18) decoded_violation();
    end
    if (!dec_aligned && !used && toggled) begin
      if (!level && dec_high >= 10 && dec_high <= 18) begin
        dec_aligned = 1'b1;
        dec_count   = 0;
        decoded_sync();
      end else if (dec_run >= 6 && dec_run <= 10) begin
        // two equal half-bits end on a bit boundary, so this edge is mid-bit
        dec_aligned = 1'b1;
        dec_count   = 0;
        decoded_bit(level);
      end
    end
    dec_high = level ? dec_high + 1 : 0;
    dec_run  = toggled ? 1 : dec_run + 1;
    dec_prev = level;

    if (rx_locked) begin
      quiet_timer++;
      if (quiet_timer >= DOWN_CYCLES) lock_lost();
    end
  endfunction

  // engine

  always @(posedge clk) begin
    cycle++;
    if (measuring) total_cycles++;
    rx_cycle();
    read_buffer();
    tx_cycle();
    tx_wire <= tx_level;
  end

  // task interface

  task automatic send_packet(input logic [31:0] words[$], input int unsigned mode = 0);
    foreach (words[i]) tx_queue_words.push_back(words[i]);
    tx_queue_len.push_back(words.size());
    tx_queue_mode.push_back(mode);
  endtask

  task automatic wait_sent();
    do @(posedge clk); while (tx_queue_len.size() != 0 || cur_active || ending);
  endtask

  function automatic int unsigned rx_count();
    return rx_store_len.size();
  endfunction

  task automatic get_packet(output logic [31:0] words[$], output int unsigned status,
                            input int unsigned timeout_cycles, output bit got);
    int unsigned waited = 0;
    int unsigned count;
    words.delete();
    status = ST_ABORTED;
    got = 1'b0;
    while (rx_store_len.size() == 0 && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (rx_store_len.size() == 0) return;
    count  = rx_store_len.pop_front();
    status = rx_store_status.pop_front();
    for (int i = 0; i < count; i++) words.push_back(rx_store_words.pop_front());
    got = 1'b1;
  endtask

  task automatic set_noise(input real half_bit_flip_rate);
    flip_threshold = longint'(half_bit_flip_rate * 4294967296.0);
  endtask

  task automatic set_hold(input bit value);
    hold = value;
  endtask

  task automatic set_stop(input bit stop);
    if (stop && !stop_request) begin
      xoff_pending = 1'b1;
      xoff_timer   = 0;
    end
    if (!stop && stop_request) begin
      xoff_pending = 1'b0;
      xon_pending  = 1'b1;
    end
    stop_request = stop;
  endtask

  task automatic drop_next(input int unsigned what);
    case (what)
      0: drop_tokens_sent++;
      1: drop_racks_sent++;
      2: drop_markers_sent++;
      default: drop_tokens_received++;
    endcase
  endtask

  task automatic forge_token();
    forged_tokens++;
  endtask

  function automatic bit link_up();
    return rx_locked && tx_up;
  endfunction

  task automatic wait_link_up(input int unsigned timeout_cycles, output bit up);
    int unsigned waited = 0;
    while (!link_up() && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end
    up = link_up();
  endtask

  task automatic start_busy_measure();
    busy_cycles = 0;
    total_cycles = 0;
    last_event_cycle = cycle;
    measuring = 1'b1;
  endtask

  task automatic stop_busy_measure();
    measuring = 1'b0;
  endtask

  // the packet on the wire is lost; queued packets wait for the link
  task automatic reset_link(input int unsigned low_cycles = 512);
    if (cur_active) give_up_packet();
    force_low_cycles = low_cycles;
    unit_count = 0;
    unit_index = 0;
    half_phase = 0;
    flit_bits_left = 0;
    cur_active = 1'b0;
    ending = 1'b0;
    tx_up = 1'b0;
    credits = 0;
    resync_due = 1'b0;
    resync_outstanding = 1'b0;
    resync_again = 1'b0;
    stopped = 1'b0;
    rack_pending = 1'b0;
    tokens_owed = 0;
    rreq_pending = 1'b0;
    while (force_low_cycles > 0) @(posedge clk);
  endtask

  task automatic force_resync();
    trigger_resync(1'b1);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int unsigned rx_occupancy();
    return buf_data.size();
  endfunction

  // the header of the oldest packet given up and not yet taken
  function automatic bit take_gave_up(output logic [31:0] header);
    header = '0;
    if (gave_up_heads.size() == 0) return 1'b0;
    header = gave_up_heads.pop_front();
    return 1'b1;
  endfunction

  // a packet whose header is stored and whose trailer has not arrived
  function automatic bit header_in_progress();
    return rx_state == RX_IN && rx_head_stored;
  endfunction

endmodule
