module sbr_link_rx
  import sbr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_rx,
    output logic                    o_push,
    output flit_t                   o_push_flit,
    output logic                    o_abort,
    input  logic                    i_buf_full,
    output logic                    o_token_return,
    output logic                    o_rx_token,
    output logic                    o_rx_rreq,
    output logic                    o_rx_xoff,
    output logic                    o_rx_xon,
    output logic                    o_rx_resync,
    output logic                    o_rx_resync_id,
    output logic                    o_rx_rack,
    output logic                    o_rx_rack_id,
    output logic  [RACK_FREE_W-1:0] o_rx_rack_free,
    output logic                    o_frame_error,
    output logic                    o_crc_error,
    output logic                    o_stomped,
    output logic                    o_locked
);

  localparam int unsigned BIT_COUNT_W = $clog2(FLIT_BITS);
  localparam int unsigned DOWN_CYCLES = DOWN_BIT_TIMES * CYCLES_PER_BIT;
  localparam int unsigned DOWN_W = $clog2(DOWN_CYCLES);
  localparam logic [BIT_COUNT_W-1:0] LAST_BIT = BIT_COUNT_W'(FLIT_BITS - 1);
  localparam logic [DOWN_W-1:0] DOWN_LAST = DOWN_W'(DOWN_CYCLES - 1);
  localparam logic [RACK_FREE_W-1:0] RACK_FREE_MAX = RACK_FREE_W'(BUF_DEPTH);
  localparam int unsigned LEN_LSB = ARG_W + SEQ_W;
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
  logic       [     FLIT_W-1:0] shift_r;
  logic       [     FLIT_W-1:0] shift_nxt;
  logic       [     FLIT_W-1:0] word;
  logic       [      CRC_W-1:0] crc;
  logic                         crc_init;
  logic                         crc_bit_valid;
  logic                         in_flit;
  logic                         header_stored;
  logic                         trailer_good;
  logic                         trailer_stomped;
  logic       [      LEN_W-1:0] length;
  logic                         push_nxt;
  flit_kind_e                   kind_r;
  flit_kind_e                   kind_nxt;
  logic                         push_r;
  logic                         abort_r;
  logic                         abort_nxt;
  logic                         token_r;
  logic                         token_nxt;
  logic                         frame_error_r;
  logic                         frame_error_nxt;
  logic                         crc_error_r;
  logic                         crc_error_nxt;
  logic                         stomped_r;
  logic                         stomped_nxt;

  assign word = {bit_value, shift_r[FLIT_W-1:1]};
  assign length = word[LEN_LSB+:LEN_W];
  assign in_flit = (pkt_r == PKT_HEAD) || (pkt_r == PKT_BODY) || (pkt_r == PKT_TRAILER);
  assign header_stored = (pkt_r == PKT_BODY) || (pkt_r == PKT_TRAILER);
  assign trailer_good = (word == {{(FLIT_W - CRC_W) {1'b0}}, crc});
  assign trailer_stomped = (word == {{(FLIT_W - CRC_W) {1'b0}}, ~crc});

  always_comb begin
    pkt_nxt         = pkt_r;
    bit_count_nxt   = bit_count_r;
    remaining_nxt   = remaining_r;
    shift_nxt       = shift_r;
    crc_init        = 1'b0;
    crc_bit_valid   = 1'b0;
    push_nxt        = 1'b0;
    kind_nxt        = kind_r;
    abort_nxt       = 1'b0;
    token_nxt       = 1'b0;
    frame_error_nxt = 1'b0;
    crc_error_nxt   = 1'b0;
    stomped_nxt     = 1'b0;

    if (!locked) begin
      pkt_nxt       = PKT_DISCARD;
      bit_count_nxt = '0;
    end else if (line_error || lock_drop) begin
      // violation, code error or loss of lock
      frame_error_nxt = line_error || in_flit || (pkt_r == PKT_WAIT_END);
      abort_nxt       = header_stored;
      pkt_nxt         = PKT_DISCARD;
      bit_count_nxt   = '0;
    end else if (data_bit) begin
      bit_count_nxt = bit_count_r + 1'b1;
      case (pkt_r)
        PKT_DISCARD: begin
          token_nxt = (bit_count_r == LAST_BIT);
        end
        PKT_HEAD, PKT_BODY, PKT_TRAILER: begin
          shift_nxt     = word;
          crc_bit_valid = (pkt_r != PKT_TRAILER);
          if (bit_count_r == LAST_BIT) begin
            if (i_buf_full) begin
              frame_error_nxt = 1'b1;
              token_nxt       = 1'b1;
              abort_nxt       = header_stored;
              pkt_nxt         = PKT_DISCARD;
            end else if (pkt_r == PKT_HEAD) begin
              if (length > LEN_MAX) begin
                frame_error_nxt = 1'b1;
                token_nxt       = 1'b1;
                pkt_nxt         = PKT_DISCARD;
              end else begin
                push_nxt      = 1'b1;
                kind_nxt      = KIND_HEAD;
                remaining_nxt = length;
                pkt_nxt       = (length == '0) ? PKT_TRAILER : PKT_BODY;
              end
            end else if (pkt_r == PKT_BODY) begin
              push_nxt      = 1'b1;
              kind_nxt      = KIND_BODY;
              remaining_nxt = remaining_r - 1'b1;
              if (remaining_r == LAST_PAYLOAD) pkt_nxt = PKT_TRAILER;
            end else begin
              // END_GOOD carries data 0, END_BAD the trailer-seen bit
              push_nxt = 1'b1;
              kind_nxt = trailer_good ? KIND_END_GOOD : KIND_END_BAD;
              shift_nxt = '0;
              shift_nxt[END_TRAILER_SEEN_BIT] = ~trailer_good;
              crc_error_nxt = ~trailer_good & ~trailer_stomped;
              stomped_nxt = trailer_stomped;
              pkt_nxt = PKT_WAIT_END;
            end
          end
        end
        PKT_OUTSIDE, PKT_WAIT_END: begin
          // a bit outside a packet or after the trailer
          frame_error_nxt = 1'b1;
          pkt_nxt         = PKT_DISCARD;
          bit_count_nxt   = BIT_COUNT_W'(1);
        end
        default: pkt_nxt = PKT_DISCARD;
      endcase
    end else if (valid_symbol && is_boundary) begin
      bit_count_nxt = '0;
      case (pkt_r)
        PKT_HEAD, PKT_BODY, PKT_TRAILER: begin
          if (bit_count_r != '0 || info == SYM_START || info == SYM_END) begin
            frame_error_nxt = 1'b1;
            abort_nxt       = header_stored;
            pkt_nxt         = PKT_DISCARD;
          end else if (info == SYM_ABORT) begin
            abort_nxt = header_stored;
            pkt_nxt   = PKT_OUTSIDE;
          end
        end
        PKT_WAIT_END: begin
          if (info == SYM_END) begin
            pkt_nxt = PKT_OUTSIDE;
          end else begin
            frame_error_nxt = 1'b1;
            pkt_nxt         = PKT_DISCARD;
          end
        end
        PKT_OUTSIDE: begin
          if (info == SYM_END) begin
            frame_error_nxt = 1'b1;
            pkt_nxt         = PKT_DISCARD;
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

  // received symbols toward the credit logic
  logic      symbol_valid_r;
  sym_info_t symbol_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r         <= '0;
      lock_r         <= LOCK_DOWN;
      down_timer_r   <= '0;
      pkt_r          <= PKT_DISCARD;
      bit_count_r    <= '0;
      remaining_r    <= '0;
      push_r         <= 1'b0;
      kind_r         <= KIND_HEAD;
      abort_r        <= 1'b0;
      token_r        <= 1'b0;
      frame_error_r  <= 1'b0;
      crc_error_r    <= 1'b0;
      stomped_r      <= 1'b0;
      symbol_valid_r <= 1'b0;
      symbol_info_r  <= '0;
    end else begin
      code_r         <= code_nxt;
      lock_r         <= lock_nxt;
      down_timer_r   <= activity ? '0 : down_timer_r + 1'b1;
      pkt_r          <= pkt_nxt;
      bit_count_r    <= bit_count_nxt;
      remaining_r    <= remaining_nxt;
      push_r         <= push_nxt;
      kind_r         <= kind_nxt;
      abort_r        <= abort_nxt;
      token_r        <= token_nxt;
      frame_error_r  <= frame_error_nxt;
      crc_error_r    <= crc_error_nxt;
      stomped_r      <= stomped_nxt;
      symbol_valid_r <= valid_symbol & locked;
      if (code_done) symbol_info_r <= info;
    end
  end

  // flit data is held in the shift register, which is quiet for several
  // cycles after a flit completes, so the push needs no register of its own
  always_ff @(posedge i_clk) begin
    shift_r <= shift_nxt;
  end

  assign o_push = push_r;
  assign o_push_flit.data = shift_r;
  assign o_push_flit.kind = kind_r;
  assign o_abort = abort_r;
  assign o_token_return = token_r;
  assign o_frame_error = frame_error_r;
  assign o_crc_error = crc_error_r;
  assign o_stomped = stomped_r;
  assign o_locked = locked;

  assign o_rx_token = symbol_valid_r && (symbol_info_r == SYM_TOKEN);
  assign o_rx_rreq = symbol_valid_r && (symbol_info_r == SYM_RREQ);
  assign o_rx_xoff = symbol_valid_r && (symbol_info_r == SYM_XOFF);
  assign o_rx_xon = symbol_valid_r && (symbol_info_r == SYM_XON);
  assign o_rx_resync = symbol_valid_r && ({symbol_info_r[INFO_BITS-1:1], 1'b0} == SYM_RESYNC0);
  assign o_rx_resync_id = symbol_info_r[0];
  assign o_rx_rack = symbol_valid_r && ((symbol_info_r & ~RACK_FIELDS) == SYM_RACK_BASE);
  assign o_rx_rack_id = symbol_info_r[RACK_ID_BIT];
  assign o_rx_rack_free = symbol_info_r[RACK_FREE_W-1:0];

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

  remaining_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) remaining_r <= LEN_MAX);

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
