module fv_link_tx_sva
  import sbr_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input flit_t i_flit,
    input logic  i_valid,
    input logic  o_ready,
    input logic  i_up,
    input logic  i_next,
    input logic  i_first,
    input logic  i_second
);

  localparam int unsigned INDEX_W = $clog2(FLIT_W);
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

  logic [1:0] pair;

  assign pair = {i_first, i_second};

  // the pair of each bit time is loaded in the cycle after the decision
  logic decided_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_r <= 1'b0;
    end else begin
      decided_r <= i_next;
    end
  end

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
    if (!i_rst_n) begin
      symbol_left_r <= '0;
      code_r        <= '0;
    end else begin
      symbol_left_r <= symbol_left_nxt;
      code_r        <= code_nxt;
    end
  end

  // packets on the line
  // The end i_flit is taken at the bit time of the first trailer bit, which is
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

  assign is_end = (i_flit.kind == KIND_END_GOOD) || (i_flit.kind == KIND_END_BAD);
  assign end_offered = i_next && o_ready && i_valid && is_end && i_up;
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
    if (!i_rst_n) begin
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
        end_offered_kind_r <= i_flit.kind;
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
  a_line_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decided_r |-> (symbol_left_r == SYMBOL_PAIRS ? pair == PAIR_SYNC_TAIL :
                   symbol_left_r != '0 ? pair[1] != pair[0] : pair != 2'b00));

  a_code_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) symbol_done |-> !(^code_word));

  a_data_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_bit |-> line_open_r);

  a_trailer_at_flit_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trailer_start |-> word_bits_r == '0);

  a_trailer_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_bit |-> !trailer_done);

  a_end_after_trailer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_end && line_open_r |-> end_taken_r && trailer_done);

  a_trailer_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_end && line_open_r |-> trailer_match_r);

  c_good_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    line_end && line_open_r && end_kind_r == KIND_END_GOOD);

  c_stomped_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    line_end && line_open_r && end_kind_r == KIND_END_BAD);

endmodule
