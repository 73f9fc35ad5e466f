module fv_iae_cmd_sva
  import sbr_pkg::*;
(
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input flit_t                                             i_cmd_flit,
    input logic                                              i_cmd_valid,
    input logic                                              o_cmd_ready,
    input logic                                              o_pkt_req,
    input logic                                              o_pkt_write,
    input logic                                              o_rsp_valid,
    input logic                                              o_stage_req,
    input logic                                              o_stage_we,
    input logic      [STAGE_ADDR_W-1:0]                      o_stage_addr,
    input logic                                              i_stage_grant,
    input logic                                              o_commit_start,
    input logic                                              i_commit_bank,
    input logic      [ ARG_CHUNK_W-1:0]                      i_commit_last_chunk,
    input logic                                              i_commit_done,
    input logic                                              i_commit_abort,
    input seq_t                                              o_seq_expected,
    input logic                                              o_seq_replay_valid,
    input logic                                              last_zero_r,
    input rsp_code_e                                         cached_code_r,
    input logic      [   NUM_BANKS-1:0][CHUNKS_PER_BANK-1:0] valid_r,
    input logic      [   NUM_BANKS-1:0]                      captured_r,
    input logic      [   NUM_BANKS-1:0]                      aborted_r,
    input logic                                              i_commit_busy,
    input logic                                              judging,
    input logic                                              seq_current,
    input logic                                              segment_busy
);

  localparam int unsigned BODY_W = $clog2(MAX_PAYLOAD + 1);

  typedef struct packed {
    seq_t      expected;
    logic      replay_valid;
    logic      last_zero;
    rsp_code_e cached_code;
  } seq_state_t;

  typedef struct packed {
    logic [NUM_BANKS-1:0][CHUNKS_PER_BANK-1:0] valid;
    logic [NUM_BANKS-1:0]                      captured;
    logic [NUM_BANKS-1:0]                      aborted;
  } flags_t;

  logic       accept;
  logic       head_accept;
  logic       body_accept;
  logic       good_end;
  logic       bad_end;
  logic       open_r;
  logic       good_r;
  logic       quiet;
  seq_state_t seq_now;
  flags_t     flags_now;
  flags_t     flags_next;

  assign accept = i_cmd_valid && o_cmd_ready;
  assign head_accept = accept && i_cmd_flit.kind == KIND_HEAD;
  assign body_accept = accept && i_cmd_flit.kind == KIND_BODY;
  assign good_end = accept && i_cmd_flit.kind == KIND_END_GOOD && open_r;
  assign bad_end = accept && i_cmd_flit.kind == KIND_END_BAD;
  assign quiet = !good_r || accept;

  assign seq_now = '{
          expected: o_seq_expected,
          replay_valid: o_seq_replay_valid,
          last_zero: last_zero_r,
          cached_code: cached_code_r
      };
  assign flags_now = '{valid: valid_r, captured: captured_r, aborted: aborted_r};

  function automatic flags_t commit_events(flags_t flags);
    flags_t result = flags;
    if (i_commit_done) begin
      for (int chunk = 0; chunk < CHUNKS_PER_BANK; chunk++) begin
        if (ARG_CHUNK_W'(chunk) <= i_commit_last_chunk) result.valid[i_commit_bank][chunk] = 1'b1;
      end
      result.captured[i_commit_bank] = 1'b1;
    end
    if (i_commit_abort) result.aborted[i_commit_bank] = 1'b1;
    return result;
  endfunction

  assign flags_next = commit_events(flags_now);

  // packet framing, the window after a good end, and the state seen at a header
  logic                             span_r;
  seq_state_t                       seq_start_r;
  flags_t                           flags_model_r;
  logic       [         BODY_W-1:0] bodies_r;
  logic                             payload_r;
  logic       [WORDS_PER_CHUNK-1:0] landed_r;
  logic                             landing_write;
  logic                             copy_read;
  logic       [   CHUNK_WORD_W-1:0] landing_word;

  assign landing_word = o_stage_addr[CHUNK_WORD_W-1:0];
  assign landing_write = o_stage_req && o_stage_we && o_stage_addr >= LANDING_BASE;
  assign copy_read = o_stage_req && !o_stage_we && o_stage_addr >= LANDING_BASE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      good_r    <= 1'b0;
      span_r    <= 1'b0;
      bodies_r  <= '0;
      payload_r <= 1'b0;
      landed_r  <= '0;
    end else begin
      if (accept) begin
        open_r <= i_cmd_flit.kind inside {KIND_HEAD, KIND_BODY} && (open_r || head_accept);
        good_r <= good_end;
      end
      if (head_accept || bad_end && !open_r) begin
        span_r        <= !bad_end;
        seq_start_r   <= seq_now;
        flags_model_r <= flags_next;
      end else if (span_r) begin
        if (accept && !body_accept) span_r <= 1'b0;
        flags_model_r <= commit_events(flags_model_r);
      end
      if (head_accept) begin
        bodies_r  <= '0;
        payload_r <= 1'b0;
        landed_r  <= '0;
      end else begin
        if (body_accept && open_r) bodies_r <= bodies_r + 1'b1;
        if (body_accept && open_r) payload_r <= 1'b1;
        if (landing_write && i_stage_grant) landed_r[landing_word] <= 1'b1;
      end
    end
  end

  // nothing happens inside a packet or after a bad end
  a_no_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet |-> !o_pkt_req);

  a_no_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet |-> !o_rsp_valid);

  a_no_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet |-> !o_commit_start);

  a_landing_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quiet && o_stage_req |-> o_stage_we && o_stage_addr >= LANDING_BASE
        && o_stage_addr < LANDING_BASE + STAGE_ADDR_W'(WORDS_PER_CHUNK));

  // the sequence state and the flags are those from before the bad packet
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  a_bad_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && bad_end && (span_r || !open_r) |=> seq_now == seq_start_r);

  a_bad_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && bad_end && (span_r || !open_r) |=> flags_now == flags_model_r);

  // a good packet uses only its own payload and landing words
  a_own_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pkt_req && o_pkt_write |-> payload_r);

  a_own_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_start |-> payload_r);

  a_own_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    landing_write |-> payload_r && BODY_W'(landing_word) == bodies_r - 1'b1);

  a_own_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_read |-> landed_r[landing_word]);

  // a commit refused for a busy segment starts nothing and changes no state
  logic busy_refusal;

  assign busy_refusal = judging && seq_current && !i_commit_busy && segment_busy;

  a_busy_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_start |-> !$past(segment_busy));

  a_busy_seq_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && busy_refusal |=> seq_now == $past(
      seq_now
  ));

  a_busy_flags_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && busy_refusal |=> flags_now == $past(
      flags_next
  ));

  a_busy_no_start_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_refusal |=> !o_commit_start);

  c_bad_in_payload :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bad_end && open_r && payload_r);

  c_bad_landed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bad_end && open_r && landed_r != '0);

endmodule
