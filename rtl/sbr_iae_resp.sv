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

    // verilator lint_off UNUSEDSIGNAL
    input  logic                    i_rsp_bank,
    input  logic [ ARG_CHUNK_W-1:0] i_rsp_chunk,
    output logic [   NUM_BANKS-1:0] o_read_pending,
    output logic                    o_stage_req,
    output logic                    o_stage_bank,
    output logic [STAGE_ADDR_W-1:0] o_stage_addr,
    input  logic                    i_stage_grant,
    input  logic [NUM_BANKS-1:0][FLIT_W-1:0] i_stage_rdata
    // verilator lint_on UNUSEDSIGNAL
);

  // shift path ports, not driven yet
  assign o_read_pending = '0;
  assign o_stage_req    = 1'b0;
  assign o_stage_bank   = 1'b0;
  assign o_stage_addr   = '0;

  localparam int unsigned HDR_DEPTH = 2;
  localparam int unsigned HDR_COUNT_W = $clog2(HDR_DEPTH + 1);

  // a response of length 1 carries the queued word, one of length 2 is a ping
  localparam logic [LEN_W-1:0] WORD_LEN = LEN_W'(1);
  localparam logic [LEN_W-1:0] PING_LEN = LEN_W'(2);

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
    PAYLOAD_PING
  } payload_e;

  typedef struct packed {
    rsp_code_e           code;
    payload_e            payload;
    seq_t                seq;
    logic [DETAIL_W-1:0] detail;
  } entry_t;

  typedef enum logic [1:0] {
    PHASE_HEAD,
    PHASE_FIRST,
    PHASE_SECOND,
    PHASE_END
  } phase_e;

  // header queue, oldest in entry 0
  entry_t [HDR_DEPTH-1:0] entry_r;
  logic [HDR_COUNT_W-1:0] count_r;

  // payload word of the oldest response that has one
  logic [FLIT_W-1:0] word_r;
  logic word_valid_r;

  phase_e phase_r;

  entry_t head;
  entry_t request;
  payload_e request_payload;
  logic push;
  logic fire;
  logic pop;
  logic word_sent;

  assign head = entry_r[0];

  always_comb begin
    unique case (i_rsp_length)
      WORD_LEN: request_payload = PAYLOAD_WORD;
      PING_LEN: request_payload = PAYLOAD_PING;
      default:  request_payload = PAYLOAD_NONE;
    endcase
  end

  assign request = '{
          code: i_rsp_code,
          payload: request_payload,
          seq: i_rsp_seq,
          detail: i_rsp_detail[DETAIL_W-1:0]
      };

  logic unused_detail;
  assign unused_detail = ^i_rsp_detail[ARG_W-1:DETAIL_W];

  // a response without a word may queue behind one whose word is pending
  assign o_rsp_ready = count_r != HDR_COUNT_W'(HDR_DEPTH);
  assign o_rsp_word_ready = !word_valid_r;
  assign push = i_rsp_valid && o_rsp_ready;
  assign fire = o_local_valid && i_local_ready;
  assign pop = fire && (phase_r == PHASE_END);
  assign word_sent = fire && (phase_r == PHASE_FIRST) && (head.payload == PAYLOAD_WORD);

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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_HEAD;
    end else if (fire) begin
      unique case (phase_r)
        PHASE_HEAD: phase_r <= (head.payload == PAYLOAD_NONE) ? PHASE_END : PHASE_FIRST;
        PHASE_FIRST: phase_r <= (head.payload == PAYLOAD_PING) ? PHASE_SECOND : PHASE_END;
        PHASE_SECOND: phase_r <= PHASE_END;
        default: phase_r <= PHASE_HEAD;
      endcase
    end
  end

  // flit out
  logic [ LEN_W-1:0] head_length;
  logic [FLIT_W-1:0] head_data;
  logic [FLIT_W-1:0] first_data;

  always_comb begin
    unique case (head.payload)
      PAYLOAD_WORD: head_length = WORD_LEN;
      PAYLOAD_PING: head_length = PING_LEN;
      default: head_length = '0;
    endcase
  end

  assign head_data = {HUB_ID, head.code, head_length, head.seq, ARG_W'(head.detail)};
  assign first_data = (head.payload == PAYLOAD_PING) ? ID_WORD : word_r;
  assign o_local_valid = count_r != '0;

  always_comb begin
    unique case (phase_r)
      PHASE_HEAD: o_local_flit = '{data: head_data, kind: KIND_HEAD};
      PHASE_FIRST: o_local_flit = '{data: first_data, kind: KIND_BODY};
      PHASE_SECOND: o_local_flit = '{data: PARAM_WORD, kind: KIND_BODY};
      default: o_local_flit = '{data: '0, kind: KIND_END_GOOD};
    endcase
  end

`ifndef SYNTHESIS
  // handshakes
  assert_local_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_valid && !i_local_ready |=> o_local_valid && $stable(
      o_local_flit
  ));

  assume_rsp_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid && !o_rsp_ready |=> i_rsp_valid && $stable(
      i_rsp_code
  ) && $stable(
      i_rsp_length
  ) && $stable(
      i_rsp_seq
  ) && $stable(
      i_rsp_detail
  ));

  // requests the queue can build
  assume_rsp_length :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid |-> i_rsp_length inside {LEN_W'(0), WORD_LEN, PING_LEN});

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

  // the word sent is the one queued with this response
  assert_word_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_FIRST && head.payload == PAYLOAD_WORD |-> word_valid_r);

  assert_word_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_valid_r |-> head.payload == PAYLOAD_WORD || (count_r == HDR_COUNT_W'(HDR_DEPTH)
      && entry_r[1].payload == PAYLOAD_WORD));

  assert_second_is_ping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_SECOND |-> head.payload == PAYLOAD_PING);
`endif

endmodule
