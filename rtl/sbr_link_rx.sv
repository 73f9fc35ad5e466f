module sbr_link_rx
  import sbr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_rx,
    output logic                            o_bit_write,
    output logic       [$clog2(FLIT_W)-1:0] o_bit_index,
    output logic                            o_bit,
    output logic                            o_push,
    output flit_kind_e                      o_push_kind,
    output logic                            o_abort,
    input  logic                            i_buf_full,
    output logic                            o_token_return,
    output logic                            o_rx_token,
    output logic                            o_rx_rreq,
    output logic                            o_rx_xoff,
    output logic                            o_rx_xon,
    output logic                            o_rx_resync,
    output logic                            o_rx_resync_id,
    output logic                            o_rx_rack,
    output logic                            o_rx_rack_id,
    output logic       [   RACK_FREE_W-1:0] o_rx_rack_free,
    output logic                            o_frame_error,
    output logic                            o_crc_error,
    output logic                            o_stomped,
    output logic                            o_locked
);

  localparam int unsigned BIT_COUNT_W = $clog2(FLIT_BITS);
  localparam int unsigned DOWN_CYCLES = DOWN_BIT_TIMES * CYCLES_PER_BIT;
  localparam int unsigned DOWN_W = $clog2(DOWN_CYCLES);
  localparam logic [BIT_COUNT_W-1:0] LAST_BIT = BIT_COUNT_W'(FLIT_BITS - 1);
  localparam logic [DOWN_W-1:0] DOWN_LAST = DOWN_W'(DOWN_CYCLES - 1);
  localparam logic [RACK_FREE_W-1:0] RACK_FREE_MAX = RACK_FREE_W'(BUF_DEPTH);
  localparam int unsigned LEN_LSB = ARG_W + SEQ_W;
  localparam int unsigned CRC_INDEX_W = $clog2(CRC_W);
  localparam logic [BIT_COUNT_W-1:0] LEN_FIRST = BIT_COUNT_W'(LEN_LSB);
  localparam logic [BIT_COUNT_W-1:0] LEN_LAST = BIT_COUNT_W'(LEN_LSB + LEN_W - 1);
  localparam logic [BIT_COUNT_W-1:0] CRC_LAST = BIT_COUNT_W'(CRC_W - 1);
  localparam logic [LEN_W-1:0] LEN_MAX = LEN_W'(MAX_PAYLOAD);
  localparam logic [LEN_W-1:0] LAST_PAYLOAD = 1;
  localparam sym_info_t RACK_FIELDS = sym_info_t'((1 << (RACK_ID_BIT + 1)) - 1);
  localparam logic [CODE_BITS-1:0] CODE_MARKER = {1'b1, {(CODE_BITS - 1) {1'b0}}};

  typedef enum logic [1:0] {
    LOCK_DOWN = 2'd0,
    LOCK_ONE  = 2'd1,
    LOCK_UP   = 2'd2
  } lock_e;

  typedef enum logic [2:0] {
    PKT_OUTSIDE  = 3'd0,
    PKT_DISCARD  = 3'd1,
    PKT_HEAD     = 3'd2,
    PKT_BODY     = 3'd3,
    PKT_TRAILER  = 3'd4,
    PKT_WAIT_END = 3'd5
  } pkt_e;

  // line decoder
  logic line;
  logic bit_valid;
  logic bit_value;
  logic sync_mark;
  logic violation;

  sbr_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_rx),
      .o_sync (line)
  );

  sbr_man_rx u_man_rx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_line     (line),
      .o_bit_valid(bit_valid),
      .o_bit      (bit_value),
      .o_sync     (sync_mark),
      .o_violation(violation)
  );

  // code word collection
  // A marker bit is loaded at the sync and shifted down with the code bits.
  // It reaches bit 0 after five bits, so the sixth bit completes the word.
  logic      [CODE_BITS-1:0] code_r;
  logic      [CODE_BITS-1:0] code_nxt;
  logic      [CODE_BITS-1:0] code_word;
  logic                      code_active;
  logic                      code_done;
  logic                      data_bit;
  sym_info_t                 info;
  logic                      is_boundary;
  logic                      is_inserted;
  logic                      valid_symbol;
  logic                      line_error;

  assign code_active = |code_r;
  assign code_done = bit_valid & code_r[0];
  assign data_bit = bit_valid & ~code_active;
  assign code_word = {bit_value, code_r[CODE_BITS-1:1]};
  assign info = code_word[INFO_BITS-1:0];

  always_comb begin
    code_nxt = code_r;
    if (sync_mark) begin
      code_nxt = CODE_MARKER;
    end else if (violation || code_done) begin
      code_nxt = '0;
    end else if (bit_valid && code_active) begin
      code_nxt = code_word;
    end
  end

  // symbol table
  always_comb begin
    is_boundary = 1'b0;
    is_inserted = 1'b0;
    case (info)
      SYM_IDLE, SYM_START, SYM_END, SYM_ABORT, SYM_RESYNC0, SYM_RESYNC1: is_boundary = 1'b1;
      SYM_TOKEN, SYM_RREQ, SYM_XOFF, SYM_XON: is_inserted = 1'b1;
      default: begin
        is_inserted = ((info & ~RACK_FIELDS) == SYM_RACK_BASE) && (info[RACK_FREE_W-1:0] <= RACK_FREE_MAX);
      end
    endcase
  end

  // A sync that arrives before the sixth code bit breaks the open symbol.
  assign valid_symbol = code_done & ~^code_word & (is_boundary | is_inserted);
  assign line_error   = violation | (code_done & ~valid_symbol) | (sync_mark & code_active);

  // receive lock
  lock_e              lock_r;
  lock_e              lock_nxt;
  logic  [DOWN_W-1:0] down_timer_r;
  logic               activity;
  logic               locked;
  logic               lock_drop;

  assign activity = data_bit | valid_symbol;
  assign locked   = (lock_r == LOCK_UP);

  always_comb begin
    lock_nxt  = lock_r;
    lock_drop = 1'b0;
    if (!activity && down_timer_r == DOWN_LAST) begin
      lock_nxt  = LOCK_DOWN;
      lock_drop = locked;
    end else begin
      case (lock_r)
        LOCK_DOWN: begin
          if (valid_symbol) lock_nxt = LOCK_ONE;
        end
        LOCK_ONE: begin
          if (valid_symbol) lock_nxt = LOCK_UP;
          else if (line_error) lock_nxt = LOCK_DOWN;
        end
        LOCK_UP: ;
        default: lock_nxt = LOCK_DOWN;
      endcase
    end
  end

  // packet framing
  pkt_e                         pkt_r;
  pkt_e                         pkt_nxt;
  logic       [BIT_COUNT_W-1:0] bit_count_r;
  logic       [BIT_COUNT_W-1:0] bit_count_nxt;
  logic       [      LEN_W-1:0] remaining_r;
  logic       [      LEN_W-1:0] remaining_nxt;
  logic       [      CRC_W-1:0] crc;
  logic                         crc_init;
  logic                         crc_bit_valid;
  logic                         in_flit;
  logic                         header_stored;
  logic                         length_bit;
  logic                         crc_bit;
  logic                         good_r;
  logic                         good_nxt;
  logic                         stomped_r;
  logic                         stomped_nxt;
  logic                         bit_write;
  logic                         push_nxt;
  flit_kind_e                   kind_r;
  flit_kind_e                   kind_nxt;
  logic                         push_r;
  logic                         abort;
  logic                         token_return;
  logic                         frame_error;

  assign in_flit = (pkt_r == PKT_HEAD) || (pkt_r == PKT_BODY) || (pkt_r == PKT_TRAILER);
  assign header_stored = (pkt_r == PKT_BODY) || (pkt_r == PKT_TRAILER);
  assign length_bit = (bit_count_r >= LEN_FIRST) && (bit_count_r <= LEN_LAST);

  // trailer check, one bit at a time against the held crc
  assign crc_bit = (bit_count_r <= CRC_LAST) && crc[bit_count_r[CRC_INDEX_W-1:0]];
  assign good_nxt = (good_r || bit_count_r == '0) && (bit_value == crc_bit);
  assign stomped_nxt = (stomped_r || bit_count_r == '0) &&
      (bit_value == ((bit_count_r <= CRC_LAST) && !crc_bit));

  always_comb begin
    pkt_nxt       = pkt_r;
    bit_count_nxt = bit_count_r;
    remaining_nxt = remaining_r;
    crc_init      = 1'b0;
    crc_bit_valid = 1'b0;
    push_nxt      = 1'b0;
    kind_nxt      = kind_r;
    abort         = 1'b0;
    token_return  = 1'b0;
    frame_error   = 1'b0;
    bit_write     = 1'b0;

    if (!locked) begin
      pkt_nxt       = PKT_DISCARD;
      bit_count_nxt = '0;
    end else if (line_error || lock_drop) begin
      // violation, code error or loss of lock
      frame_error   = line_error || in_flit || (pkt_r == PKT_WAIT_END);
      abort         = header_stored;
      pkt_nxt       = PKT_DISCARD;
      bit_count_nxt = '0;
    end else if (data_bit) begin
      bit_count_nxt = bit_count_r + 1'b1;
      case (pkt_r)
        PKT_DISCARD: begin
          token_return = (bit_count_r == LAST_BIT);
        end
        PKT_HEAD, PKT_BODY, PKT_TRAILER: begin
          if (bit_count_r == '0 && i_buf_full) begin
            // A flit is assembled in its buffer slot and must find the slot
            // free at its first bit. The count cannot rise before the push,
            // and the discard count returns the credit of a dropped flit.
            frame_error = 1'b1;
            abort       = header_stored;
            pkt_nxt     = PKT_DISCARD;
          end else begin
            bit_write     = (pkt_r != PKT_TRAILER);
            crc_bit_valid = (pkt_r != PKT_TRAILER);
            if (pkt_r == PKT_HEAD && length_bit) begin
              remaining_nxt = {bit_value, remaining_r[LEN_W-1:1]};
            end
            if (bit_count_r == LAST_BIT) begin
              if (pkt_r == PKT_HEAD) begin
                if (remaining_r > LEN_MAX) begin
                  frame_error  = 1'b1;
                  token_return = 1'b1;
                  pkt_nxt      = PKT_DISCARD;
                end else begin
                  push_nxt = 1'b1;
                  kind_nxt = KIND_HEAD;
                  pkt_nxt  = (remaining_r == '0) ? PKT_TRAILER : PKT_BODY;
                end
              end else if (pkt_r == PKT_BODY) begin
                push_nxt      = 1'b1;
                kind_nxt      = KIND_BODY;
                remaining_nxt = remaining_r - 1'b1;
                if (remaining_r == LAST_PAYLOAD) pkt_nxt = PKT_TRAILER;
              end else begin
                push_nxt = 1'b1;
                kind_nxt = good_nxt ? KIND_END_GOOD : KIND_END_BAD;
                pkt_nxt  = PKT_WAIT_END;
              end
            end
          end
        end
        PKT_OUTSIDE, PKT_WAIT_END: begin
          // a bit outside a packet or after the trailer
          frame_error   = 1'b1;
          pkt_nxt       = PKT_DISCARD;
          bit_count_nxt = BIT_COUNT_W'(1);
        end
        default: pkt_nxt = PKT_DISCARD;
      endcase
    end else if (valid_symbol && is_boundary) begin
      bit_count_nxt = '0;
      case (pkt_r)
        PKT_HEAD, PKT_BODY, PKT_TRAILER: begin
          if (bit_count_r != '0 || info == SYM_START || info == SYM_END) begin
            frame_error = 1'b1;
            abort       = header_stored;
            pkt_nxt     = PKT_DISCARD;
          end else if (info == SYM_ABORT) begin
            abort   = header_stored;
            pkt_nxt = PKT_OUTSIDE;
          end
        end
        PKT_WAIT_END: begin
          if (info == SYM_END) begin
            pkt_nxt = PKT_OUTSIDE;
          end else begin
            frame_error = 1'b1;
            pkt_nxt     = PKT_DISCARD;
          end
        end
        PKT_OUTSIDE: begin
          if (info == SYM_END) begin
            frame_error = 1'b1;
            pkt_nxt     = PKT_DISCARD;
          end
        end
        PKT_DISCARD: ;
        default: pkt_nxt = PKT_DISCARD;
      endcase

      // START always opens a packet, also the one that broke the previous
      if (info == SYM_START) begin
        pkt_nxt  = PKT_HEAD;
        crc_init = 1'b1;
      end
    end
  end

  sbr_crc16 u_crc16 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init     (crc_init),
      .i_bit_valid(crc_bit_valid),
      .i_bit      (bit_value),
      .o_crc      (crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r       <= '0;
      lock_r       <= LOCK_DOWN;
      down_timer_r <= '0;
      pkt_r        <= PKT_DISCARD;
      bit_count_r  <= '0;
      remaining_r  <= '0;
      good_r       <= 1'b0;
      stomped_r    <= 1'b0;
      push_r       <= 1'b0;
      kind_r       <= KIND_HEAD;
    end else begin
      code_r       <= code_nxt;
      lock_r       <= lock_nxt;
      down_timer_r <= activity ? '0 : down_timer_r + 1'b1;
      pkt_r        <= pkt_nxt;
      bit_count_r  <= bit_count_nxt;
      remaining_r  <= remaining_nxt;
      push_r       <= push_nxt;
      kind_r       <= kind_nxt;
      if (data_bit && pkt_r == PKT_TRAILER) begin
        good_r    <= good_nxt;
        stomped_r <= stomped_nxt;
      end
    end
  end

  // header and payload bits go straight into the open buffer slot
  assign o_bit_write = bit_write;
  assign o_bit_index = bit_count_r;
  assign o_bit = bit_value;

  assign o_push = push_r;
  assign o_push_kind = kind_r;
  // aborts, returned credits and framing errors leave in the cycle of their cause
  assign o_abort = abort;
  assign o_token_return = token_return;
  assign o_frame_error = frame_error;
  // the trailer flags hold their result through the push of the end entry
  assign o_crc_error = push_r && (kind_r == KIND_END_BAD) && !stomped_r;
  assign o_stomped = push_r && (kind_r == KIND_END_BAD) && stomped_r;
  assign o_locked = locked;

  // received symbols toward the credit logic
  // Symbol pulses are decoded in the cycle the code word completes, straight
  // from the decoder flops. The id and free fields are valid with the pulse only.
  logic symbol_valid;

  assign symbol_valid = valid_symbol & locked;
  assign o_rx_token = symbol_valid && (info == SYM_TOKEN);
  assign o_rx_rreq = symbol_valid && (info == SYM_RREQ);
  assign o_rx_xoff = symbol_valid && (info == SYM_XOFF);
  assign o_rx_xon = symbol_valid && (info == SYM_XON);
  assign o_rx_resync = symbol_valid && ({info[INFO_BITS-1:1], 1'b0} == SYM_RESYNC0);
  assign o_rx_resync_id = info[0];
  assign o_rx_rack = symbol_valid && ((info & ~RACK_FIELDS) == SYM_RACK_BASE);
  assign o_rx_rack_id = info[RACK_ID_BIT];
  assign o_rx_rack_free = info[RACK_FREE_W-1:0];

`ifndef SYNTHESIS
  push_abort_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_push && o_abort));

  push_token_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_push && o_token_return));

  push_when_locked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_push || o_abort) |-> $past(o_locked));

  push_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |=> !o_push);

  pkt_state_legal_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pkt_r inside {PKT_OUTSIDE, PKT_DISCARD,
                                                                         PKT_HEAD, PKT_BODY,
                                                                         PKT_TRAILER, PKT_WAIT_END});

  // the header collects its length field here before it is checked
  remaining_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_stored |-> remaining_r <= LEN_MAX);

  rack_free_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_rack |-> o_rx_rack_free <= RACK_FREE_MAX);

  symbol_pulse_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rx_token, o_rx_rreq, o_rx_xoff, o_rx_xon, o_rx_resync, o_rx_rack}
  ));

  unlocked_quiet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_locked |=> !(o_push || o_abort || o_token_return || o_rx_token || o_rx_rack || o_rx_resync));
`endif

endmodule
