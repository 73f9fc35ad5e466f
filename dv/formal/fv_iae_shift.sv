module fv_iae_shift
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_SEGS = 4,
    parameter int unsigned MAX_LENGTH = MAX_SHIFT_BITS,
    parameter int unsigned QUIET_CYCLES = 1,
    parameter int unsigned EXTRA_CYCLES = 5
) (
    input logic                   i_clk,
    input logic                   rst_n,
    input logic                   start,
    input logic                   start_bank,
    input logic [  ARG_SEG_W-1:0] start_seg,
    input logic [SHIFT_LEN_W-1:0] start_length,
    input logic                   start_capture,
    input logic                   stop,
    input logic [     FLIT_W-1:0] ram_free_data,
    input logic [     FLIT_W-1:0] ram_idle_data,
    input logic [   NUM_SEGS-1:0] seg_tdo,
    input logic                   tracked_bank,
    input logic [BANK_WORD_W-1:0] tracked_word
);

  localparam int unsigned COUNT_W = SHIFT_LEN_W + 1;

  logic                    busy;
  logic                    bank;
  logic [ ARG_CHUNK_W-1:0] last_chunk;
  logic                    done;
  logic                    abort;
  logic                    ram_req;
  logic                    ram_we;
  logic [STAGE_ADDR_W-1:0] ram_addr;
  logic [      FLIT_W-1:0] ram_wdata;
  logic [      FLIT_W-1:0] ram_rdata_r;
  logic                    ram_read_q;
  logic [      FLIT_W-1:0] ram_rdata;
  logic [    NUM_SEGS-1:0] seg_sel;
  logic                    seg_capture;
  logic                    seg_shift;
  logic                    seg_update;
  logic                    seg_tdi;

  sbr_iae_shift #(
      .NUM_SEGS(NUM_SEGS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_start_bank   (start_bank),
      .i_start_seg    (start_seg),
      .i_start_length (start_length),
      .i_start_capture(start_capture),
      .i_stop         (stop),
      .o_busy         (busy),
      .o_bank         (bank),
      .o_last_chunk   (last_chunk),
      .o_done         (done),
      .o_abort        (abort),
      .o_ram_req      (ram_req),
      .o_ram_we       (ram_we),
      .o_ram_addr     (ram_addr),
      .o_ram_wdata    (ram_wdata),
      .i_ram_rdata    (ram_rdata),
      .o_seg_sel      (seg_sel),
      .o_seg_capture  (seg_capture),
      .o_seg_shift    (seg_shift),
      .o_seg_update   (seg_update),
      .o_seg_tdi      (seg_tdi),
      .i_seg_tdo      (seg_tdo)
  );

  logic first_r = 1'b1;
  logic reset_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    reset_r <= !rst_n;
  end

  // command engine side
  always_comb begin
    if (first_r) assume (!rst_n);
    if (start) begin
      assume (rst_n && !busy && !done && !abort);
      assume (start_seg < ARG_SEG_W'(NUM_SEGS));
      assume (start_length != '0 && start_length <= SHIFT_LEN_W'(MAX_LENGTH));
    end
  end

  // one tracked word, the rest of the bank free
  logic                   tracked_bank_r;
  logic [BANK_WORD_W-1:0] tracked_word_r;

  always_ff @(posedge i_clk) begin
    tracked_bank_r <= tracked_bank;
    tracked_word_r <= tracked_word;
  end

  always_comb begin
    if (!first_r) assume (tracked_bank == tracked_bank_r && tracked_word == tracked_word_r);
  end

  logic [FLIT_W-1:0] word_r;
  logic [FLIT_W-1:0] word_nxt;
  logic              tracked_access;

  assign tracked_access = ram_req && bank == tracked_bank && ram_addr == STAGE_ADDR_W'(tracked_word);
  assign word_nxt = (tracked_access && ram_we) ? ram_wdata : word_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      word_r <= ram_free_data;
    end else begin
      word_r <= word_nxt;
    end
    ram_read_q <= ram_req && !ram_we;
    if (ram_req && !ram_we) begin
      ram_rdata_r <= tracked_access ? word_r : ram_free_data;
    end
  end

  // the macro's read data is valid only in the cycle after the read
  assign ram_rdata = ram_read_q ? ram_rdata_r : ram_idle_data;

  // the commit in progress, from the cycle after the start
  logic                 active_r;
  logic                 bank_r;
  logic [ARG_SEG_W-1:0] seg_r;
  logic [  COUNT_W-1:0] length_r;
  logic                 capture_r;
  logic [  COUNT_W-1:0] shifts_r;
  logic [  COUNT_W-1:0] cycles_r;
  logic                 captured_r;
  logic                 updated_r;
  logic                 update_q;
  logic                 stopped_r;
  logic                 start_stop_r;
  logic [          2:0] since_stop_r;
  logic [   FLIT_W-1:0] word_start_r;
  logic [   FLIT_W-1:0] captured_word_r;
  logic [  COUNT_W-1:0] word_first;
  logic                 word_shift;
  logic [ NUM_SEGS-1:0] seg_onehot;
  logic                 tdo_selected;

  assign word_first = COUNT_W'(tracked_word) << 5;
  assign word_shift = seg_shift && bank_r == tracked_bank && shifts_r >= word_first
      && shifts_r < word_first + COUNT_W'(FLIT_W);
  assign seg_onehot = NUM_SEGS'(1) << seg_r;
  assign tdo_selected = seg_tdo[seg_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_r        <= 1'b0;
      bank_r          <= 1'b0;
      seg_r           <= '0;
      length_r        <= '0;
      capture_r       <= 1'b0;
      shifts_r        <= '0;
      cycles_r        <= '0;
      captured_r      <= 1'b0;
      updated_r       <= 1'b0;
      update_q        <= 1'b0;
      stopped_r       <= 1'b0;
      start_stop_r    <= 1'b0;
      since_stop_r    <= '0;
      word_start_r    <= '0;
      captured_word_r <= '0;
    end else begin
      update_q <= seg_update;
      if (start) begin
        active_r        <= 1'b1;
        bank_r          <= start_bank;
        seg_r           <= start_seg;
        length_r        <= COUNT_W'(start_length);
        capture_r       <= start_capture;
        shifts_r        <= '0;
        cycles_r        <= '0;
        captured_r      <= 1'b0;
        updated_r       <= 1'b0;
        stopped_r       <= 1'b0;
        start_stop_r    <= stop;
        since_stop_r    <= '0;
        word_start_r    <= word_nxt;
        captured_word_r <= '0;
      end else begin
        if (done || abort) begin
          active_r <= 1'b0;
        end
        if (seg_shift) begin
          shifts_r <= shifts_r + 1'b1;
        end
        if (active_r && cycles_r != '1) begin
          cycles_r <= cycles_r + 1'b1;
        end
        if (seg_capture) begin
          captured_r <= 1'b1;
        end
        if (seg_update) begin
          updated_r <= 1'b1;
        end
        if (stop && active_r) begin
          stopped_r <= 1'b1;
        end
        if ((stopped_r || stop && active_r) && since_stop_r != '1) begin
          since_stop_r <= since_stop_r + 1'b1;
        end
        if (word_shift) begin
          captured_word_r[shifts_r[4:0]] <= tdo_selected;
        end
      end
    end
  end

  // bits of the tracked word shifted so far
  logic [COUNT_W-1:0] word_covered;
  logic [ FLIT_W-1:0] word_mask;

  assign word_covered = (shifts_r <= word_first) ? '0 :
      (shifts_r >= word_first + COUNT_W'(FLIT_W)) ? COUNT_W'(FLIT_W) : shifts_r - word_first;
  assign word_mask = FLIT_W'((33'd1 << word_covered) - 33'd1);

  logic seg_strobe;
  logic seg_quiet;
  logic tracked_in_length;

  assign seg_strobe = seg_capture || seg_shift || seg_update;
  assign seg_quiet = seg_sel == '0 && !seg_strobe;
  assign tracked_in_length = bank_r == tracked_bank && word_first < length_r;

  always_comb begin
    if (rst_n && !first_r) begin
      // segment interface
      a_select_onehot : assert ((seg_sel & (seg_sel - 1'b1)) == '0);
      a_select_segment : assert (seg_sel == '0 || active_r && seg_sel == seg_onehot);
      a_strobe_selected : assert (!seg_strobe || active_r && seg_sel == seg_onehot);
      a_one_strobe : assert (32'(seg_capture) + 32'(seg_shift) + 32'(seg_update) <= 1);
      a_capture_requested : assert (!seg_capture || capture_r && !captured_r && shifts_r == '0);
      a_capture_first : assert (!seg_shift || !capture_r || captured_r);
      a_update_not_stopped : assert (!seg_update || !stopped_r && !stop);
      a_select_falls : assert (!update_q || seg_sel == '0);
      a_quiet_after_stop : assert (!(stopped_r && since_stop_r >= 3'(QUIET_CYCLES)) || seg_quiet);
      a_quiet_idle : assert (active_r || seg_quiet && !ram_req);
      a_quiet_reset : assert (!reset_r || seg_quiet && !ram_req && !busy && !done && !abort);

      // status toward the command engine
      a_busy : assert (busy == active_r);
      a_end_once : assert (!(done && abort));
      a_end_busy : assert (!(done || abort) || active_r);
      a_done_updated : assert (!done || updated_r);
      a_abort_stopped : assert (!abort || !updated_r && (stopped_r || start_stop_r));
      a_bank : assert (!active_r || bank == bank_r);
      a_last_chunk : assert (!active_r || COUNT_W'(last_chunk) == (length_r - 1'b1) >> 8);

      // bank data
      a_ram_busy : assert (!ram_req || active_r);
      a_ram_bank : assert (!ram_req || ram_addr < LANDING_BASE);

      // shift counts
      a_shift_length : assert (!seg_shift || shifts_r < length_r && !updated_r);
      a_shift_unbroken :
      assert (!(active_r && shifts_r != '0 && shifts_r < length_r && !stopped_r)
          || seg_shift || stop);
      a_update_length : assert (!seg_update || shifts_r == length_r && !updated_r);
      a_progress : assert (!active_r || cycles_r <= length_r + COUNT_W'(EXTRA_CYCLES));
      a_write_in_length : assert (!(ram_req && ram_we) || (COUNT_W'(ram_addr) << 5) < length_r);

      // bank data through the scan
      a_tdi_data : assert (!word_shift || seg_tdi == word_start_r[shifts_r[4:0]]);
      a_write_data :
      assert (!(tracked_access && ram_we) || ((ram_wdata ^ captured_word_r) & word_mask) == '0);
      a_write_complete :
      assert (!(done && tracked_in_length) || ((word_nxt ^ captured_word_r) & word_mask) == '0);
    end
  end

  // The engine's own counters and data registers are tied to the model below,
  // which makes the counts and the data inductive. The state codes follow the
  // declaration order of the engine's state type.
  localparam logic [3:0] STATE_READ = 4'd1;
  localparam logic [3:0] STATE_CAPTURE = 4'd3;
  localparam logic [3:0] STATE_SHIFT = 4'd4;
  localparam logic [3:0] STATE_LAST = 4'd5;
  localparam logic [3:0] STATE_UPDATE = 4'd6;
  localparam logic [3:0] STATE_DONE = 4'd7;
  localparam logic [3:0] STATE_ABORT = 4'd8;

  logic [        3:0] state;
  logic               pre_shift;
  logic               in_shift;
  logic [COUNT_W-1:0] lead;

  assign state = u_dut.state_r;
  assign pre_shift = state >= STATE_READ && state <= STATE_CAPTURE;
  assign in_shift = state == STATE_SHIFT || state == STATE_LAST;
  assign lead = COUNT_W'(2) + COUNT_W'(capture_r);

  always_comb begin
    if (rst_n && !first_r) begin
      h_setup :
      assert (!active_r || COUNT_W'(u_dut.last_r) == length_r - 1'b1
          && u_dut.capture_r == capture_r && ARG_SEG_W'(u_dut.seg_r) == seg_r);
      h_pre_shift :
      assert (!pre_shift || shifts_r == '0 && u_dut.index_r == '0 && !updated_r
          && !stopped_r && cycles_r == COUNT_W'(state - STATE_READ) && (state != STATE_CAPTURE || capture_r)
          && !captured_r);
      h_shift :
      assert (!in_shift || COUNT_W'(u_dut.index_r) == (shifts_r + 1'b1 & COUNT_W'('hfff))
          && shifts_r < length_r && cycles_r == shifts_r + lead && !updated_r && !stopped_r
          && (!capture_r || captured_r));
      h_last : assert (!(state == STATE_LAST) || shifts_r == length_r - 1'b1);
      h_shift_not_last : assert (!(state == STATE_SHIFT) || shifts_r < length_r - 1'b1);
      h_update :
      assert (!(state == STATE_UPDATE) || shifts_r == length_r && cycles_r == length_r + lead
          && !updated_r && !stopped_r);
      h_done :
      assert (!(state == STATE_DONE) || shifts_r == length_r && updated_r
          && cycles_r == length_r + lead + 1'b1);
      h_abort :
      assert (!(state == STATE_ABORT) || !updated_r && cycles_r <= length_r + lead + 1'b1
          && shifts_r <= length_r);
      h_length : assert (!active_r || length_r != '0 && length_r <= COUNT_W'(MAX_LENGTH));
    end
  end
  // tracked word on its way through the scan register
  logic               tracked_read_q;
  logic [COUNT_W-1:0] word_position;
  logic               scan_word;
  logic               scan_ok;

  assign word_position = shifts_r - word_first;
  assign scan_word = bank_r == tracked_bank && (shifts_r >> 5) == COUNT_W'(tracked_word)
      && (in_shift || state == STATE_CAPTURE || state == STATE_UPDATE && shifts_r != word_first);

  always_ff @(posedge i_clk) begin
    tracked_read_q <= tracked_access && !ram_we;
  end

  // after p shifts of the word, its unshifted bits sit at the bottom and the returned ones at the top
  always_comb begin
    scan_ok = 1'b1;
    for (int j = 0; j < FLIT_W; j++) begin
      if (COUNT_W'(j) < COUNT_W'(FLIT_W) - word_position) begin
        if (u_dut.scan_r[j] != word_start_r[5'(word_position+COUNT_W'(j))]) scan_ok = 1'b0;
      end else begin
        if (u_dut.scan_r[j] != captured_word_r[5'(COUNT_W'(j) + word_position - COUNT_W'(FLIT_W))]) begin
          scan_ok = 1'b0;
        end
      end
    end
  end

  logic last_word_scan;

  assign last_word_scan = bank_r == tracked_bank && state == STATE_UPDATE
      && ((length_r - 1'b1) >> 5) == COUNT_W'(tracked_word);

  always_comb begin
    if (rst_n && !first_r) begin
      h_read_data : assert (!(tracked_read_q && active_r) || ram_rdata == word_start_r);
      h_word_kept :
      assert (!(active_r && bank_r == tracked_bank && shifts_r <= word_first)
          || word_r == word_start_r);
      h_scan : assert (!(scan_word && !(state == STATE_UPDATE)) || scan_ok);
      h_scan_last : assert (!last_word_scan || scan_ok || word_position == COUNT_W'(FLIT_W));
      h_written :
      assert (!(bank_r == tracked_bank && word_first < length_r
          && (in_shift && shifts_r >= word_first + 6'd32
          || state == STATE_UPDATE && word_first + 6'd32 < length_r || state == STATE_DONE))
          || ((word_r ^ captured_word_r) & word_mask) == '0);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_done_capture : cover (done && capture_r && length_r > COUNT_W'(FLIT_W));
      c_done_one_bit : cover (done && length_r == 1);
      c_stop_mid_shift : cover (abort && shifts_r != '0);
      c_stop_before_shift : cover (abort && shifts_r == '0);
      c_stop_at_update : cover (stop && active_r && shifts_r == length_r && !updated_r && !done);
      c_start_after_done : cover (start && cycles_r != '0 && updated_r);
      c_stop_with_start : cover (start && stop);
      c_write_tracked : cover (tracked_access && ram_we && word_covered == COUNT_W'(FLIT_W));
    end
  end

endmodule
