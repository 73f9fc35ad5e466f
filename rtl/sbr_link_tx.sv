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

  localparam int unsigned SYM_REG_W = CODE_BITS + 2;
  localparam int unsigned BIT_INDEX_W = $clog2(FLIT_BITS);
  localparam int unsigned CRC_INDEX_W = $clog2(CRC_W);
  localparam logic [BIT_INDEX_W-1:0] LAST_BIT = BIT_INDEX_W'(FLIT_BITS - 1);
  localparam logic [BIT_INDEX_W-1:0] CRC_LAST = BIT_INDEX_W'(CRC_W - 1);

  // half-bit pairs {first, second}
  localparam logic [1:0] SYNC_HEAD = 2'b11;

  function automatic logic [1:0] manchester(logic value);
    return {~value, value};
  endfunction

  logic                        next;
  logic      [            1:0] pair_r;
  logic      [            1:0] pair_nxt;

  // rest of a symbol after its first sync bit
  // The second sync bit has the levels of a data zero and goes out first, and
  // a marker bit above the code word empties the register last.
  logic      [  SYM_REG_W-1:0] sym_r;
  logic      [  SYM_REG_W-1:0] sym_nxt;
  logic                        sym_busy;

  // Header and payload bits are sent from the held input, which is taken
  // after the last bit. The trailer is taken at its start and sent from the
  // crc, which holds still until the next packet.
  logic                        flit_busy;
  logic                        held;
  logic      [BIT_INDEX_W-1:0] bit_index_r;
  logic      [BIT_INDEX_W-1:0] bit_index_nxt;
  logic                        flit_bit;
  logic                        trailer_r;
  logic                        trailer_nxt;
  logic                        trailer_bad_r;
  logic                        trailer_bad_nxt;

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

  assign flit_busy = (bit_index_r != '0);
  assign held = flit_busy && !trailer_r;
  assign sym_busy = (sym_r[SYM_REG_W-1:1] != '0);

  assign is_head = (i_flit.kind == KIND_HEAD);
  assign is_end = (i_flit.kind == KIND_END_GOOD) || (i_flit.kind == KIND_END_BAD);
  assign is_abort = (i_flit.kind == KIND_END_BAD) && !i_flit.data[END_TRAILER_SEEN_BIT];

  // A held flit that the receive buffer retags to a bad end sends zeros for
  // its remaining bits and is then taken by an ABORT, which ends the packet.
  always_comb begin
    if (trailer_r) begin
      flit_bit = (bit_index_r <= CRC_LAST) && (crc[bit_index_r[CRC_INDEX_W-1:0]] ^ trailer_bad_r);
    end else begin
      flit_bit = i_flit.data[bit_index_r];
    end
  end

  // flits that never reach the wire: everything while DOWN, and a stray
  // flit (such as a lone END_BAD) offered outside a packet
  assign discard = !i_up || (!packet_open_r && !is_head);
  // The DOWN discard path takes nothing while in reset, and a held flit only
  // after its last bit, also when the send side goes DOWN mid-flit.
  assign o_ready = i_rst_n && i_valid && ((discard && !held) || accept);

  // a flit that would start now but for a credit
  assign o_credit_wait = i_valid && i_up && !i_credit_ok && !held &&
      (packet_open_r ? (!end_due_r && !is_abort) : !i_stop);

  // one decision per bit time, two cycles ahead of the bit
  always_comb begin
    pair_nxt        = pair_r;
    sym_nxt         = sym_r;
    bit_index_nxt   = bit_index_r;
    trailer_nxt     = trailer_r;
    trailer_bad_nxt = trailer_bad_r;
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
    crc_bit         = flit_bit;

    if (next) begin
      if (sym_busy) begin
        pair_nxt = manchester(sym_r[0]);
        sym_nxt  = sym_r >> 1;
      end else if (i_insert_valid) begin
        start_symbol  = 1'b1;
        symbol_info   = i_insert_info;
        o_insert_sent = 1'b1;
      end else if (flit_busy) begin
        pair_nxt      = manchester(flit_bit);
        bit_index_nxt = bit_index_r + 1'b1;
        crc_bit_valid = !trailer_r;
        if (bit_index_r == LAST_BIT) begin
          end_due_nxt = trailer_r;
          // a flit retagged to a bad end stays offered for the ABORT below
          accept      = !trailer_r && i_up && !is_end;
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
        // first bit goes out with the decision
        o_flit_sent     = 1'b1;
        bit_index_nxt   = BIT_INDEX_W'(1);
        trailer_nxt     = is_end;
        trailer_bad_nxt = (i_flit.kind == KIND_END_BAD);
        accept          = is_end;
        if (is_end) begin
          pair_nxt = manchester(crc[0] ^ (i_flit.kind == KIND_END_BAD));
        end else begin
          pair_nxt      = manchester(i_flit.data[0]);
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
        pair_nxt = SYNC_HEAD;
        sym_nxt  = {1'b1, sym_code(symbol_info), 1'b0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r        <= '0;
      sym_r         <= '0;
      bit_index_r   <= '0;
      trailer_r     <= 1'b0;
      trailer_bad_r <= 1'b0;
      packet_open_r <= 1'b0;
      end_due_r     <= 1'b0;
    end else begin
      pair_r        <= pair_nxt;
      sym_r         <= sym_nxt;
      bit_index_r   <= bit_index_nxt;
      trailer_r     <= trailer_nxt;
      trailer_bad_r <= trailer_bad_nxt;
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

  // While DOWN, offered flits are discarded at once, and a flit whose bits are
  // on the wire after its last bit, which inserted symbols can push past a
  // flit time. The reset term covers the release edge, where the sampled
  // ready is still held low.
  a_down_discards :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !i_up && !held |-> o_ready);

  // boundary work only between flits
  a_marker_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_marker_sent |-> !flit_busy && !sym_busy && !end_due_r);

  a_packet_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_packet_sent |-> !flit_busy && !sym_busy && packet_open_r);

  // a flit never starts without a credit
  a_flit_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flit_sent |-> i_credit_ok && i_up && packet_open_r);

  // the source holds a header or payload flit, or retags it, until its last bit
  a_held_flit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held && $past(
      held
  ) |-> i_valid && (i_flit == $past(
      i_flit
  ) || i_flit == FLIT_CUT_END));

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
