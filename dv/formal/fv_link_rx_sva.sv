module fv_link_rx_sva
  import sbr_pkg::*;
#(
    parameter int unsigned INDEX_W = $clog2(FLIT_W)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_line_bit_valid,
    input logic                     i_line_bit,
    input logic                     i_line_sync,
    input logic                     i_line_violation,
    input logic                     o_bit_write,
    input logic       [INDEX_W-1:0] o_bit_index,
    input logic                     o_bit,
    input logic                     o_push,
    input flit_kind_e               o_push_kind,
    input logic                     o_abort,
    input logic                     o_crc_error,
    input logic                     o_stomped
);

  localparam logic [INDEX_W:0] WHOLE_FLIT = (INDEX_W + 1)'(FLIT_W);
  localparam logic [2:0] CODE_WORD_BITS = 3'd6;
  localparam logic [15:0] CHECK_POLY = 16'h1021;
  localparam logic [15:0] CHECK_SEED = 16'hffff;
  localparam logic [3:0] LENGTH_MAX = 4'd8;
  localparam logic [INDEX_W-1:0] LENGTH_LSB = INDEX_W'(20);

  function automatic logic [15:0] check_step(logic [15:0] value, logic data);
    return {value[14:0], 1'b0} ^ ((value[15] ^ data) ? CHECK_POLY : 16'h0000);
  endfunction

  // data bits on the line: a sync is followed by six code bits, and a
  // violation breaks the code word
  logic [2:0] code_left_r;
  logic       data_bit;

  assign data_bit = i_line_bit_valid && code_left_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_left_r <= '0;
    end else if (i_line_sync) begin
      code_left_r <= CODE_WORD_BITS;
    end else if (i_line_violation) begin
      code_left_r <= '0;
    end else if (i_line_bit_valid && code_left_r != '0) begin
      code_left_r <= code_left_r - 1'b1;
    end
  end

  // flits at the buffer port
  logic             is_end;
  logic             head_push;
  logic             body_push;
  logic             restart;
  logic             open_r;
  logic             open_now;
  logic [INDEX_W:0] flit_bits_r;
  logic [INDEX_W:0] flit_bits;
  logic [     15:0] check_r;
  logic [      3:0] header_length_r;
  logic [      3:0] bodies_r;
  logic [      3:0] bodies_now;
  logic [      3:0] length_r;
  logic [      3:0] length_now;

  assign is_end = (o_push_kind == KIND_END_GOOD) || (o_push_kind == KIND_END_BAD);
  assign head_push = o_push && o_push_kind == KIND_HEAD;
  assign body_push = o_push && o_push_kind == KIND_BODY;
  // a header cut short before its o_push starts again at bit 0
  assign restart = o_bit_write && o_bit_index == '0 && !open_r && !head_push;
  assign flit_bits = o_push ? '0 : flit_bits_r;
  // Decoder events in consecutive cycles, which a real line never gives, can
  // bring an o_abort with a o_push. The buffer then turns the pushed flit into the
  // bad end, so the packet counts as aborted.
  assign open_now = !o_abort && (head_push || (open_r && !(o_push && is_end)));
  assign bodies_now = head_push ? '0 : bodies_r + 4'(body_push);
  assign length_now = head_push ? header_length_r : length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r          <= 1'b0;
      flit_bits_r     <= '0;
      check_r         <= CHECK_SEED;
      header_length_r <= '0;
      bodies_r        <= '0;
      length_r        <= '0;
    end else begin
      open_r   <= open_now;
      bodies_r <= bodies_now;
      length_r <= length_now;
      if (o_push) begin
        flit_bits_r <= '0;
      end
      if (o_bit_write) begin
        flit_bits_r <= (INDEX_W + 1)'(o_bit_index) + 1'b1;
        check_r <= check_step(restart ? CHECK_SEED : check_r, o_bit);
        if (o_bit_index >= LENGTH_LSB && o_bit_index < LENGTH_LSB + 4) begin
          header_length_r[o_bit_index-LENGTH_LSB] <= o_bit;
        end
      end
    end
  end

  // the trailer: the 32 data bits after the last payload flit, compared in
  // wire order against the CRC and against the stomped CRC
  logic              trailer_due;
  logic [ INDEX_W:0] trailer_bits_r;
  logic [FLIT_W-1:0] good_trailer;
  logic [FLIT_W-1:0] stomp_trailer;
  logic              good_match_r;
  logic              stomp_match_r;
  logic              trailer_done;

  assign trailer_due   = open_now && bodies_now == length_now;
  assign good_trailer  = {16'h0000, check_r};
  assign stomp_trailer = {16'h0000, ~check_r};
  assign trailer_done  = trailer_bits_r == WHOLE_FLIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trailer_bits_r <= '0;
      good_match_r   <= 1'b0;
      stomp_match_r  <= 1'b0;
    end else if (!trailer_due) begin
      trailer_bits_r <= '0;
    end else if (data_bit && !trailer_done) begin
      trailer_bits_r <= trailer_bits_r + 1'b1;
      good_match_r <= (good_match_r || trailer_bits_r == '0) &&
          i_line_bit == good_trailer[trailer_bits_r[INDEX_W-1:0]];
      stomp_match_r <= (stomp_match_r || trailer_bits_r == '0) &&
          i_line_bit == stomp_trailer[trailer_bits_r[INDEX_W-1:0]];
    end
  end

  // stimulus
  m_one_event :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(i_line_bit_valid) + 32'(i_line_sync) + 32'(i_line_violation) <= 1);

  // checks
  a_bits_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bit_write |-> restart || (INDEX_W + 1)'(o_bit_index) == flit_bits);

  a_whole_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push && !is_end |-> flit_bits_r == WHOLE_FLIT);

  a_head_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_push |-> header_length_r <= LENGTH_MAX);

  a_body_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    body_push |-> open_r && bodies_r < length_r);

  a_end_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push && is_end |-> open_r && bodies_r == length_r && flit_bits_r == '0 && trailer_done);

  a_good_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push && o_push_kind == KIND_END_GOOD |-> good_match_r);

  a_bad_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push && o_push_kind == KIND_END_BAD |-> !good_match_r);

  a_stomp_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stomped == (o_push && o_push_kind == KIND_END_BAD && stomp_match_r));

  a_crc_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_crc_error == (o_push && o_push_kind == KIND_END_BAD && !stomp_match_r));

  c_good_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push && o_push_kind == KIND_END_GOOD && bodies_r == 4'd2);

  c_stomped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_stomped);

  c_crc_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_crc_error);

endmodule
