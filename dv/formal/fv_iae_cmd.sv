module fv_iae_cmd
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 1,
    parameter int unsigned NUM_SEGS = 1,
    parameter int unsigned ADDR_W = 2,
    parameter int unsigned MEM_COL_BITS = 1
) (
    input logic                                    i_clk,
    input logic                                    rst_n,
    input flit_t                                   cmd_flit,
    input logic                                    cmd_valid,
    input logic                                    cmd_no_route,
    input logic                                    rsp_ready,
    input logic                                    rsp_word_ready,
    input logic                                    pwr_good,
    input logic           [    NUM_SEGS-1:0]       seg_busy,
    input logic           [   NUM_BANKS-1:0]       read_pending,
    input logic                                    resp_req,
    input logic                                    resp_bank,
    input logic           [STAGE_ADDR_W-1:0]       resp_addr,
    input logic                                    stop,
    input logic           [    NUM_SEGS-1:0]       seg_tdo,
    input logic                                    apb_req,
    input logic                                    apb_write,
    input reg_addr_t                               apb_addr,
    input logic           [            31:0]       apb_wdata,
    input link_state_t                             up_state,
    input link_state_t                             dn_state,
    input link_counters_t                          up_counters,
    input link_counters_t                          dn_counters,
    input logic                                    link_event,
    input logic           [       IRQ_W-1:0]       irq_events,
    input logic                                    seq_running,
    input logic           [            15:0]       seq_status,
    input logic           [    NUM_MEMS-1:0][ 2:0] live_state,
    input logic           [    NUM_MEMS-1:0]       live_timeout,
    input logic           [    NUM_MEMS-1:0][15:0] live_row,
    input logic                                    record_load,
    input logic           [    NUM_MEMS-1:0][ 2:0] record_state_in,
    input logic           [    NUM_MEMS-1:0][15:0] record_row_in
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned BODY_W = $clog2(MAX_PAYLOAD + 1);

  // between the units
  logic                                          cmd_ready;
  logic                                          pkt_req;
  logic                                          pkt_write;
  reg_addr_t                                     pkt_addr;
  logic        [               31:0]             pkt_wdata;
  logic                                          pkt_done;
  logic        [               31:0]             pkt_rdata;
  rsp_code_e                                     pkt_status;
  seq_t                                          seq_expected;
  logic                                          seq_replay_valid;
  logic                                          rsp_valid;
  rsp_code_e                                     rsp_code;
  logic        [          LEN_W-1:0]             rsp_length;
  seq_t                                          rsp_seq;
  logic        [          ARG_W-1:0]             rsp_detail;
  logic        [         FLIT_W-1:0]             rsp_word;
  logic                                          rsp_bank;
  logic        [    ARG_CHUNK_W-1:0]             rsp_chunk;
  logic                                          stage_req;
  logic                                          stage_we;
  logic                                          stage_bank;
  logic        [   STAGE_ADDR_W-1:0]             stage_addr;
  logic        [         FLIT_W-1:0]             stage_wdata;
  logic                                          stage_grant;
  logic                                          shift_req;
  logic                                          shift_we;
  logic        [   STAGE_ADDR_W-1:0]             shift_addr;
  logic        [         FLIT_W-1:0]             shift_wdata;
  logic                                          shift_grant;
  logic                                          resp_grant;
  logic        [      NUM_BANKS-1:0][FLIT_W-1:0] stage_rdata;
  logic                                          commit_start;
  logic                                          commit_bank;
  logic        [      ARG_SEG_W-1:0]             commit_seg;
  logic        [    SHIFT_LEN_W-1:0]             commit_length;
  logic                                          commit_capture;
  logic                                          commit_busy;
  logic                                          commit_active_bank;
  logic        [    ARG_CHUNK_W-1:0]             commit_last_chunk;
  logic                                          commit_done;
  logic                                          commit_abort;
  logic        [       NUM_SEGS-1:0]             seg_sel;
  logic                                          seg_capture;
  logic                                          seg_shift;
  logic                                          seg_update;
  logic                                          seg_tdi;
  logic                                          apb_done;
  logic        [               31:0]             apb_rdata;
  logic                                          apb_error;
  logic                                          up_stop_req;
  logic                                          dn_stop_req;
  logic                                          counters_clear;
  logic                                          boot_reload;
  logic                                          start_run;
  logic                                          bg_solid;
  logic                                          bg_checker;
  logic        [    BOOT_WDOG_W-1:0]             wdog_exp;
  logic        [                3:0]             march_len;
  march_elem_t [MARCH_MAX_ELEMS-1:0]             march;
  logic        [       NUM_MEMS-1:0][       2:0] record_state;
  logic        [       NUM_MEMS-1:0][      15:0] record_row;
  logic                                          irq;

  sbr_iae_cmd #(
      .NUM_SEGS(NUM_SEGS)
  ) u_cmd (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_cmd_flit         (cmd_flit),
      .i_cmd_valid        (cmd_valid),
      .o_cmd_ready        (cmd_ready),
      .i_cmd_no_route     (cmd_no_route),
      .o_pkt_req          (pkt_req),
      .o_pkt_write        (pkt_write),
      .o_pkt_addr         (pkt_addr),
      .o_pkt_wdata        (pkt_wdata),
      .i_pkt_done         (pkt_done),
      .i_pkt_rdata        (pkt_rdata),
      .i_pkt_status       (pkt_status),
      .o_seq_expected     (seq_expected),
      .o_seq_replay_valid (seq_replay_valid),
      .o_rsp_valid        (rsp_valid),
      .i_rsp_ready        (rsp_ready),
      .i_rsp_word_ready   (rsp_word_ready),
      .o_rsp_code         (rsp_code),
      .o_rsp_length       (rsp_length),
      .o_rsp_seq          (rsp_seq),
      .o_rsp_detail       (rsp_detail),
      .o_rsp_word         (rsp_word),
      .o_rsp_bank         (rsp_bank),
      .o_rsp_chunk        (rsp_chunk),
      .i_pwr_good         (pwr_good),
      .i_seg_busy         (seg_busy),
      .o_stage_req        (stage_req),
      .o_stage_we         (stage_we),
      .o_stage_bank       (stage_bank),
      .o_stage_addr       (stage_addr),
      .o_stage_wdata      (stage_wdata),
      .i_stage_grant      (stage_grant),
      .i_stage_rdata      (stage_rdata),
      .o_commit_start     (commit_start),
      .o_commit_bank      (commit_bank),
      .o_commit_seg       (commit_seg),
      .o_commit_length    (commit_length),
      .o_commit_capture   (commit_capture),
      .i_commit_busy      (commit_busy),
      .i_commit_bank      (commit_active_bank),
      .i_commit_last_chunk(commit_last_chunk),
      .i_commit_done      (commit_done),
      .i_commit_abort     (commit_abort),
      .i_read_pending     (read_pending)
  );

  sbr_stage u_stage (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cmd_req    (stage_req),
      .i_cmd_we     (stage_we),
      .i_cmd_bank   (stage_bank),
      .i_cmd_addr   (stage_addr),
      .i_cmd_wdata  (stage_wdata),
      .o_cmd_grant  (stage_grant),
      .i_shift_req  (shift_req),
      .i_shift_we   (shift_we),
      .i_shift_bank (commit_active_bank),
      .i_shift_addr (shift_addr),
      .i_shift_wdata(shift_wdata),
      .o_shift_grant(shift_grant),
      .i_resp_req   (resp_req),
      .i_resp_bank  (resp_bank),
      .i_resp_addr  (resp_addr),
      .o_resp_grant (resp_grant),
      .o_rdata      (stage_rdata)
  );

  sbr_iae_shift #(
      .NUM_SEGS(NUM_SEGS)
  ) u_shift (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_start        (commit_start),
      .i_start_bank   (commit_bank),
      .i_start_seg    (commit_seg),
      .i_start_length (commit_length),
      .i_start_capture(commit_capture),
      .i_stop         (stop),
      .o_busy         (commit_busy),
      .o_bank         (commit_active_bank),
      .o_last_chunk   (commit_last_chunk),
      .o_done         (commit_done),
      .o_abort        (commit_abort),
      .o_ram_req      (shift_req),
      .o_ram_we       (shift_we),
      .o_ram_addr     (shift_addr),
      .o_ram_wdata    (shift_wdata),
      .i_ram_rdata    (stage_rdata[commit_active_bank]),
      .o_seg_sel      (seg_sel),
      .o_seg_capture  (seg_capture),
      .o_seg_shift    (seg_shift),
      .o_seg_update   (seg_update),
      .o_seg_tdi      (seg_tdi),
      .i_seg_tdo      (seg_tdo)
  );

  sbr_regs #(
      .HUB_ID      (4'd0),
      .NUM_MEMS    (NUM_MEMS),
      .NUM_SEGS    (NUM_SEGS),
      .ADDR_W      (ADDR_W),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_pkt_req         (pkt_req),
      .i_pkt_write       (pkt_write),
      .i_pkt_addr        (pkt_addr),
      .i_pkt_wdata       (pkt_wdata),
      .o_pkt_done        (pkt_done),
      .o_pkt_rdata       (pkt_rdata),
      .o_pkt_status      (pkt_status),
      .i_apb_req         (apb_req),
      .i_apb_write       (apb_write),
      .i_apb_addr        (apb_addr),
      .i_apb_wdata       (apb_wdata),
      .o_apb_done        (apb_done),
      .o_apb_rdata       (apb_rdata),
      .o_apb_error       (apb_error),
      .i_up_state        (up_state),
      .i_dn_state        (dn_state),
      .i_up_counters     (up_counters),
      .i_dn_counters     (dn_counters),
      .i_link_event      (link_event),
      .i_seq_expected    (seq_expected),
      .i_seq_replay_valid(seq_replay_valid),
      .i_irq_events      (irq_events),
      .i_seq_running     (seq_running),
      .i_seq_status      (seq_status),
      .i_live_state      (live_state),
      .i_live_timeout    (live_timeout),
      .i_live_row        (live_row),
      .o_up_stop_req     (up_stop_req),
      .o_dn_stop_req     (dn_stop_req),
      .o_counters_clear  (counters_clear),
      .o_boot_reload     (boot_reload),
      .o_start_run       (start_run),
      .o_bg_solid        (bg_solid),
      .o_bg_checker      (bg_checker),
      .o_wdog_exp        (wdog_exp),
      .o_march_len       (march_len),
      .o_march           (march),
      .o_record_state    (record_state),
      .o_record_row      (record_row),
      .i_record_load     (record_load),
      .i_record_state    (record_state_in),
      .i_record_row      (record_row_in),
      .o_irq             (irq)
  );

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // packet framing as the receive buffer and the router deliver it
  logic                  accept;
  logic                  head_accept;
  logic                  body_accept;
  logic                  good_end;
  logic                  bad_end;
  logic                  open_r;
  logic     [BODY_W-1:0] bodies_r;
  cmd_hdr_t              header_r;
  logic                  no_route_r;

  assign accept = cmd_valid && cmd_ready;
  assign head_accept = accept && cmd_flit.kind == KIND_HEAD;
  assign body_accept = accept && cmd_flit.kind == KIND_BODY;
  assign good_end = accept && cmd_flit.kind == KIND_END_GOOD;
  assign bad_end = accept && cmd_flit.kind == KIND_END_BAD;

  always_comb begin
    if (first_r) assume (!rst_n);
    if (accept && !open_r) assume (cmd_flit.kind inside {KIND_HEAD, KIND_END_BAD});
    if (body_accept) assume (bodies_r < BODY_W'(MAX_PAYLOAD));
    if (good_end) begin
      assume (header_r.length <= LEN_W'(MAX_PAYLOAD));
      assume (BODY_W'(header_r.length) == bodies_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r   <= 1'b0;
      bodies_r <= '0;
    end else if (accept) begin
      open_r <= cmd_flit.kind inside {KIND_HEAD, KIND_BODY};
      if (head_accept) bodies_r <= '0;
      else if (body_accept) bodies_r <= bodies_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_accept) begin
      header_r   <= cmd_flit.data;
      no_route_r <= cmd_no_route;
    end
  end

  // A good packet runs from the cycle after its end up to the next flit taken.
  // Every other cycle lies inside a packet, after a bad end or before the first
  // packet, and nothing may happen there.
  logic good_r;
  logic quiet;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      good_r <= 1'b0;
    end else if (accept) begin
      good_r <= good_end;
    end
  end

  assign quiet = rst_n && (!good_r || accept);

  // state a bad packet must leave alone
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

  typedef struct packed {
    logic                              up_stop;
    logic                              dn_stop;
    logic [IRQ_W-1:0]                  irq_status;
    logic [IRQ_W-1:0]                  irq_enable;
    logic                              boot_mode;
    logic                              bg_solid;
    logic                              bg_checker;
    logic [BOOT_WDOG_W-1:0]            wdog_exp;
    logic [3:0]                        march_len;
    march_elem_t [MARCH_MAX_ELEMS-1:0] march;
    logic [NUM_MEMS-1:0][2:0]          record_state;
    logic [NUM_MEMS-1:0][15:0]         record_row;
  } regs_t;

  seq_state_t seq_now;
  flags_t     flags_now;
  flags_t     flags_next;
  regs_t      regs_now;
  logic       regs_traffic;

  assign seq_now = '{
          expected: u_cmd.expected_r,
          replay_valid: u_cmd.replay_valid_r,
          last_zero: u_cmd.last_zero_r,
          cached_code: u_cmd.cached_code_r
      };

  assign flags_now = '{
          valid: u_cmd.valid_r,
          captured: u_cmd.captured_r,
          aborted: u_cmd.aborted_r
      };

  assign regs_now = '{
          up_stop: up_stop_req,
          dn_stop: dn_stop_req,
          irq_status: u_regs.irq_status_r,
          irq_enable: u_regs.irq_enable_r,
          boot_mode: boot_reload,
          bg_solid: bg_solid,
          bg_checker: bg_checker,
          wdog_exp: wdog_exp,
          march_len: march_len,
          march: march,
          record_state: record_state,
          record_row: record_row
      };

  // the other writers of the register file
  assign regs_traffic = apb_req || irq_events != '0 || link_event || record_load;

  // flags after the commit engine's own done and abort of this cycle
  function automatic flags_t commit_events(flags_t flags);
    flags_t result = flags;
    if (commit_done) begin
      for (int chunk = 0; chunk < CHUNKS_PER_BANK; chunk++) begin
        if (ARG_CHUNK_W'(chunk) <= commit_last_chunk)
          result.valid[commit_active_bank][chunk] = 1'b1;
      end
      result.captured[commit_active_bank] = 1'b1;
    end
    if (commit_abort) result.aborted[commit_active_bank] = 1'b1;
    return result;
  endfunction

  assign flags_next = commit_events(flags_now);

  // cycle by cycle
  logic       quiet_q = 1'b0;
  logic       traffic_q;
  seq_state_t seq_q;
  flags_t     flags_q;
  regs_t      regs_q;

  always_ff @(posedge i_clk) begin
    quiet_q   <= quiet;
    traffic_q <= regs_traffic;
    seq_q     <= seq_now;
    flags_q   <= flags_next;
    regs_q    <= regs_now;
  end

  // across a packet, from its header (or a lone bad end) to the cycle after its end
  logic       span_r;
  logic       span_traffic_r;
  logic       dropped_q = 1'b0;
  seq_state_t seq_start_r;
  flags_t     flags_model_r;
  regs_t      regs_start_r;

  always_ff @(posedge i_clk) begin
    dropped_q <= rst_n && bad_end;
    if (!rst_n) begin
      span_r <= 1'b0;
    end else if (head_accept || bad_end && !open_r) begin
      span_r         <= !bad_end;
      span_traffic_r <= regs_traffic;
      seq_start_r    <= seq_now;
      flags_model_r  <= flags_next;
      regs_start_r   <= regs_now;
    end else if (span_r) begin
      if (good_end || bad_end) span_r <= 1'b0;
      span_traffic_r <= span_traffic_r || regs_traffic;
      flags_model_r  <= commit_events(flags_model_r);
    end
  end

  // a good packet uses only its own payload and landing words
  logic                       payload_r;
  logic [WORDS_PER_CHUNK-1:0] landed_r;
  logic                       landing_write;
  logic                       copy_read;
  logic [   CHUNK_WORD_W-1:0] landing_word;

  assign landing_word = stage_addr[CHUNK_WORD_W-1:0];
  assign landing_write = stage_req && stage_we && stage_addr >= LANDING_BASE;
  assign copy_read = stage_req && !stage_we && stage_addr >= LANDING_BASE;

  always_ff @(posedge i_clk) begin
    if (!rst_n || head_accept) begin
      payload_r <= 1'b0;
      landed_r  <= '0;
    end else begin
      if (body_accept) payload_r <= 1'b1;
      if (landing_write && stage_grant) landed_r[landing_word] <= 1'b1;
    end
  end

  always_comb begin
    if (quiet) begin
      a_no_access : assert (!pkt_req);
      a_no_response : assert (!rsp_valid);
      a_no_commit : assert (!commit_start);
      a_landing_only :
      assert (!stage_req || stage_we && stage_addr >= LANDING_BASE
          && stage_addr < LANDING_BASE + STAGE_ADDR_W'(WORDS_PER_CHUNK));
    end
    if (quiet_q) begin
      h_seq_kept : assert (seq_now == seq_q);
      h_flags_kept : assert (flags_now == flags_q);
      h_regs_kept : assert (traffic_q || regs_now == regs_q && !counters_clear && !start_run);
    end
    if (dropped_q) begin
      a_bad_seq : assert (seq_now == seq_start_r);
      a_bad_flags : assert (flags_now == flags_model_r);
      a_bad_regs : assert (span_traffic_r || regs_now == regs_start_r);
    end
    if (rst_n) begin
      a_own_write : assert (!(pkt_req && pkt_write) || payload_r);
      a_own_commit : assert (!commit_start || payload_r);
      a_own_landing :
      assert (!landing_write || payload_r && BODY_W'(landing_word) == bodies_r - 1'b1);
      a_own_copy : assert (!copy_read || landed_r[landing_word]);
    end
  end

  // a commit refused for a busy segment starts nothing and changes no state
  localparam logic [2:0] STATE_JUDGE = 3'd5;

  localparam int unsigned SEG_SPACE = 2 ** ARG_SEG_W;

  logic [SEG_SPACE-1:0] seg_busy_padded;
  logic                 segment_busy;
  logic                 busy_refusal;
  logic                 busy_refusal_q = 1'b0;
  logic                 segment_busy_q = 1'b0;

  assign seg_busy_padded = SEG_SPACE'(seg_busy);
  assign segment_busy = seg_busy_padded[commit_seg];
  assign busy_refusal = u_cmd.state_r == STATE_JUDGE && !read_pending[commit_bank]
      && u_cmd.seq_current && !commit_busy && segment_busy;

  always_ff @(posedge i_clk) begin
    busy_refusal_q <= rst_n && busy_refusal;
    segment_busy_q <= segment_busy;
  end

  always_comb begin
    if (rst_n && !first_r) begin
      a_busy_no_start : assert (!commit_start || !segment_busy_q);
    end
    if (busy_refusal_q) begin
      a_busy_seq_kept : assert (seq_now == seq_q);
      a_busy_flags_kept : assert (flags_now == flags_q);
      a_busy_no_start_after : assert (!commit_start);
    end
  end

  // the engine sits in its receive state whenever nothing may happen
  localparam logic [2:0] STATE_RECV = 3'd0;

  always_comb begin
    if (rst_n && !first_r) begin
      h_recv : assert (good_r || u_cmd.state_r == STATE_RECV && !u_cmd.commit_start_r);
      h_open : assert (open_r == u_cmd.in_packet_r);
    end
  end

  // cover points: bad packets that a good end would have executed
  logic had_bad_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      had_bad_r <= 1'b0;
    end else if (bad_end && open_r) begin
      had_bad_r <= 1'b1;
    end
  end

  logic seq_current;
  logic ends_at_trailer;

  assign seq_current = header_r.seq == seq_expected;
  assign ends_at_trailer = bodies_r == BODY_W'(header_r.length)
      && cmd_flit.data[END_TRAILER_SEEN_BIT];

  always_comb begin
    if (rst_n && !first_r) begin
      c_lone : cover (bad_end && !open_r && seq_expected != '0);
      c_cut_header : cover (bad_end && open_r && bodies_r == '0 && header_r.length != '0);
      c_cut_payload :
      cover (bad_end && open_r && bodies_r != '0 && bodies_r < BODY_W'(header_r.length));
      c_bad_write :
      cover (bad_end && open_r && !no_route_r && header_r.opcode == OP_REG_WRITE
          && header_r.length == LEN_W'(1) && ends_at_trailer && seq_current
          && header_r.arg[ARG_W-1:REG_ADDR_W] == '0 && !span_traffic_r);
      c_bad_load :
      cover (bad_end && open_r && !no_route_r && header_r.opcode == OP_SHIFT_LOAD
          && ends_at_trailer && landed_r == '1
          && !u_cmd.valid_r[u_cmd.load_bank][u_cmd.load_chunk]);
      c_bad_commit :
      cover (bad_end && open_r && !no_route_r && header_r.opcode == OP_SHIFT_COMMIT
          && header_r.length == LEN_W'(1) && ends_at_trailer && seq_current && !commit_busy
          && u_cmd.commit_code == RSP_OK);
      c_bad_capture :
      cover (bad_end && open_r && !no_route_r && header_r.opcode == OP_SHIFT_READ
          && header_r.length == '0 && !commit_busy && u_cmd.capture_code == RSP_OK);
      c_event_in_packet : cover (open_r && (commit_done || commit_abort));
      c_write_after_bad : cover (pkt_req && pkt_write && had_bad_r);
      c_busy_refusal : cover (busy_refusal && u_cmd.commit_code == RSP_OK);
    end
  end

endmodule
