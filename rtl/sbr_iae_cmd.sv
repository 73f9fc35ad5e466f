module sbr_iae_cmd
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_SEGS = 32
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

    output logic                   o_rsp_valid,
    input  logic                   i_rsp_ready,
    input  logic                   i_rsp_word_ready,
    output rsp_code_e              o_rsp_code,
    output logic      [ LEN_W-1:0] o_rsp_length,
    output seq_t                   o_rsp_seq,
    output logic      [ ARG_W-1:0] o_rsp_detail,
    output logic      [FLIT_W-1:0] o_rsp_word,
    output logic                   o_rsp_bank,
    output logic      [ARG_CHUNK_W-1:0] o_rsp_chunk,

    // verilator lint_off UNUSEDSIGNAL
    input logic i_pwr_good,

    output logic                    o_stage_req,
    output logic                    o_stage_we,
    output logic                    o_stage_bank,
    output logic [STAGE_ADDR_W-1:0] o_stage_addr,
    output logic [      FLIT_W-1:0] o_stage_wdata,
    input  logic                    i_stage_grant,
    input  logic [NUM_BANKS-1:0][FLIT_W-1:0] i_stage_rdata,

    output logic                   o_commit_start,
    output logic                   o_commit_bank,
    output logic [  ARG_SEG_W-1:0] o_commit_seg,
    output logic [SHIFT_LEN_W-1:0] o_commit_length,
    output logic                   o_commit_capture,
    input  logic                   i_commit_busy,
    input  logic                   i_commit_bank,
    input  logic [ARG_CHUNK_W-1:0] i_commit_last_chunk,
    input  logic                   i_commit_done,
    input  logic                   i_commit_abort,

    input logic [NUM_BANKS-1:0] i_read_pending
    // verilator lint_on UNUSEDSIGNAL
);

  // shift path ports, not driven yet
  assign o_rsp_bank       = 1'b0;
  assign o_rsp_chunk      = '0;
  assign o_stage_req      = 1'b0;
  assign o_stage_we       = 1'b0;
  assign o_stage_bank     = 1'b0;
  assign o_stage_addr     = '0;
  assign o_stage_wdata    = '0;
  assign o_commit_start   = 1'b0;
  assign o_commit_bank    = 1'b0;
  assign o_commit_seg     = '0;
  assign o_commit_length  = '0;
  assign o_commit_capture = 1'b0;

  localparam int unsigned ADDR_TOP_W = ARG_W - REG_ADDR_W;

  // payload lengths of commands and responses
  localparam logic [LEN_W-1:0] PING_CMD_LEN = LEN_W'(0);
  localparam logic [LEN_W-1:0] READ_CMD_LEN = LEN_W'(0);
  localparam logic [LEN_W-1:0] WRITE_CMD_LEN = LEN_W'(1);
  localparam logic [LEN_W-1:0] PING_RSP_LEN = LEN_W'(2);
  localparam logic [LEN_W-1:0] READ_RSP_LEN = LEN_W'(1);

  // command class, decoded from the header as it arrives
  typedef enum logic [2:0] {
    CMD_PING,
    CMD_READ,
    CMD_WRITE,
    CMD_WRITE_BAD_ADDR,
    CMD_BAD_ADDR,
    CMD_BAD_LEN,
    CMD_BAD_OPCODE,
    CMD_NO_ROUTE
  } command_e;

  typedef enum logic [1:0] {
    ST_RECV,
    ST_REPLY,
    ST_ACCESS,
    ST_DONE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // packet capture
  cmd_hdr_t header;
  logic address_high;
  command_e command_nxt;
  command_e command_r;
  seq_t seq_r;
  reg_addr_t addr_r;
  logic in_packet_r;
  logic [FLIT_W-1:0] word_r;

  logic accept;
  logic head_fire;
  logic packet_end;

  assign o_cmd_ready = state_r == ST_RECV;
  assign accept = i_cmd_valid && o_cmd_ready;
  assign head_fire = accept && i_cmd_flit.kind == KIND_HEAD;
  assign packet_end = accept && i_cmd_flit.kind == KIND_END_GOOD && in_packet_r;

  assign header = i_cmd_flit.data;
  assign address_high = header.arg[ARG_W-1-:ADDR_TOP_W] != '0;

  // header checks in table order; the sequence check waits for the end
  always_comb begin
    unique case (header.opcode)
      OP_PING: command_nxt = (header.length == PING_CMD_LEN) ? CMD_PING : CMD_BAD_LEN;
      OP_REG_READ: begin
        if (header.length != READ_CMD_LEN) command_nxt = CMD_BAD_LEN;
        else if (address_high) command_nxt = CMD_BAD_ADDR;
        else command_nxt = CMD_READ;
      end
      OP_REG_WRITE: begin
        if (header.length != WRITE_CMD_LEN) command_nxt = CMD_BAD_LEN;
        else if (address_high) command_nxt = CMD_WRITE_BAD_ADDR;
        else command_nxt = CMD_WRITE;
      end
      default: command_nxt = CMD_BAD_OPCODE;
    endcase
    if (i_cmd_no_route) command_nxt = CMD_NO_ROUTE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      command_r   <= CMD_BAD_OPCODE;
    end else if (accept) begin
      in_packet_r <= i_cmd_flit.kind inside {KIND_HEAD, KIND_BODY} &&
          (in_packet_r || i_cmd_flit.kind == KIND_HEAD);
      if (head_fire) command_r <= command_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_fire) begin
      seq_r  <= header.seq;
      // a packet with no route needs only its hop count, kept in the address
      addr_r <= i_cmd_no_route ? REG_ADDR_W'(header.hop) : header.arg[REG_ADDR_W-1:0];
    end
  end

  // only a write of length 1 uses the payload, so every body flit may load it
  always_ff @(posedge i_clk) begin
    if (accept && i_cmd_flit.kind == KIND_BODY) begin
      word_r <= i_cmd_flit.data;
    end
  end

  // sequence state
  seq_t expected_r;
  logic replay_valid_r;
  logic last_zero_r;
  rsp_code_e cached_code_r;
  seq_t expected_next;
  seq_t last_executed;
  logic seq_current;
  logic seq_retry;
  logic is_write;

  assign seq_current = seq_r == expected_r;
  assign seq_retry = replay_valid_r && (seq_r == last_executed);
  assign is_write = command_r inside {CMD_WRITE, CMD_WRITE_BAD_ADDR};

  // control
  logic words_space;
  logic access_space;

  assign words_space  = i_rsp_ready && i_rsp_word_ready;
  assign access_space = (command_r == CMD_READ) ? words_space : i_rsp_ready;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_RECV: begin
        if (packet_end) begin
          if (command_r == CMD_READ || (is_write && seq_current)) state_nxt = ST_ACCESS;
          else state_nxt = ST_REPLY;
        end
      end
      ST_REPLY:  if (i_rsp_ready) state_nxt = ST_RECV;
      ST_ACCESS: if (access_space) state_nxt = ST_DONE;
      default:   state_nxt = ST_RECV;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_RECV;
    end else begin
      state_r <= state_nxt;
    end
  end

  // register access, issued only with queue space for its result
  logic write_executed;
  rsp_code_e write_code;

  assign o_pkt_req = state_r == ST_ACCESS && access_space && command_r != CMD_WRITE_BAD_ADDR;
  assign o_pkt_write = command_r != CMD_READ;
  assign o_pkt_addr = addr_r;
  assign o_pkt_wdata = word_r;

  assign write_executed = state_r == ST_DONE && is_write;
  assign write_code = (command_r == CMD_WRITE_BAD_ADDR) ? RSP_BAD_ADDR : i_pkt_status;

  // sequence rule; the expected value skips 0 after 255, so an expected 0 in a
  // SEQ_ERR tells the tester that the hub was reset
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

  // response request; the queue builds the ping payload itself
  always_comb begin
    o_rsp_valid  = state_r inside {ST_REPLY, ST_DONE};
    o_rsp_code   = RSP_OK;
    o_rsp_length = '0;
    o_rsp_seq    = seq_r;
    o_rsp_detail = '0;
    o_rsp_word   = i_pkt_rdata;
    if (state_r == ST_DONE) begin
      if (command_r == CMD_READ) begin
        o_rsp_code = i_pkt_status;
        if (i_pkt_status == RSP_OK) o_rsp_length = READ_RSP_LEN;
      end else begin
        o_rsp_code = write_code;
      end
    end else begin
      unique case (command_r)
        CMD_PING: o_rsp_length = PING_RSP_LEN;
        CMD_BAD_ADDR: o_rsp_code = RSP_BAD_ADDR;
        CMD_BAD_LEN: o_rsp_code = RSP_BAD_LEN;
        CMD_BAD_OPCODE: o_rsp_code = RSP_BAD_OPCODE;
        CMD_NO_ROUTE: begin
          o_rsp_code   = RSP_NO_ROUTE;
          o_rsp_detail = ARG_W'(addr_r[HOP_W-1:0]);
        end
        default: begin
          if (seq_retry) begin
            o_rsp_code = cached_code_r;
          end else begin
            o_rsp_code   = RSP_SEQ_ERR;
            o_rsp_detail = ARG_W'(expected_r);
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  logic rsp_push;
  assign rsp_push = o_rsp_valid && i_rsp_ready;

  // command stream; the receive buffer may retag a waiting flit as a bad end

  assume_cmd_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd_no_route
  ) && (i_cmd_flit == $past(
      i_cmd_flit
  ) || i_cmd_flit == FLIT_CUT_END));

  // response request holds until queued
  assert_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp_code
  ) && $stable(
      o_rsp_length
  ) && $stable(
      o_rsp_seq
  ) && $stable(
      o_rsp_detail
  ));

  // an access is issued only with queue space, so its result is queued at once
  assert_done_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_DONE |-> i_rsp_ready);

  assert_read_word_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DONE && command_r == CMD_READ |-> i_rsp_word_ready);

  assert_access_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DONE && command_r != CMD_WRITE_BAD_ADDR |-> i_pkt_done);

  assert_word_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_push && o_rsp_length != '0 && o_rsp_length != PING_RSP_LEN |-> i_rsp_word_ready);

  // only reads and writes reach the register file, a ping reads none
  assert_access_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pkt_req |-> state_r == ST_ACCESS && command_r inside {CMD_READ, CMD_WRITE});

  // one response per good packet, and the stream stays stalled until it is queued
  assert_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    packet_end |=> !o_cmd_ready until_with rsp_push);

  assert_ready_after_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |=> o_cmd_ready);

  assert_stall_while_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !o_cmd_ready);

  assert_bad_end_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_cmd_flit.kind == KIND_END_BAD |=> o_cmd_ready && !o_rsp_valid);

  // the sequence moves by one, skipping 0, and only on an executed write
  assert_seq_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && expected_r != $past(
      expected_r
  ) |-> $past(
      write_executed
  ) && expected_r == $past(
      expected_next
  ) && expected_r != '0);

  assert_replay_valid_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      replay_valid_r
  ) |-> $past(
      write_executed
  ));

  assert_write_in_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pkt_req && o_pkt_write |-> command_r == CMD_WRITE && seq_current);

  // the response code set
  assert_rsp_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> o_rsp_code inside {RSP_OK, RSP_SEQ_ERR, RSP_NO_ROUTE, RSP_BAD_OPCODE,
      RSP_BAD_LEN, RSP_BAD_ADDR, RSP_REFUSED});
`endif

endmodule
