module fv_link_rx
  import sbr_pkg::*;
(
    input logic i_clk,
    input logic rst_n,
    input logic line_bit_valid,
    input logic line_bit,
    input logic line_sync,
    input logic line_violation,
    input logic buf_full
);

  localparam int unsigned INDEX_W = $clog2(FLIT_W);
  localparam logic [INDEX_W:0] WHOLE_FLIT = (INDEX_W + 1)'(FLIT_W);
  localparam logic [2:0] CODE_WORD_BITS = 3'd6;

  // packet format
  localparam logic [15:0] CHECK_POLY = 16'h1021;
  localparam logic [15:0] CHECK_SEED = 16'hffff;
  localparam logic [3:0] LENGTH_MAX = 4'd8;
  localparam logic [INDEX_W-1:0] LENGTH_LSB = INDEX_W'(20);

  function automatic logic [15:0] check_step(logic [15:0] value, logic data);
    return {value[14:0], 1'b0} ^ ((value[15] ^ data) ? CHECK_POLY : 16'h0000);
  endfunction

  logic                     bit_write;
  logic       [INDEX_W-1:0] bit_index;
  logic                     flit_bit;
  logic                     push;
  flit_kind_e               push_kind;
  logic                     abort;
  logic                     crc_error;
  logic                     stomped;

  // the line decoder is cut off, see fv_man_rx_cut.sv
  sbr_link_rx u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_rx          (1'b0),
      .o_bit_write   (bit_write),
      .o_bit_index   (bit_index),
      .o_bit         (flit_bit),
      .o_push        (push),
      .o_push_kind   (push_kind),
      .o_abort       (abort),
      .i_buf_full    (buf_full),
      .o_token_return(),
      .o_rx_token    (),
      .o_rx_rreq     (),
      .o_rx_xoff     (),
      .o_rx_xon      (),
      .o_rx_resync   (),
      .o_rx_resync_id(),
      .o_rx_rack     (),
      .o_rx_rack_id  (),
      .o_rx_rack_free(),
      .o_frame_error (),
      .o_crc_error   (crc_error),
      .o_stomped     (stomped),
      .o_locked      ()
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // one decoder event per cycle, none in reset
  always_comb begin
    if (first_r) assume (!rst_n);
    if (!rst_n) assume (!line_bit_valid && !line_sync && !line_violation);
    assume (32'(line_bit_valid) + 32'(line_sync) + 32'(line_violation) <= 1);
  end

`ifdef FV_COVER
  // The cover search fixes every header and payload bit except two of the
  // length field, because free bits under the CRC make the search too slow.
  always_comb begin
    if (bit_write && bit_index != 5'd20 && bit_index != 5'd21) assume (!flit_bit);
  end
`endif

  // data bits on the line: a sync is followed by six code bits, and a
  // violation breaks the code word
  logic [2:0] code_left_r;
  logic       data_bit;

  assign data_bit = line_bit_valid && code_left_r == '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      code_left_r <= '0;
    end else if (line_sync) begin
      code_left_r <= CODE_WORD_BITS;
    end else if (line_violation) begin
      code_left_r <= '0;
    end else if (line_bit_valid && code_left_r != '0) begin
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

  assign is_end = (push_kind == KIND_END_GOOD) || (push_kind == KIND_END_BAD);
  assign head_push = push && push_kind == KIND_HEAD;
  assign body_push = push && push_kind == KIND_BODY;
  // a header cut short before its push starts again at bit 0
  assign restart = bit_write && bit_index == '0 && !open_r && !head_push;
  assign flit_bits = push ? '0 : flit_bits_r;
  // Decoder events in consecutive cycles, which a real line never gives, can
  // bring an abort with a push. The buffer then turns the pushed flit into the
  // bad end, so the packet counts as aborted.
  assign open_now = !abort && (head_push || (open_r && !(push && is_end)));
  assign bodies_now = head_push ? '0 : bodies_r + 4'(body_push);
  assign length_now = head_push ? header_length_r : length_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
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
      if (push) begin
        flit_bits_r <= '0;
      end
      if (bit_write) begin
        flit_bits_r <= (INDEX_W + 1)'(bit_index) + 1'b1;
        check_r <= check_step(restart ? CHECK_SEED : check_r, flit_bit);
        if (bit_index >= LENGTH_LSB && bit_index < LENGTH_LSB + 4) begin
          header_length_r[bit_index-LENGTH_LSB] <= flit_bit;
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
    if (!rst_n) begin
      trailer_bits_r <= '0;
      good_match_r   <= 1'b0;
      stomp_match_r  <= 1'b0;
    end else if (!trailer_due) begin
      trailer_bits_r <= '0;
    end else if (data_bit && !trailer_done) begin
      trailer_bits_r <= trailer_bits_r + 1'b1;
      good_match_r <= (good_match_r || trailer_bits_r == '0) &&
          line_bit == good_trailer[trailer_bits_r[INDEX_W-1:0]];
      stomp_match_r <= (stomp_match_r || trailer_bits_r == '0) &&
          line_bit == stomp_trailer[trailer_bits_r[INDEX_W-1:0]];
    end
  end

  // checks
  always_comb begin
    if (rst_n && !first_r) begin
      a_bits_in_order : assert (!bit_write || restart || (INDEX_W + 1)'(bit_index) == flit_bits);
      a_whole_flit : assert (!(push && !is_end) || flit_bits_r == WHOLE_FLIT);
      a_head_length : assert (!head_push || header_length_r <= LENGTH_MAX);
      a_body_counted : assert (!body_push || (open_r && bodies_r < length_r));
      a_end_complete :
      assert (!(push && is_end) ||
              (open_r && bodies_r == length_r && flit_bits_r == '0 && trailer_done));
      a_good_crc : assert (!(push && push_kind == KIND_END_GOOD) || good_match_r);
      a_bad_crc : assert (!(push && push_kind == KIND_END_BAD) || !good_match_r);
      a_stomp_flag : assert (stomped == (push && push_kind == KIND_END_BAD && stomp_match_r));
      a_crc_flag : assert (crc_error == (push && push_kind == KIND_END_BAD && !stomp_match_r));
    end
  end

  // induction helpers
  // These tie the receiver's code word, packet state, bit count, length, CRC
  // and trailer flags to the harness model. They name the receiver's internal
  // registers and state codes, so they must follow any change to them.
  localparam logic [2:0] STATE_HEAD = 3'd2;
  localparam logic [2:0] STATE_BODY = 3'd3;
  localparam logic [2:0] STATE_TRAILER = 3'd4;
  localparam logic [2:0] STATE_WAIT_END = 3'd5;

  logic [        2:0] state;
  logic [INDEX_W-1:0] count;
  logic [        3:0] remaining;
  logic               in_payload;
  logic               flit_push;
  logic               end_push;

  assign state = u_dut.pkt_r;
  assign count = u_dut.bit_count_r;
  assign remaining = u_dut.remaining_r;
  assign in_payload = state == STATE_BODY || state == STATE_TRAILER;
  assign flit_push = push && !is_end;
  assign end_push = push && is_end;

  always_comb begin
    if (rst_n && !first_r) begin
      h_state_legal : assert (state <= STATE_WAIT_END && u_dut.lock_r != 2'd3);
      h_code_idle :
      assert ((code_left_r == '0) == (u_dut.code_r == '0) && code_left_r <= CODE_WORD_BITS);
      h_code_marker :
      assert (code_left_r == '0 ||
              (u_dut.code_r & ~(u_dut.code_r - 1'b1)) == 6'(1 << (code_left_r - 1'b1)));
      h_push_state : assert (!push || (is_end ? state == STATE_WAIT_END : in_payload));
      h_open : assert (!open_r || in_payload || end_push);
      h_open_payload : assert (!in_payload || (open_r != head_push));
      h_wait_end : assert (!(state == STATE_WAIT_END && !end_push) || !open_r);
      h_bits_head :
      assert (!(state == STATE_HEAD && count != '0) || flit_bits_r == (INDEX_W + 1)'(count));
      h_bits_body :
      assert (!(state == STATE_BODY) ||
              flit_bits_r == (flit_push ? WHOLE_FLIT : (INDEX_W + 1)'(count)));
      h_bits_trailer :
      assert (!(state == STATE_TRAILER) || flit_bits_r == (flit_push ? WHOLE_FLIT : '0));
      h_bits_push : assert (!flit_push || flit_bits_r == WHOLE_FLIT);
      h_bits_end : assert (!end_push || flit_bits_r == '0);
      h_length_bits :
      assert (!(state == STATE_HEAD) || count <= 5'd20 ||
              (count == 5'd21 && remaining[3] == header_length_r[0]) ||
              (count == 5'd22 && remaining[3:2] == header_length_r[1:0]) ||
              (count == 5'd23 && remaining[3:1] == header_length_r[2:0]) ||
              (count >= 5'd24 && remaining == header_length_r));
      h_length_pending :
      assert (!head_push || (header_length_r <= LENGTH_MAX &&
              (state == STATE_TRAILER) == (header_length_r == '0) &&
              (state != STATE_BODY || remaining == header_length_r)));
      h_length_open : assert (!open_r || (length_r <= LENGTH_MAX && bodies_r <= length_r));
      h_remaining :
      assert (!(state == STATE_BODY && open_r) ||
              (remaining != '0 && remaining + bodies_r + 4'(body_push) == length_r));
      h_trailer_open :
      assert (!(state == STATE_TRAILER && open_r) || bodies_r + 4'(body_push) == length_r);
      h_crc :
      assert (!((state == STATE_HEAD && count != '0) || in_payload) || check_r == u_dut.crc);
      h_crc_seed : assert (!(state == STATE_HEAD && count == '0) || u_dut.crc == CHECK_SEED);
      h_trailer_bits :
      assert (!(state == STATE_TRAILER) || trailer_bits_r == (INDEX_W + 1)'(count));
      h_trailer_end : assert (!end_push || trailer_bits_r == WHOLE_FLIT);
      h_trailer_idle : assert (state == STATE_TRAILER || end_push || trailer_bits_r == '0);
      h_match :
      assert (!(state == STATE_TRAILER && count != '0) ||
              (u_dut.good_r == good_match_r && u_dut.stomped_r == stomp_match_r));
      h_match_end :
      assert (!end_push || ((push_kind == KIND_END_GOOD) == good_match_r &&
                            u_dut.stomped_r == stomp_match_r));
    end
  end

  // reachability
  always_comb begin
    if (rst_n && !first_r) begin
      c_good_payload : cover (push && push_kind == KIND_END_GOOD && bodies_r == 4'd1);
      c_stomped : cover (stomped);
      c_crc_error : cover (crc_error);
      c_abort_open : cover (abort && open_r && bodies_r == 4'd1);
    end
  end

endmodule
