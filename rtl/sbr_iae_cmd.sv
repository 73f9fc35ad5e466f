module sbr_iae_cmd
  import sbr_pkg::*;
#(
    parameter int unsigned RSP_WORDS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  flit_t i_cmd_flit,
    input  logic  i_cmd_valid,
    output logic  o_cmd_ready,
    input  logic  i_cmd_no_route,

    output logic             o_pkt_req,
    output logic             o_pkt_write,
    output reg_addr_t        o_pkt_addr,
    output logic      [31:0] o_pkt_wdata,
    input  logic             i_pkt_done,
    input  logic      [31:0] i_pkt_rdata,
    input  rsp_code_e        i_pkt_status,

    output seq_t o_seq_expected,
    output logic o_seq_replay_valid,

    output logic                                  o_rsp_valid,
    input  logic                                  i_rsp_ready,
    input  logic                                  i_rsp_words_ready,
    output rsp_code_e                             o_rsp_code,
    output logic      [    LEN_W-1:0]             o_rsp_length,
    output seq_t                                  o_rsp_seq,
    output logic      [    ARG_W-1:0]             o_rsp_detail,
    output logic      [RSP_WORDS-1:0][FLIT_W-1:0] o_rsp_words
);

  localparam int unsigned ADDR_TOP_W = ARG_W - REG_ADDR_W;
  localparam logic [LEN_W-1:0] PING_LEN = LEN_W'(2);
  localparam logic [LEN_W-1:0] READ_LEN = LEN_W'(1);
  localparam logic [LEN_W-1:0] WRITE_LEN = LEN_W'(1);

  typedef enum logic [3:0] {
    ST_RECV,
    ST_REPLY,
    ST_PING_ID,
    ST_PING_PARAM,
    ST_PING_DONE,
    ST_READ,
    ST_READ_DONE,
    ST_WRITE,
    ST_WRITE_DONE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // packet capture
  cmd_hdr_t hdr_r;
  logic no_route_r;
  logic in_packet_r;
  logic body_seen_r;
  logic [FLIT_W-1:0] word_r;

  // sequence state
  seq_t expected_r;
  logic replay_valid_r;
  logic last_zero_r;
  seq_t expected_next;
  seq_t last_executed;
  rsp_code_e cached_code_r;

  rsp_code_e reply_code_r;
  rsp_code_e reply_code_nxt;

  logic accept;
  logic packet_end;
  logic words_space;
  logic head_fire;
  logic body_fire;

  assign o_cmd_ready = state_r == ST_RECV;
  assign words_space = i_rsp_ready && i_rsp_words_ready;
  assign accept = i_cmd_valid && o_cmd_ready;
  assign head_fire = accept && i_cmd_flit.kind == KIND_HEAD;
  assign body_fire = accept && i_cmd_flit.kind == KIND_BODY && in_packet_r;
  assign packet_end = accept && i_cmd_flit.kind == KIND_END_GOOD && in_packet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      body_seen_r <= 1'b0;
    end else if (accept) begin
      in_packet_r <= i_cmd_flit.kind inside {KIND_HEAD, KIND_BODY} &&
          (in_packet_r || i_cmd_flit.kind == KIND_HEAD);
      body_seen_r <= body_fire;
    end
  end

  // header and first payload word; the word register also holds the ID of a ping
  always_ff @(posedge i_clk) begin
    if (head_fire) begin
      hdr_r      <= i_cmd_flit.data;
      no_route_r <= i_cmd_no_route;
    end
  end

  always_ff @(posedge i_clk) begin
    if (body_fire && !body_seen_r) begin
      word_r <= i_cmd_flit.data;
    end else if (state_r == ST_PING_PARAM) begin
      word_r <= i_pkt_rdata;
    end
  end

  // decode at the end of a good packet
  logic address_high;
  logic seq_current;
  logic seq_retry;

  assign address_high = hdr_r.arg[ARG_W-1-:ADDR_TOP_W] != '0;
  assign seq_current = hdr_r.seq == expected_r;
  assign seq_retry = replay_valid_r && (hdr_r.seq == last_executed);

  always_comb begin
    state_nxt = state_r;
    reply_code_nxt = reply_code_r;
    unique case (state_r)
      ST_RECV: begin
        if (packet_end) begin
          state_nxt = ST_REPLY;
          if (no_route_r) begin
            reply_code_nxt = RSP_NO_ROUTE;
          end else begin
            unique case (hdr_r.opcode)
              OP_PING: begin
                if (hdr_r.length != '0) reply_code_nxt = RSP_BAD_LEN;
                else state_nxt = ST_PING_ID;
              end
              OP_REG_READ: begin
                if (hdr_r.length != '0) reply_code_nxt = RSP_BAD_LEN;
                else if (address_high) reply_code_nxt = RSP_BAD_ADDR;
                else state_nxt = ST_READ;
              end
              OP_REG_WRITE: begin
                if (hdr_r.length != WRITE_LEN) reply_code_nxt = RSP_BAD_LEN;
                else if (seq_current) state_nxt = ST_WRITE;
                else if (seq_retry) reply_code_nxt = cached_code_r;
                else reply_code_nxt = RSP_SEQ_ERR;
              end
              default: reply_code_nxt = RSP_BAD_OPCODE;
            endcase
          end
        end
      end
      ST_REPLY: if (i_rsp_ready) state_nxt = ST_RECV;
      ST_PING_ID: if (words_space) state_nxt = ST_PING_PARAM;
      ST_PING_PARAM: state_nxt = ST_PING_DONE;
      ST_READ: if (words_space) state_nxt = ST_READ_DONE;
      ST_WRITE: if (i_rsp_ready) state_nxt = ST_WRITE_DONE;
      default: state_nxt = ST_RECV;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_RECV;
      reply_code_r <= RSP_OK;
    end else begin
      state_r      <= state_nxt;
      reply_code_r <= reply_code_nxt;
    end
  end

  // register access; the last access of a command waits for queue space,
  // so its registered result is pushed in the cycle it returns
  logic write_executed;
  rsp_code_e write_code;

  always_comb begin
    o_pkt_req   = 1'b0;
    o_pkt_write = 1'b0;
    o_pkt_addr  = hdr_r.arg[REG_ADDR_W-1:0];
    unique case (state_r)
      ST_PING_ID: begin
        o_pkt_req  = words_space;
        o_pkt_addr = REG_ID;
      end
      ST_PING_PARAM: begin
        o_pkt_req  = 1'b1;
        o_pkt_addr = REG_PARAM;
      end
      ST_READ: o_pkt_req = words_space;
      ST_WRITE: begin
        o_pkt_req   = i_rsp_ready && !address_high;
        o_pkt_write = 1'b1;
      end
      default: ;
    endcase
  end

  assign o_pkt_wdata = word_r;
  assign write_executed = state_r == ST_WRITE_DONE;
  assign write_code = address_high ? RSP_BAD_ADDR : i_pkt_status;

  // sequence rule
  // The expected value skips 0 after 255, so 0 is expected only after a reset and
  // a SEQ_ERR with expected 0 tells the tester that the hub lost its state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r     <= '0;
      last_zero_r    <= 1'b0;
      replay_valid_r <= 1'b0;
      cached_code_r  <= RSP_OK;
    end else if (write_executed) begin
      expected_r     <= expected_next;
      last_zero_r    <= expected_r == '0;
      replay_valid_r <= 1'b1;
      cached_code_r  <= write_code;
    end
  end

  assign expected_next = (expected_r == '1) ? seq_t'(1) : expected_r + 1'b1;
  assign last_executed = (expected_r == seq_t'(1) && !last_zero_r) ? '1 : expected_r - 1'b1;

  assign o_seq_expected = expected_r;
  assign o_seq_replay_valid = replay_valid_r;

  // response request
  always_comb begin
    o_rsp_valid    = 1'b0;
    o_rsp_code     = reply_code_r;
    o_rsp_length   = '0;
    o_rsp_seq      = hdr_r.seq;
    o_rsp_detail   = '0;
    o_rsp_words    = '0;
    o_rsp_words[0] = i_pkt_rdata;
    unique case (state_r)
      ST_REPLY: begin
        o_rsp_valid = 1'b1;
        if (reply_code_r == RSP_SEQ_ERR) o_rsp_detail = ARG_W'(expected_r);
        else if (reply_code_r == RSP_NO_ROUTE) o_rsp_detail = ARG_W'(hdr_r.hop);
      end
      ST_PING_DONE: begin
        o_rsp_valid    = 1'b1;
        o_rsp_code     = RSP_OK;
        o_rsp_length   = PING_LEN;
        o_rsp_words[0] = word_r;
        o_rsp_words[1] = i_pkt_rdata;
      end
      ST_READ_DONE: begin
        o_rsp_valid = 1'b1;
        o_rsp_code  = i_pkt_status;
        if (i_pkt_status == RSP_OK) o_rsp_length = READ_LEN;
      end
      ST_WRITE_DONE: begin
        o_rsp_valid = 1'b1;
        o_rsp_code  = write_code;
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  logic rsp_push;
  assign rsp_push = o_rsp_valid && i_rsp_ready;

  // command stream handshake; the receive buffer may retag a waiting flit as a bad end
  localparam flit_t RETAGGED_FLIT = '{data: '0, kind: KIND_END_BAD};

  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd_no_route
  ) && (i_cmd_flit == $past(
      i_cmd_flit
  ) || i_cmd_flit == RETAGGED_FLIT));

  // request handshake; the final access is issued only with space in the queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp_code
  ) && $stable(
      o_rsp_seq
  ) && $stable(
      o_rsp_detail
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_PING_DONE, ST_READ_DONE, ST_WRITE_DONE} |-> i_rsp_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_PING_PARAM, ST_PING_DONE, ST_READ_DONE} |-> i_rsp_words_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_PING_PARAM, ST_PING_DONE, ST_READ_DONE} |-> i_pkt_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_WRITE_DONE && !address_high |-> i_pkt_done);

  // one response per good packet, and the stream stays stalled until it is queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packet_end |=> !o_cmd_ready until_with rsp_push);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |=> o_cmd_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !o_cmd_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_cmd_flit.kind == KIND_END_BAD |=> o_cmd_ready && !o_rsp_valid);

  // the sequence moves by one, skipping 0, and only on an executed write
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && expected_r != $past(
      expected_r
  ) |-> $past(
      write_executed
  ) && expected_r == $past(
      expected_next
  ) && expected_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      replay_valid_r
  ) |-> $past(
      write_executed
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pkt_req && o_pkt_write |-> hdr_r.opcode == OP_REG_WRITE && seq_current && !no_route_r);

  // the response code set
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid |-> o_rsp_code inside {RSP_OK, RSP_SEQ_ERR, RSP_NO_ROUTE, RSP_BAD_OPCODE,
      RSP_BAD_LEN, RSP_BAD_ADDR, RSP_REFUSED});
`endif

endmodule
