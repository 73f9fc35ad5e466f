module fv_link_tx
  import sbr_pkg::*;
(
    input logic      i_clk,
    input logic      rst_n,
    input flit_t     flit,
    input logic      valid,
    input logic      up,
    input logic      credit_ok,
    input logic      stop,
    input logic      marker_req,
    input logic      marker_id,
    input logic      insert_valid,
    input sym_info_t insert_info,
    input logic      bit_next
);

  localparam int unsigned INDEX_W = $clog2(FLIT_W);

  // line code and packet format
  localparam logic [1:0] PAIR_SYNC_HEAD = 2'b11;
  localparam logic [1:0] PAIR_SYNC_TAIL = 2'b10;
  localparam logic [2:0] SYMBOL_PAIRS = 3'd7;
  localparam logic [4:0] INFO_START = 5'h02;
  localparam logic [4:0] INFO_END = 5'h03;
  localparam logic [4:0] INFO_ABORT = 5'h04;
  localparam logic [15:0] CHECK_POLY = 16'h1021;
  localparam logic [15:0] CHECK_SEED = 16'hffff;

  function automatic logic [15:0] check_step(logic [15:0] value, logic data);
    return {value[14:0], 1'b0} ^ ((value[15] ^ data) ? CHECK_POLY : 16'h0000);
  endfunction

  logic ready;

  sbr_link_tx u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_flit        (flit),
      .i_valid       (valid),
      .o_ready       (ready),
      .i_up          (up),
      .i_credit_ok   (credit_ok),
      .i_stop        (stop),
      .i_marker_req  (marker_req),
      .i_marker_id   (marker_id),
      .o_marker_sent (),
      .i_insert_valid(insert_valid),
      .i_insert_info (insert_info),
      .o_insert_sent (),
      .o_flit_sent   (),
      .o_packet_sent (),
      .o_credit_wait (),
      .o_tx          ()
  );

  // the line encoder is cut off, see fv_man_tx_cut.sv
  logic [1:0] pair;

  assign pair = {u_dut.u_man_tx.i_first, u_dut.u_man_tx.i_second};

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // the pair of each bit time is loaded in the cycle after the decision
  logic decided_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      decided_r <= 1'b0;
    end else begin
      decided_r <= bit_next;
    end
  end

  // The stream is free, because the CRC must match the bits sent whatever the
  // source does. The credit counter inserts only TOKEN, RREQ, XOFF, XON and
  // RACK.
  always_comb begin
    if (first_r) assume (!rst_n);
    if (!rst_n) assume (!bit_next);
    if (insert_valid) begin
      assume (insert_info inside {SYM_TOKEN, SYM_RREQ, SYM_XOFF, SYM_XON} ||
              (insert_info[4] && insert_info[2:0] <= 3'd4));
    end
  end

`ifdef FV_COVER
  // The cover search fixes all flit data bits but two, because free bits
  // under the CRC make the search too slow.
  always_comb begin
    assume (flit.data[FLIT_W-1:2] == '0);
  end
`endif

  // line decoder: a sync head, the sync tail, then six code bits, bit 0 first
  logic [2:0] symbol_left_r;
  logic [2:0] symbol_left_nxt;
  logic [5:0] code_r;
  logic [5:0] code_nxt;
  logic [5:0] code_word;
  logic       line_value;
  logic       data_bit;
  logic       symbol_done;

  assign line_value = pair[0];
  assign data_bit = decided_r && symbol_left_r == '0 && pair != PAIR_SYNC_HEAD;
  assign symbol_done = decided_r && symbol_left_r == 3'd1;
  assign code_word = {line_value, code_r[5:1]};

  always_comb begin
    symbol_left_nxt = symbol_left_r;
    code_nxt        = code_r;
    if (decided_r) begin
      if (symbol_left_r == '0) begin
        if (pair == PAIR_SYNC_HEAD) symbol_left_nxt = SYMBOL_PAIRS;
      end else begin
        symbol_left_nxt = symbol_left_r - 1'b1;
        code_nxt        = code_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      symbol_left_r <= '0;
      code_r        <= '0;
    end else begin
      symbol_left_r <= symbol_left_nxt;
      code_r        <= code_nxt;
    end
  end

  // packets on the line
  // The end flit is taken at the bit time of the first trailer bit, which is
  // told from a discarded or aborting end by the data bit that follows. The
  // trailer is then compared bit by bit against the CRC of the words before it.
  logic                    is_end;
  logic                    end_offered;
  logic                    end_offered_r;
  flit_kind_e              end_offered_kind_r;
  logic                    trailer_start;
  logic                    line_open_r;
  logic                    line_open_nxt;
  logic       [ INDEX_W:0] word_bits_r;
  logic       [ INDEX_W:0] word_bits_nxt;
  logic       [       3:0] words_r;
  logic       [       3:0] words_nxt;
  logic       [      15:0] check_r;
  logic       [      15:0] check_nxt;
  logic                    end_taken_r;
  logic                    end_taken_nxt;
  flit_kind_e              end_kind_r;
  flit_kind_e              end_kind_nxt;
  logic       [FLIT_W-1:0] trailer_first;
  logic       [FLIT_W-1:0] trailer_word_r;
  logic       [FLIT_W-1:0] trailer_word_nxt;
  logic       [ INDEX_W:0] trailer_bits_r;
  logic       [ INDEX_W:0] trailer_bits_nxt;
  logic                    trailer_match_r;
  logic                    trailer_match_nxt;
  logic                    trailer_done;
  logic                    line_end;

  assign is_end = (flit.kind == KIND_END_GOOD) || (flit.kind == KIND_END_BAD);
  assign end_offered = bit_next && ready && valid && is_end && up;
  assign trailer_start = end_offered_r && data_bit && line_open_r;
  assign trailer_first = {16'h0000, (end_offered_kind_r == KIND_END_BAD) ? ~check_r : check_r};
  assign trailer_done = trailer_bits_r == (INDEX_W + 1)'(FLIT_W);
  assign line_end = symbol_done && code_word[4:0] == INFO_END;

  always_comb begin
    line_open_nxt     = line_open_r;
    word_bits_nxt     = word_bits_r;
    words_nxt         = words_r;
    check_nxt         = check_r;
    end_taken_nxt     = end_taken_r;
    end_kind_nxt      = end_kind_r;
    trailer_word_nxt  = trailer_word_r;
    trailer_bits_nxt  = trailer_bits_r;
    trailer_match_nxt = trailer_match_r;

    if (trailer_start) begin
      end_taken_nxt = 1'b1;
      end_kind_nxt  = end_offered_kind_r;
    end
    if (symbol_done) begin
      if (code_word[4:0] == INFO_START) begin
        line_open_nxt    = 1'b1;
        word_bits_nxt    = '0;
        words_nxt        = '0;
        check_nxt        = CHECK_SEED;
        end_taken_nxt    = 1'b0;
        trailer_bits_nxt = '0;
      end else if (code_word[4:0] == INFO_END || code_word[4:0] == INFO_ABORT) begin
        line_open_nxt    = 1'b0;
        end_taken_nxt    = 1'b0;
        trailer_bits_nxt = '0;
      end
    end
    if (data_bit && line_open_r) begin
      check_nxt = check_step(check_r, line_value);
      if (word_bits_r == (INDEX_W + 1)'(FLIT_W - 1)) begin
        word_bits_nxt = '0;
        words_nxt     = words_r + 1'b1;
      end else begin
        word_bits_nxt = word_bits_r + 1'b1;
      end
      if (trailer_start) begin
        trailer_word_nxt  = trailer_first;
        trailer_bits_nxt  = (INDEX_W + 1)'(1);
        trailer_match_nxt = line_value == trailer_first[0];
      end else if (trailer_bits_r != '0 && !trailer_done) begin
        trailer_bits_nxt = trailer_bits_r + 1'b1;
        trailer_match_nxt = trailer_match_r &&
            line_value == trailer_word_r[trailer_bits_r[INDEX_W-1:0]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      end_offered_r      <= 1'b0;
      end_offered_kind_r <= KIND_END_GOOD;
      line_open_r        <= 1'b0;
      word_bits_r        <= '0;
      words_r            <= '0;
      check_r            <= CHECK_SEED;
      end_taken_r        <= 1'b0;
      end_kind_r         <= KIND_END_GOOD;
      trailer_word_r     <= '0;
      trailer_bits_r     <= '0;
      trailer_match_r    <= 1'b0;
    end else begin
      end_offered_r <= end_offered;
      if (end_offered) begin
        end_offered_kind_r <= flit.kind;
      end
      line_open_r     <= line_open_nxt;
      word_bits_r     <= word_bits_nxt;
      words_r         <= words_nxt;
      check_r         <= check_nxt;
      end_taken_r     <= end_taken_nxt;
      end_kind_r      <= end_kind_nxt;
      trailer_word_r  <= trailer_word_nxt;
      trailer_bits_r  <= trailer_bits_nxt;
      trailer_match_r <= trailer_match_nxt;
    end
  end

  // checks
  always_comb begin
    if (rst_n && !first_r) begin
      a_line_code :
      assert (!decided_r || (symbol_left_r == SYMBOL_PAIRS ? pair == PAIR_SYNC_TAIL :
                             symbol_left_r != '0 ? pair[1] != pair[0] : pair != 2'b00));
      a_code_parity : assert (!symbol_done || !(^code_word));
      a_data_in_packet : assert (!data_bit || line_open_r);
      a_trailer_at_flit_start : assert (!trailer_start || word_bits_r == '0);
      a_trailer_last : assert (!(data_bit && trailer_done));
      a_end_after_trailer : assert (!(line_end && line_open_r) || (end_taken_r && trailer_done));
      a_trailer_value : assert (!(line_end && line_open_r) || trailer_match_r);
    end
  end

  // induction helpers
  // These tie the transmitter's symbol register, bit index, trailer state and
  // CRC to the harness model as it stands once the pair of the last bit time
  // is read. They name the transmitter's internal registers, so they
  // must follow any change to them.
  logic [7:0] symbol_shift;
  logic [4:0] bit_index;
  logic [5:0] code_sent;
  logic [5:0] code_left;
  logic [5:0] code_flight;
  logic [4:0] info_flight;
  logic       in_flight;
  logic       start_flight;
  logic       end_flight;
  logic       abort_flight;
  logic       sending_trailer;
  logic       trailer_sent;

  assign symbol_shift = u_dut.sym_r;
  assign bit_index = u_dut.bit_index_r;
  // code bits already read by the harness, and those still in the register
  assign code_sent = code_nxt >> symbol_left_nxt;
  assign code_left = symbol_shift[5:0] & ((6'd1 << symbol_left_nxt) - 1'b1);
  assign code_flight = (symbol_left_nxt == SYMBOL_PAIRS) ? symbol_shift[6:1] :
      (code_left << (3'd6 - symbol_left_nxt)) | code_sent;
  assign info_flight = code_flight[4:0];
  assign in_flight = symbol_left_nxt != '0;
  assign start_flight = in_flight && info_flight == INFO_START;
  assign end_flight = in_flight && info_flight == INFO_END;
  assign abort_flight = in_flight && info_flight == INFO_ABORT;
  assign sending_trailer = u_dut.trailer_r && (bit_index != '0 || u_dut.end_due_r);
  assign trailer_sent = trailer_bits_nxt == (INDEX_W + 1)'(FLIT_W);

  always_comb begin
    if (rst_n && !first_r) begin
      h_symbol_idle : assert ((symbol_left_nxt == '0) == (symbol_shift[7:1] == '0));
      h_symbol_marker : assert (!in_flight || (symbol_shift >> symbol_left_nxt) == 8'd1);
      h_sync_tail : assert (symbol_left_nxt != SYMBOL_PAIRS || !symbol_shift[0]);
      h_code_valid :
      assert (!in_flight || (!(^code_flight) && (info_flight inside {SYM_IDLE, SYM_START, SYM_END,
              SYM_ABORT, SYM_RESYNC0, SYM_RESYNC1, SYM_TOKEN, SYM_RREQ, SYM_XOFF, SYM_XON} ||
              (info_flight[4] && info_flight[2:0] <= 3'd4))));
      h_start_flight :
      assert (!start_flight || (u_dut.packet_open_r && !line_open_nxt && bit_index == '0 &&
              !u_dut.end_due_r && u_dut.crc == CHECK_SEED && trailer_bits_nxt == '0));
      h_end_flight :
      assert (!end_flight || (line_open_nxt && end_taken_nxt && trailer_sent && trailer_match_nxt &&
              !u_dut.packet_open_r && !u_dut.end_due_r && bit_index == '0));
      h_abort_flight :
      assert (!abort_flight || (line_open_nxt && !u_dut.packet_open_r && !u_dut.end_due_r &&
              bit_index == '0 && trailer_bits_nxt == '0));
      h_open :
      assert (start_flight || end_flight || abort_flight || u_dut.packet_open_r == line_open_nxt);
      h_word_bits : assert (word_bits_nxt == {1'b0, bit_index});
      h_flit_open : assert (bit_index == '0 || (u_dut.packet_open_r && line_open_nxt));
      h_crc :
      assert (!(u_dut.packet_open_r && line_open_nxt && !sending_trailer) ||
              u_dut.crc == check_nxt);
      h_trailer :
      assert (!(u_dut.trailer_r && bit_index != '0) ||
              (trailer_bits_nxt == {1'b0, bit_index} && trailer_match_nxt && end_taken_nxt &&
               trailer_word_nxt == {16'h0000, u_dut.crc ^ {16{u_dut.trailer_bad_r}}} &&
               (end_kind_nxt == KIND_END_BAD) == u_dut.trailer_bad_r));
      h_end_due :
      assert (!u_dut.end_due_r || (u_dut.trailer_r && bit_index == '0 && trailer_sent &&
              trailer_match_nxt && end_taken_nxt && u_dut.packet_open_r && line_open_nxt));
      h_trailer_idle : assert (trailer_bits_nxt == '0 || sending_trailer || end_flight);
      h_end_taken : assert (end_taken_nxt == (trailer_bits_nxt != '0));
    end
  end

  // reachability
  always_comb begin
    if (rst_n && !first_r) begin
      c_good_payload :
      cover (line_end && line_open_r && end_kind_r == KIND_END_GOOD && words_r == 4'd3);
      c_stomped : cover (line_end && line_open_r && end_kind_r == KIND_END_BAD);
      c_abort :
      cover (symbol_done && code_word[4:0] == INFO_ABORT && line_open_r && words_r == 4'd2);
    end
  end

endmodule
