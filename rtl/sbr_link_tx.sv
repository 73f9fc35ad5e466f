module sbr_link_tx
  import sbr_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  flit_t     i_flit,
    input  logic      i_valid,
    output logic      o_ready,
    input  logic      i_up,
    input  logic      i_credit_ok,
    input  logic      i_stop,
    input  logic      i_marker_req,
    input  logic      i_marker_id,
    output logic      o_marker_sent,
    input  logic      i_insert_valid,
    input  sym_info_t i_insert_info,
    output logic      o_insert_sent,
    output logic      o_flit_sent,
    output logic      o_packet_sent,
    output logic      o_credit_wait,
    output logic      o_tx
);

  localparam int unsigned SYM_INDEX_W = $clog2(SYMBOL_BITS);
  localparam logic [SYM_INDEX_W-1:0] LAST_SYM_BIT = SYM_INDEX_W'(SYMBOL_BITS - 1);

  // half-bit pairs {first, second}
  localparam logic [1:0] SYNC_HEAD = 2'b11;
  localparam logic [1:0] SYNC_TAIL = 2'b10;

  function automatic logic [1:0] manchester(logic value);
    return {~value, value};
  endfunction

  logic                        next;
  logic      [            1:0] pair_r;
  logic      [            1:0] pair_nxt;

  logic                        sym_busy_r;
  logic                        sym_busy_nxt;
  logic      [SYM_INDEX_W-1:0] sym_index_r;
  logic      [SYM_INDEX_W-1:0] sym_index_nxt;
  logic      [  CODE_BITS-1:0] sym_code_r;
  logic      [  CODE_BITS-1:0] sym_code_nxt;

  logic                        flit_busy;
  logic      [     FLIT_W-1:0] shift_r;
  logic      [     FLIT_W-1:0] shift_nxt;
  logic                        trailer_r;
  logic                        trailer_nxt;

  logic                        packet_open_r;
  logic                        packet_open_nxt;
  logic                        end_due_r;
  logic                        end_due_nxt;

  logic                        accept;
  logic                        discard;
  logic                        is_head;
  logic                        is_end;
  logic                        is_abort;
  logic                        start_symbol;
  sym_info_t                   symbol_info;

  logic                        crc_init;
  logic                        crc_bit_valid;
  logic                        crc_bit;
  logic      [      CRC_W-1:0] crc;
  logic      [     FLIT_W-1:0] trailer_data;

  // the shift register carries a marker bit above the data still to send, so
  // it reads one between flits and needs no bit counter
  assign flit_busy = (shift_r[FLIT_W-1:1] != '0);

  assign is_head = (i_flit.kind == KIND_HEAD);
  assign is_end = (i_flit.kind == KIND_END_GOOD) || (i_flit.kind == KIND_END_BAD);
  assign is_abort = (i_flit.kind == KIND_END_BAD) && !i_flit.data[END_TRAILER_SEEN_BIT];
  assign trailer_data = {{(FLIT_W - CRC_W) {1'b0}}, crc ^ {CRC_W{i_flit.kind == KIND_END_BAD}}};

  // flits that never reach the wire: everything while DOWN, and a stray
  // flit (such as a lone END_BAD) offered outside a packet
  assign discard = !i_up || (!packet_open_r && !is_head);
  // the DOWN discard path takes nothing while in reset
  assign o_ready = i_rst_n && i_valid && (discard || accept);

  // a flit that would start now but for a credit
  assign o_credit_wait = i_valid && i_up && !i_credit_ok &&
      (packet_open_r ? (!end_due_r && !is_abort) : !i_stop);

  // one decision per bit time, two cycles ahead of the bit
  always_comb begin
    pair_nxt        = pair_r;
    sym_busy_nxt    = sym_busy_r;
    sym_index_nxt   = sym_index_r;
    sym_code_nxt    = sym_code_r;
    shift_nxt       = shift_r;
    trailer_nxt     = trailer_r;
    packet_open_nxt = packet_open_r;
    end_due_nxt     = end_due_r;
    accept          = 1'b0;
    start_symbol    = 1'b0;
    symbol_info     = SYM_IDLE;
    o_marker_sent   = 1'b0;
    o_insert_sent   = 1'b0;
    o_flit_sent     = 1'b0;
    o_packet_sent   = 1'b0;
    crc_init        = 1'b0;
    crc_bit_valid   = 1'b0;
    crc_bit         = shift_r[0];

    if (next) begin
      if (sym_busy_r) begin
        // rest of a symbol: second sync bit, then the code word
        sym_index_nxt = sym_index_r + 1'b1;
        if (sym_index_r == SYM_INDEX_W'(1)) begin
          pair_nxt = SYNC_TAIL;
        end else begin
          pair_nxt     = manchester(sym_code_r[0]);
          sym_code_nxt = sym_code_r >> 1;
        end
        if (sym_index_r == LAST_SYM_BIT) begin
          sym_busy_nxt = 1'b0;
        end
      end else if (i_insert_valid) begin
        start_symbol  = 1'b1;
        symbol_info   = i_insert_info;
        o_insert_sent = 1'b1;
      end else if (flit_busy) begin
        pair_nxt      = manchester(shift_r[0]);
        shift_nxt     = shift_r >> 1;
        crc_bit_valid = !trailer_r;
        if (shift_nxt[FLIT_W-1:1] == '0) begin
          end_due_nxt = trailer_r;
        end
      end else if (end_due_r) begin
        start_symbol    = 1'b1;
        symbol_info     = SYM_END;
        end_due_nxt     = 1'b0;
        packet_open_nxt = 1'b0;
        o_packet_sent   = 1'b1;
      end else if (packet_open_r && (!i_up || (i_valid && is_abort))) begin
        // the stream flit that asked for the abort is taken here; while
        // DOWN the stream is drained through the discard path instead
        start_symbol    = 1'b1;
        symbol_info     = SYM_ABORT;
        accept          = i_up;
        packet_open_nxt = 1'b0;
        o_packet_sent   = 1'b1;
      end else if (i_marker_req) begin
        start_symbol  = 1'b1;
        symbol_info   = i_marker_id ? SYM_RESYNC1 : SYM_RESYNC0;
        o_marker_sent = 1'b1;
      end else if (packet_open_r && i_valid && i_credit_ok) begin
        // first data bit goes out with the load
        accept      = 1'b1;
        o_flit_sent = 1'b1;
        trailer_nxt = is_end;
        if (is_end) begin
          pair_nxt  = manchester(trailer_data[0]);
          shift_nxt = {1'b1, trailer_data[FLIT_W-1:1]};
        end else begin
          pair_nxt      = manchester(i_flit.data[0]);
          shift_nxt     = {1'b1, i_flit.data[FLIT_W-1:1]};
          crc_bit_valid = 1'b1;
          crc_bit       = i_flit.data[0];
        end
      end else if (!packet_open_r && i_valid && is_head && i_up && i_credit_ok && !i_stop) begin
        start_symbol    = 1'b1;
        symbol_info     = SYM_START;
        packet_open_nxt = 1'b1;
        crc_init        = 1'b1;
      end else begin
        start_symbol = 1'b1;
        symbol_info  = SYM_IDLE;
      end

      if (start_symbol) begin
        pair_nxt      = SYNC_HEAD;
        sym_busy_nxt  = 1'b1;
        sym_index_nxt = SYM_INDEX_W'(1);
        sym_code_nxt  = sym_code(symbol_info);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r        <= '0;
      sym_busy_r    <= 1'b0;
      sym_index_r   <= '0;
      sym_code_r    <= '0;
      shift_r       <= FLIT_W'(1);
      trailer_r     <= 1'b0;
      packet_open_r <= 1'b0;
      end_due_r     <= 1'b0;
    end else begin
      pair_r        <= pair_nxt;
      sym_busy_r    <= sym_busy_nxt;
      sym_index_r   <= sym_index_nxt;
      sym_code_r    <= sym_code_nxt;
      shift_r       <= shift_nxt;
      trailer_r     <= trailer_nxt;
      packet_open_r <= packet_open_nxt;
      end_due_r     <= end_due_nxt;
    end
  end

  sbr_crc16 u_crc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init     (crc_init),
      .i_bit_valid(crc_bit_valid),
      .i_bit      (crc_bit),
      .o_crc      (crc)
  );

  sbr_man_tx u_man_tx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_first (pair_r[1]),
      .i_second(pair_r[0]),
      .o_next  (next),
      .o_tx    (o_tx)
  );

`ifndef SYNTHESIS
  // stream handshake
  a_ready_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> i_valid);

  // boundary work only between flits
  a_marker_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_marker_sent |-> !flit_busy && !sym_busy_r && !end_due_r);

  a_packet_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_packet_sent |-> !flit_busy && !sym_busy_r && packet_open_r);

  // a flit never starts without a credit
  a_flit_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flit_sent |-> i_credit_ok && i_up && packet_open_r);

  // the trailer is the last flit of a packet
  a_end_follows_trailer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_due_r |-> packet_open_r && !flit_busy);

  // one action per decision
  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_marker_sent, o_insert_sent, o_flit_sent, o_packet_sent}
  ));
`endif

endmodule
