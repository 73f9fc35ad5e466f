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

    output logic                        o_rsp_valid,
    input  logic                        i_rsp_ready,
    input  logic                        i_rsp_word_ready,
    output rsp_code_e                   o_rsp_code,
    output logic      [      LEN_W-1:0] o_rsp_length,
    output seq_t                        o_rsp_seq,
    output logic      [      ARG_W-1:0] o_rsp_detail,
    output logic      [     FLIT_W-1:0] o_rsp_word,
    output logic                        o_rsp_bank,
    output logic      [ARG_CHUNK_W-1:0] o_rsp_chunk,

    input logic                i_pwr_good,
    input logic [NUM_SEGS-1:0] i_seg_busy,

    output logic                                o_stage_req,
    output logic                                o_stage_we,
    output logic                                o_stage_bank,
    output logic [STAGE_ADDR_W-1:0]             o_stage_addr,
    output logic [      FLIT_W-1:0]             o_stage_wdata,
    input  logic                                i_stage_grant,
    input  logic [   NUM_BANKS-1:0][FLIT_W-1:0] i_stage_rdata,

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
);

  localparam int unsigned ADDR_TOP_W = ARG_W - REG_ADDR_W;

  // payload lengths of commands and responses
  localparam logic [LEN_W-1:0] PING_CMD_LEN = LEN_W'(0);
  localparam logic [LEN_W-1:0] READ_CMD_LEN = LEN_W'(0);
  localparam logic [LEN_W-1:0] WRITE_CMD_LEN = LEN_W'(1);
  localparam logic [LEN_W-1:0] LOAD_CMD_LEN = LEN_W'(WORDS_PER_CHUNK);
  localparam logic [LEN_W-1:0] COMMIT_CMD_LEN = LEN_W'(1);
  localparam logic [LEN_W-1:0] CAPTURE_CMD_LEN = LEN_W'(0);
  localparam logic [LEN_W-1:0] PING_RSP_LEN = LEN_W'(2);
  localparam logic [LEN_W-1:0] READ_RSP_LEN = LEN_W'(1);
  localparam logic [LEN_W-1:0] CAPTURE_RSP_LEN = LEN_W'(WORDS_PER_CHUNK);

  // shift lengths and the chunk a bit falls in
  localparam int unsigned CHUNK_BITS_W = $clog2(WORDS_PER_CHUNK * FLIT_W);
  localparam logic [SHIFT_LEN_W-1:0] MAX_SHIFT_LEN = SHIFT_LEN_W'(MAX_SHIFT_BITS);
  localparam int unsigned COPY_STEP_W = CHUNK_WORD_W + 1;

  // command class, decoded from the header as it arrives
  typedef enum logic [3:0] {
    CMD_PING,
    CMD_READ,
    CMD_WRITE,
    CMD_WRITE_BAD_ADDR,
    CMD_BAD_ADDR,
    CMD_BAD_LEN,
    CMD_BAD_OPCODE,
    CMD_NO_ROUTE,
    CMD_LOAD,
    CMD_CAPTURE,
    CMD_SHIFT_BUSY,
    CMD_COMMIT
  } command_e;

  typedef enum logic [2:0] {
    ST_RECV,
    ST_REPLY,
    ST_ACCESS,
    ST_DONE,
    ST_COPY,
    ST_JUDGE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // packet capture
  cmd_hdr_t header;
  logic address_high;
  logic header_bank_busy;
  command_e command_nxt;
  command_e command_r;
  seq_t seq_r;
  reg_addr_t addr_r;
  logic in_packet_r;
  logic [FLIT_W-1:0] word_r;

  logic accept;
  logic head_fire;
  logic body_fire;
  logic packet_end;

  // shift argument fields, held in the address register
  logic load_bank;
  logic [ARG_CHUNK_W-1:0] load_chunk;
  logic commit_bank;
  logic [ARG_SEG_W-1:0] commit_seg;
  logic [SHIFT_LEN_W-1:0] commit_length;

  assign load_bank = addr_r[ARG_BANK_BIT];
  assign load_chunk = addr_r[ARG_CHUNK_LSB+:ARG_CHUNK_W];
  assign commit_bank = addr_r[ARG_COMMIT_BANK_BIT];
  assign commit_seg = addr_r[ARG_SEG_LSB+:ARG_SEG_W];
  assign commit_length = word_r[SHIFT_LEN_W-1:0];

  // landing writes and the copy
  logic land_req_r;
  logic [CHUNK_WORD_W-1:0] land_index_r;
  logic [COPY_STEP_W-1:0] copy_step_r;
  logic land_stall;
  logic load_wait;
  logic copy_last;

  assign accept = i_cmd_valid && o_cmd_ready;
  assign head_fire = accept && i_cmd_flit.kind == KIND_HEAD;
  assign body_fire = accept && i_cmd_flit.kind == KIND_BODY && in_packet_r;
  assign packet_end = accept && i_cmd_flit.kind == KIND_END_GOOD && in_packet_r;

  // a load waits after its header while a read of its bank is still sending
  assign land_stall = land_req_r && !i_stage_grant;
  assign load_wait = in_packet_r && command_r == CMD_LOAD && i_read_pending[load_bank];
  assign o_cmd_ready = state_r == ST_RECV && !land_stall && !load_wait;

  assign header = i_cmd_flit.data;
  assign address_high = header.arg[ARG_W-1-:ADDR_TOP_W] != '0;
  assign header_bank_busy = i_commit_busy && i_commit_bank == header.arg[ARG_BANK_BIT];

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
      OP_SHIFT_LOAD: begin
        if (header.length != LOAD_CMD_LEN) command_nxt = CMD_BAD_LEN;
        else if (header_bank_busy) command_nxt = CMD_SHIFT_BUSY;
        else command_nxt = CMD_LOAD;
      end
      OP_SHIFT_COMMIT: command_nxt = (header.length == COMMIT_CMD_LEN) ? CMD_COMMIT : CMD_BAD_LEN;
      OP_SHIFT_READ: begin
        if (header.length != CAPTURE_CMD_LEN) command_nxt = CMD_BAD_LEN;
        else if (header_bank_busy) command_nxt = CMD_SHIFT_BUSY;
        else command_nxt = CMD_CAPTURE;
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

  // the last body flit stays here: the write data, the commit length, or the
  // landing word until its write is granted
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

  // bank flags
  logic [NUM_BANKS-1:0][CHUNKS_PER_BANK-1:0] valid_r;
  logic [NUM_BANKS-1:0] captured_r;
  logic [NUM_BANKS-1:0] aborted_r;

  // capture read, judged at its end
  rsp_code_e capture_code;

  always_comb begin
    if (aborted_r[load_bank]) capture_code = RSP_ABORTED;
    else if (!captured_r[load_bank] || !valid_r[load_bank][load_chunk])
      capture_code = RSP_NOT_READY;
    else capture_code = RSP_OK;
  end

  // commit, judged once no read of its bank is pending
  logic commit_wait;
  logic commit_executed;
  logic commit_accept;
  logic [ARG_CHUNK_W-1:0] commit_last_chunk;
  logic [CHUNKS_PER_BANK-1:0] commit_cover;
  logic commit_covered_valid;
  rsp_code_e commit_code;
  rsp_code_e judge_code;

  assign commit_last_chunk = ARG_CHUNK_W'((commit_length - 1'b1) >> CHUNK_BITS_W);

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS_PER_BANK; chunk++) begin
      commit_cover[chunk] = ARG_CHUNK_W'(chunk) <= commit_last_chunk;
    end
  end

  assign commit_covered_valid = (valid_r[commit_bank] & commit_cover) == commit_cover;

  // busy bit of the named segment. Bits from NUM_SEGS up read as idle, so a
  // segment out of range still gets BAD_ADDR.
  localparam int unsigned SEG_SPACE = 2 ** ARG_SEG_W;

  logic [SEG_SPACE-1:0] seg_busy_all;
  logic commit_seg_busy;
  logic commit_blocked;

  assign seg_busy_all = SEG_SPACE'(i_seg_busy);
  assign commit_seg_busy = seg_busy_all[commit_seg];
  assign commit_blocked = i_commit_busy || commit_seg_busy;

  always_comb begin
    if ({1'b0, commit_seg} >= (ARG_SEG_W + 1)'(NUM_SEGS)) commit_code = RSP_BAD_ADDR;
    else if (commit_length == '0 || commit_length > MAX_SHIFT_LEN) commit_code = RSP_BAD_LEN;
    else if (!i_pwr_good) commit_code = RSP_NO_POWER;
    else if (captured_r[commit_bank] || !commit_covered_valid) commit_code = RSP_NOT_READY;
    else commit_code = RSP_OK;
  end

  always_comb begin
    if (!seq_current) judge_code = seq_retry ? cached_code_r : RSP_SEQ_ERR;
    else if (commit_blocked) judge_code = RSP_BUSY;
    else judge_code = commit_code;
  end

  assign commit_wait = i_read_pending[commit_bank];
  assign commit_executed = state_r == ST_JUDGE && !commit_wait && seq_current && !commit_blocked;
  assign commit_accept = commit_executed && commit_code == RSP_OK;

  // control
  logic words_space;
  logic access_space;

  assign words_space  = i_rsp_ready && i_rsp_word_ready;
  assign access_space = (command_r == CMD_READ) ? words_space : i_rsp_ready;
  assign copy_last    = state_r == ST_COPY && i_stage_grant && copy_step_r == '1;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_RECV: begin
        if (packet_end) begin
          if (command_r == CMD_READ || (is_write && seq_current)) state_nxt = ST_ACCESS;
          else if (command_r == CMD_LOAD) state_nxt = ST_COPY;
          else if (command_r == CMD_COMMIT) state_nxt = ST_JUDGE;
          else state_nxt = ST_REPLY;
        end
      end
      ST_REPLY:  if (i_rsp_ready) state_nxt = ST_RECV;
      ST_ACCESS: if (access_space) state_nxt = ST_DONE;
      ST_COPY:   if (copy_last) state_nxt = ST_REPLY;
      ST_JUDGE:  if (!commit_wait) state_nxt = ST_REPLY;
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

  // result of a shift command, held for its response
  rsp_code_e shift_code_r;

  always_ff @(posedge i_clk) begin
    if (packet_end) begin
      shift_code_r <= (command_r == CMD_CAPTURE) ? capture_code : RSP_BUSY;
    end else if (copy_last) begin
      shift_code_r <= RSP_OK;
    end else if (state_r == ST_JUDGE) begin
      shift_code_r <= judge_code;
    end
  end

  // landing writes, one per payload word, each held until granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_req_r <= 1'b0;
    end else if (body_fire && command_r == CMD_LOAD) begin
      land_req_r <= 1'b1;
    end else if (i_stage_grant) begin
      land_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || head_fire) begin
      land_index_r <= '0;
    end else if (land_req_r && i_stage_grant) begin
      land_index_r <= land_index_r + 1'b1;
    end
  end

  // copy of the landing slot into the chunk: even steps read a landing word,
  // odd steps write it from the ram output
  logic copy_write;
  logic [CHUNK_WORD_W-1:0] copy_word;

  assign copy_write = copy_step_r[0];
  assign copy_word  = copy_step_r[COPY_STEP_W-1:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_COPY) begin
      copy_step_r <= '0;
    end else if (i_stage_grant) begin
      copy_step_r <= copy_step_r + 1'b1;
    end
  end

  always_comb begin
    o_stage_req   = land_req_r || state_r == ST_COPY;
    o_stage_we    = land_req_r || copy_write;
    o_stage_bank  = load_bank;
    o_stage_addr  = LANDING_BASE | STAGE_ADDR_W'(land_index_r);
    o_stage_wdata = word_r;
    if (state_r == ST_COPY) begin
      if (copy_write) begin
        o_stage_addr  = STAGE_ADDR_W'({load_chunk, copy_word});
        o_stage_wdata = i_stage_rdata[load_bank];
      end else begin
        o_stage_addr = LANDING_BASE | STAGE_ADDR_W'(copy_word);
      end
    end
  end

  // bank flags: a load at its copy's end, an accepted commit, and the commit engine's end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      captured_r <= '0;
      aborted_r  <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (copy_last && load_bank == 1'(bank)) begin
          if (captured_r[bank]) valid_r[bank] <= '0;
          valid_r[bank][load_chunk] <= 1'b1;
          captured_r[bank] <= 1'b0;
          aborted_r[bank] <= 1'b0;
        end
        if (commit_accept && commit_bank == 1'(bank)) begin
          valid_r[bank] <= '0;
        end
        if (i_commit_done && i_commit_bank == 1'(bank)) begin
          for (int chunk = 0; chunk < CHUNKS_PER_BANK; chunk++) begin
            if (ARG_CHUNK_W'(chunk) <= i_commit_last_chunk) valid_r[bank][chunk] <= 1'b1;
          end
          captured_r[bank] <= 1'b1;
        end
        if (i_commit_abort && i_commit_bank == 1'(bank)) begin
          aborted_r[bank] <= 1'b1;
        end
      end
    end
  end

  // commit engine start, a pulse in the cycle after the judgement
  logic commit_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_start_r <= 1'b0;
    end else begin
      commit_start_r <= commit_accept;
    end
  end

  assign o_commit_start = commit_start_r;
  assign o_commit_bank = commit_bank;
  assign o_commit_seg = commit_seg;
  assign o_commit_length = commit_length;
  assign o_commit_capture = addr_r[ARG_CAPTURE_BIT];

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
  logic seq_step;

  assign seq_step = write_executed || commit_executed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r     <= '0;
      last_zero_r    <= 1'b0;
      replay_valid_r <= 1'b0;
      cached_code_r  <= RSP_OK;
    end else if (seq_step) begin
      expected_r     <= expected_next;
      last_zero_r    <= expected_r == '0;
      replay_valid_r <= 1'b1;
      cached_code_r  <= write_executed ? write_code : commit_code;
    end
  end

  assign expected_next = (expected_r == '1) ? seq_t'(1) : expected_r + 1'b1;
  assign last_executed = (expected_r == seq_t'(1) && !last_zero_r) ? '1 : expected_r - 1'b1;

  assign o_seq_expected = expected_r;
  assign o_seq_replay_valid = replay_valid_r;

  // response request; the queue builds the ping payload and reads capture data itself
  logic shift_command;

  assign shift_command = command_r inside {CMD_LOAD, CMD_CAPTURE, CMD_SHIFT_BUSY, CMD_COMMIT};
  assign o_rsp_bank = load_bank;
  assign o_rsp_chunk = load_chunk;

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
    end else if (shift_command) begin
      o_rsp_code = shift_code_r;
      if (shift_code_r == RSP_SEQ_ERR) o_rsp_detail = ARG_W'(expected_r);
      if (command_r == CMD_CAPTURE && shift_code_r == RSP_OK) o_rsp_length = CAPTURE_RSP_LEN;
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

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assume_cmd_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd_no_route
  ) && (i_cmd_flit == $past(
      i_cmd_flit
  ) || i_cmd_flit == FLIT_CUT_END));

  // commit engine pulses come while it is busy, and it starts only when told
  assume_commit_pulses :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_done || i_commit_abort |-> i_commit_busy && !(i_commit_done && i_commit_abort));

  assume_commit_busy_rise :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_commit_busy
  ) |-> $past(
      o_commit_start
  ));

  // response request holds until queued
  assert_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp_code
  ) && $stable(
      o_rsp_length
  ) && $stable(
      o_rsp_seq
  ) && $stable(
      o_rsp_detail
  ) && $stable(
      o_rsp_bank
  ) && $stable(
      o_rsp_chunk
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
    rsp_push && o_rsp_length == READ_RSP_LEN |-> i_rsp_word_ready);

  // only reads and writes reach the register file, a ping reads none
  assert_access_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pkt_req |-> state_r == ST_ACCESS && command_r inside {CMD_READ, CMD_WRITE});

  // one response per good packet, and the stream stays stalled until it is queued
  assert_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && packet_end |=> !o_cmd_ready until_with rsp_push);

  assert_ready_after_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |=> state_r == ST_RECV);

  assert_stall_while_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !o_cmd_ready);

  assert_bad_end_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_cmd_flit.kind == KIND_END_BAD |=> o_cmd_ready && !o_rsp_valid);

  // the sequence moves by one, skipping 0, and only on an executed write or commit
  assert_seq_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && expected_r != $past(
      expected_r
  ) |-> $past(
      seq_step
  ) && expected_r == $past(
      expected_next
  ) && expected_r != '0);

  assert_replay_valid_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      replay_valid_r
  ) |-> $past(
      seq_step
  ));

  assert_write_in_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pkt_req && o_pkt_write |-> command_r == CMD_WRITE && seq_current);

  // staging port: only a load touches it, chunk words only in its copy, and a
  // request holds until granted
  assert_stage_load_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stage_req |-> command_r == CMD_LOAD);

  assert_chunk_write_in_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stage_req && o_stage_addr < LANDING_BASE |-> state_r == ST_COPY && o_stage_we);

  assert_landing_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stage_req && o_stage_addr >= LANDING_BASE |->
      o_stage_addr < LANDING_BASE + STAGE_ADDR_W'(WORDS_PER_CHUNK));

  assert_stage_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_stage_req && !i_stage_grant |=> o_stage_req && $stable(
      o_stage_we
  ) && $stable(
      o_stage_bank
  ) && $stable(
      o_stage_addr
  ) && $stable(
      o_stage_wdata
  ));

  // the copy follows a good end of a load and runs to its last write with no flit taken
  assert_copy_after_good_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      state_r == ST_COPY
  ) |-> $past(
      packet_end
  ) && command_r == CMD_LOAD);

  assert_copy_uninterrupted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_COPY |-> o_stage_req && !o_cmd_ready && !o_rsp_valid && !land_req_r);

  assert_copy_runs_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && state_r == ST_COPY && !copy_last |=> state_r == ST_COPY);

  // flags change only at a copy's end, a commit accept, or the commit engine's done or abort
  assert_valid_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && valid_r != $past(
      valid_r
  ) |-> $past(
      copy_last || commit_accept || i_commit_done
  ));

  assert_captured_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && captured_r != $past(
      captured_r
  ) |-> $past(
      copy_last || i_commit_done
  ));

  assert_aborted_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && aborted_r != $past(
      aborted_r
  ) |-> $past(
      copy_last || i_commit_abort
  ));

  // a commit starts only after an advance of the sequence, so never on a retry,
  // never beside a running commit, and never on a segment that was busy when
  // the commit was accepted
  assert_commit_start_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_start |-> $past(
      i_rst_n
  ) && expected_r != $past(
      expected_r
  ));

  assert_commit_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit_start |-> !i_commit_busy && !i_commit_done && !i_commit_abort);

  assert_commit_start_segment_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_start |-> ($past(
      seg_busy_all
  ) & (SEG_SPACE'(1) << o_commit_seg)) == '0);

  assert_commit_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_start |=> !o_commit_start);

  // a pending read of a bank holds off loads and commits of that bank
  assert_pending_blocks_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stage_req |-> !i_read_pending[o_stage_bank]);

  assert_pending_blocks_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit_start |-> !i_read_pending[o_commit_bank]);

  // no landing write for a bank in commit
  assert_no_load_in_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stage_req |-> !(i_commit_busy && i_commit_bank == o_stage_bank));

  // the response code set
  assert_rsp_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> o_rsp_code inside {RSP_OK, RSP_SEQ_ERR, RSP_BUSY, RSP_ABORTED, RSP_NO_ROUTE,
      RSP_BAD_OPCODE, RSP_BAD_LEN, RSP_BAD_ADDR, RSP_NOT_READY, RSP_NO_POWER, RSP_REFUSED});
`endif

endmodule
