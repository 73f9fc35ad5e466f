module sbr_iae_resp
  import sbr_pkg::*;
#(
    parameter logic [HUB_ID_W-1:0] HUB_ID = '0,
    parameter int unsigned RSP_WORDS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                  i_rsp_valid,
    output logic                                  o_rsp_ready,
    output logic                                  o_rsp_words_ready,
    input  rsp_code_e                             i_rsp_code,
    input  logic      [    LEN_W-1:0]             i_rsp_length,
    input  seq_t                                  i_rsp_seq,
    input  logic      [    ARG_W-1:0]             i_rsp_detail,
    input  logic      [RSP_WORDS-1:0][FLIT_W-1:0] i_rsp_words,

    output flit_t o_local_flit,
    output logic  o_local_valid,
    input  logic  i_local_ready
);

  localparam int unsigned HDR_DEPTH = 2;
  localparam int unsigned HDR_COUNT_W = $clog2(HDR_DEPTH + 1);
  localparam int unsigned WORD_COUNT_W = $clog2(RSP_WORDS + 1);

  typedef struct packed {
    rsp_code_e        code;
    logic [LEN_W-1:0] length;
    seq_t             seq;
    logic [ARG_W-1:0] detail;
  } entry_t;

  typedef enum logic [1:0] {
    PHASE_HEAD,
    PHASE_BODY,
    PHASE_END
  } phase_e;

  // header queue
  entry_t [HDR_DEPTH-1:0] entry_r;
  logic wr_ptr_r;
  logic rd_ptr_r;
  logic [HDR_COUNT_W-1:0] count_r;

  // payload words of the oldest response that still has some to send
  logic [RSP_WORDS-1:0][FLIT_W-1:0] words_r;
  logic [WORD_COUNT_W-1:0] word_count_r;

  // output sequencing
  phase_e phase_r;
  logic [LEN_W-1:0] body_count_r;

  entry_t head;
  logic push;
  logic fire;
  logic pop;
  logic body_fire;

  assign head = entry_r[rd_ptr_r];
  // a request with payload also needs the word buffer empty; one without
  // payload can queue behind a response whose words are still going out
  assign o_rsp_ready = count_r != HDR_COUNT_W'(HDR_DEPTH);
  assign o_rsp_words_ready = word_count_r == '0;
  assign push = i_rsp_valid && o_rsp_ready;
  assign fire = o_local_valid && i_local_ready;
  assign pop = fire && (phase_r == PHASE_END);
  assign body_fire = fire && (phase_r == PHASE_BODY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
      count_r  <= '0;
    end else begin
      if (push) wr_ptr_r <= !wr_ptr_r;
      if (pop) rd_ptr_r <= !rd_ptr_r;
      if (push && !pop) count_r <= count_r + 1'b1;
      else if (pop && !push) count_r <= count_r - 1'b1;
    end
  end

  // queue data needs no reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[wr_ptr_r] <= '{
          code: i_rsp_code,
          length: i_rsp_length,
          seq: i_rsp_seq,
          detail: i_rsp_detail
      };
    end
  end

  // payload words, shifted down as they are sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_count_r <= '0;
    end else if (push && i_rsp_length != '0) begin
      word_count_r <= (i_rsp_length > LEN_W'(RSP_WORDS)) ? WORD_COUNT_W'(RSP_WORDS) :
          WORD_COUNT_W'(i_rsp_length);
    end else if (body_fire) begin
      word_count_r <= word_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push && i_rsp_length != '0) begin
      words_r <= i_rsp_words;
    end else if (body_fire) begin
      for (int i = 0; i < int'(RSP_WORDS) - 1; i++) begin
        words_r[i] <= words_r[i+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PHASE_HEAD;
      body_count_r <= '0;
    end else if (fire) begin
      unique case (phase_r)
        PHASE_HEAD: begin
          body_count_r <= '0;
          phase_r      <= (head.length == '0) ? PHASE_END : PHASE_BODY;
        end
        PHASE_BODY: begin
          body_count_r <= body_count_r + 1'b1;
          if (body_count_r + 1'b1 == head.length) phase_r <= PHASE_END;
        end
        default: phase_r <= PHASE_HEAD;
      endcase
    end
  end

  // flit out
  logic [FLIT_W-1:0] head_data;

  assign head_data = {HUB_ID, head.code, head.length, head.seq, head.detail};
  assign o_local_valid = count_r != '0;

  always_comb begin
    unique case (phase_r)
      PHASE_HEAD: o_local_flit = '{data: head_data, kind: KIND_HEAD};
      PHASE_BODY: o_local_flit = '{data: words_r[0], kind: KIND_BODY};
      default: o_local_flit = '{data: '0, kind: KIND_END_GOOD};
    endcase
  end

`ifndef SYNTHESIS
  // handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_local_valid && !i_local_ready |=> o_local_valid && $stable(
      o_local_flit
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid && !o_rsp_ready |=> i_rsp_valid && $stable(
      i_rsp_code
  ) && $stable(
      i_rsp_length
  ) && $stable(
      i_rsp_seq
  ) && $stable(
      i_rsp_detail
  ));

  // queue bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= HDR_COUNT_W'(HDR_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> i_rsp_length <= LEN_W'(RSP_WORDS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && i_rsp_length != '0 |-> o_rsp_words_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r != PHASE_HEAD |-> count_r != '0);

  // every body flit has its word
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PHASE_BODY |-> word_count_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> word_count_r == '0 || count_r > 1);
`endif

endmodule
