module sbr_iae_resp
  import sbr_pkg::*;
#(
    parameter logic [HUB_ID_W-1:0] HUB_ID = '0,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_COL_BITS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_rsp_valid,
    output logic                   o_rsp_ready,
    output logic                   o_rsp_word_ready,
    input  rsp_code_e              i_rsp_code,
    input  logic      [ LEN_W-1:0] i_rsp_length,
    input  seq_t                   i_rsp_seq,
    input  logic      [ ARG_W-1:0] i_rsp_detail,
    input  logic      [FLIT_W-1:0] i_rsp_word,

    output flit_t o_local_flit,
    output logic  o_local_valid,
    input  logic  i_local_ready,

    input  logic                                i_rsp_bank,
    input  logic [ ARG_CHUNK_W-1:0]             i_rsp_chunk,
    output logic [   NUM_BANKS-1:0]             o_read_pending,
    output logic                                o_stage_req,
    output logic                                o_stage_bank,
    output logic [STAGE_ADDR_W-1:0]             o_stage_addr,
    input  logic                                i_stage_grant,
    input  logic [   NUM_BANKS-1:0][FLIT_W-1:0] i_stage_rdata
);

  localparam int unsigned HDR_DEPTH = 2;
  localparam int unsigned HDR_COUNT_W = $clog2(HDR_DEPTH + 1);

  // a response of length 1 carries the queued word, one of length 2 is a ping,
  // and one of length 8 is a chunk read from the staging store
  localparam logic [LEN_W-1:0] WORD_LEN = LEN_W'(1);
  localparam logic [LEN_W-1:0] PING_LEN = LEN_W'(2);
  localparam logic [LEN_W-1:0] CHUNK_LEN = LEN_W'(WORDS_PER_CHUNK);

  // detail holds at most an expected sequence number
  localparam int unsigned DETAIL_W = SEQ_W;

  // ping payload, the ID and PARAM registers
  localparam logic [FLIT_W-1:0] ID_WORD = id_word(HUB_ID);
  localparam logic [FLIT_W-1:0] PARAM_WORD = param_word(
      5'(NUM_MEMS), 5'(ADDR_W), 3'(MEM_COL_BITS), 7'(NUM_SEGS)
  );

  typedef enum logic [1:0] {
    PAYLOAD_NONE,
    PAYLOAD_WORD,
    PAYLOAD_PING,
    PAYLOAD_CHUNK
  } payload_e;

  typedef struct packed {
    rsp_code_e              code;
    payload_e               payload;
    seq_t                   seq;
    logic [DETAIL_W-1:0]    detail;
    logic                   bank;
    logic [ARG_CHUNK_W-1:0] chunk;
  } entry_t;

  typedef enum logic [1:0] {
    PHASE_HEAD,
    PHASE_BODY,
    PHASE_END
  } phase_e;

  // header queue, oldest in entry 0
  entry_t [HDR_DEPTH-1:0] entry_r;
  logic [HDR_COUNT_W-1:0] count_r;

  // payload word of the oldest response that has one
  logic [FLIT_W-1:0] word_r;
  logic word_valid_r;

  phase_e phase_r;
  logic [CHUNK_WORD_W-1:0] body_index_r;

  // the staging ram output of the head's bank holds the word of body_index_r
  logic fetched_r;

  entry_t head;
  entry_t request;
  payload_e request_payload;
  logic push;
  logic fire;
  logic pop;
  logic word_sent;
  logic body_last;
  logic head_chunk;

  assign head = entry_r[0];
  assign head_chunk = head.payload == PAYLOAD_CHUNK;

  always_comb begin
    unique case (i_rsp_length)
      WORD_LEN:  request_payload = PAYLOAD_WORD;
      PING_LEN:  request_payload = PAYLOAD_PING;
      CHUNK_LEN: request_payload = PAYLOAD_CHUNK;
      default:   request_payload = PAYLOAD_NONE;
    endcase
  end

  assign request = '{
          code: i_rsp_code,
          payload: request_payload,
          seq: i_rsp_seq,
          detail: i_rsp_detail[DETAIL_W-1:0],
          bank: i_rsp_bank,
          chunk: i_rsp_chunk
      };

  logic unused_detail;
  assign unused_detail = ^i_rsp_detail[ARG_W-1:DETAIL_W];

  // a response without a word may queue behind one whose word is pending
  assign o_rsp_ready = count_r != HDR_COUNT_W'(HDR_DEPTH);
  assign o_rsp_word_ready = !word_valid_r;
  assign push = i_rsp_valid && o_rsp_ready;
  assign fire = o_local_valid && i_local_ready;
  assign pop = fire && (phase_r == PHASE_END);
  assign word_sent = fire && (phase_r == PHASE_BODY) && (head.payload == PAYLOAD_WORD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (push && !pop) begin
      count_r <= count_r + 1'b1;
    end else if (pop && !push) begin
      count_r <= count_r - 1'b1;
    end
  end

  // queue data needs no reset
  always_ff @(posedge i_clk) begin
    if (push && (count_r == '0 || pop)) begin
      entry_r[0] <= request;
    end else if (pop) begin
      entry_r[0] <= entry_r[1];
    end
    if (push && count_r != '0 && !pop) begin
      entry_r[1] <= request;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else if (push && request_payload == PAYLOAD_WORD) begin
      word_valid_r <= 1'b1;
    end else if (word_sent) begin
      word_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push && request_payload == PAYLOAD_WORD) begin
      word_r <= i_rsp_word;
    end
  end

  // output sequencing
  logic [LEN_W-1:0] head_length;

  always_comb begin
    unique case (head.payload)
      PAYLOAD_WORD: head_length = WORD_LEN;
      PAYLOAD_PING: head_length = PING_LEN;
      PAYLOAD_CHUNK: head_length = CHUNK_LEN;
      default: head_length = '0;
    endcase
  end

  assign body_last = LEN_W'(body_index_r) == head_length - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PHASE_HEAD;
      body_index_r <= '0;
    end else if (fire) begin
      unique case (phase_r)
        PHASE_HEAD: phase_r <= (head.payload == PAYLOAD_NONE) ? PHASE_END : PHASE_BODY;
        PHASE_BODY: begin
          if (body_last) phase_r <= PHASE_END;
          body_index_r <= body_index_r + 1'b1;
        end
        default: begin
          phase_r      <= PHASE_HEAD;
          body_index_r <= '0;
        end
      endcase
    end
  end

  // Chunk words are sent straight from the staging ram output, which is valid
  // only in the cycle after a read, so a word is read again in every cycle
  // that its flit waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched_r <= 1'b0;
    end else begin
      fetched_r <= o_stage_req && i_stage_grant;
    end
  end

  assign o_stage_req = count_r != '0 && head_chunk && phase_r == PHASE_BODY && !(fetched_r && fire);
  assign o_stage_bank = head.bank;
  assign o_stage_addr = {1'b0, head.chunk, body_index_r};

  // pending reads, from the cycle after the push until the last word is sent
  always_comb begin
    o_read_pending = '0;
    if (count_r != '0 && head_chunk && phase_r != PHASE_END) begin
      o_read_pending[head.bank] = 1'b1;
    end
    if (count_r == HDR_COUNT_W'(HDR_DEPTH) && entry_r[1].payload == PAYLOAD_CHUNK) begin
      o_read_pending[entry_r[1].bank] = 1'b1;
    end
  end

  // flit out
  logic [FLIT_W-1:0] head_data;
  logic [FLIT_W-1:0] body_data;
  logic body_ready;

  assign head_data = {HUB_ID, head.code, head_length, head.seq, ARG_W'(head.detail)};

  always_comb begin
    unique case (head.payload)
      PAYLOAD_PING: body_data = (body_index_r == '0) ? ID_WORD : PARAM_WORD;
      PAYLOAD_CHUNK: body_data = i_stage_rdata[head.bank];
      default: body_data = word_r;
    endcase
  end

  // a chunk word waits one cycle after the previous one for its read
  assign body_ready = !head_chunk || phase_r != PHASE_BODY || fetched_r;
  assign o_local_valid = count_r != '0 && body_ready;

  always_comb begin
    unique case (phase_r)
      PHASE_HEAD: o_local_flit = '{data: head_data, kind: KIND_HEAD};
      PHASE_BODY: o_local_flit = '{data: body_data, kind: KIND_BODY};
      default: o_local_flit = '{data: '0, kind: KIND_END_GOOD};
    endcase
  end

`ifndef SYNTHESIS
  // handshakes
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assert_local_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_local_valid && !i_local_ready |=> o_local_valid && $stable(
      o_local_flit
  ));

  assume_rsp_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rsp_valid && !o_rsp_ready |=> i_rsp_valid && $stable(
      i_rsp_code
  ) && $stable(
      i_rsp_length
  ) && $stable(
      i_rsp_seq
  ) && $stable(
      i_rsp_detail
  ) && $stable(
      i_rsp_bank
  ) && $stable(
      i_rsp_chunk
  ));

  // requests the queue can build
  assume_rsp_length :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid |-> i_rsp_length inside {LEN_W'(0), WORD_LEN, PING_LEN, CHUNK_LEN});

  assume_detail_width :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid |-> i_rsp_detail[ARG_W-1:DETAIL_W] == '0);

  assume_word_space :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid && i_rsp_length == WORD_LEN |-> o_rsp_word_ready);

  // queue bounds
  assert_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= HDR_COUNT_W'(HDR_DEPTH));

  assert_phase_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r != PHASE_HEAD |-> count_r != '0);

  assert_body_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r != PHASE_BODY |-> body_index_r == '0 || phase_r == PHASE_END);

  // the word sent is the one queued with this response
  assert_word_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_BODY && head.payload == PAYLOAD_WORD |-> word_valid_r);

  assert_word_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_valid_r |-> head.payload == PAYLOAD_WORD || (count_r == HDR_COUNT_W'(HDR_DEPTH)
      && entry_r[1].payload == PAYLOAD_WORD));

  // staging reads: held until granted, chunk words only, and only for a chunk response at the head
  assert_stage_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_stage_req && !i_stage_grant |=> o_stage_req && $stable(
      o_stage_bank
  ) && $stable(
      o_stage_addr
  ));

  assert_stage_chunk_area :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stage_req |-> o_stage_addr < LANDING_BASE && o_read_pending[o_stage_bank]);

  assert_chunk_word_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_valid && phase_r == PHASE_BODY && head_chunk |-> fetched_r);

  // pending from the cycle after a chunk push until its last word has gone
  assert_pending_after_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && push && request_payload == PAYLOAD_CHUNK |=> o_read_pending[$past(
      i_rsp_bank
  )]);

  assert_pending_until_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_BODY && head_chunk |-> o_read_pending[head.bank]);
`endif

endmodule
