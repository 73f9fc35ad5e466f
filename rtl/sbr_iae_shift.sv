module sbr_iae_shift
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_SEGS = 32
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_start_bank,
    input  logic [   ARG_SEG_W-1:0] i_start_seg,
    input  logic [ SHIFT_LEN_W-1:0] i_start_length,
    input  logic                    i_start_capture,
    input  logic                    i_stop,
    output logic                    o_busy,
    output logic                    o_bank,
    output logic [ ARG_CHUNK_W-1:0] o_last_chunk,
    output logic                    o_done,
    output logic                    o_abort,
    output logic                    o_ram_req,
    output logic                    o_ram_we,
    output logic [STAGE_ADDR_W-1:0] o_ram_addr,
    output logic [      FLIT_W-1:0] o_ram_wdata,
    input  logic [      FLIT_W-1:0] i_ram_rdata,
    output logic [    NUM_SEGS-1:0] o_seg_sel,
    output logic                    o_seg_capture,
    output logic                    o_seg_shift,
    output logic                    o_seg_update,
    output logic                    o_seg_tdi,
    input  logic [    NUM_SEGS-1:0] i_seg_tdo
);

  localparam int unsigned SEG_W = (NUM_SEGS > 1) ? $clog2(NUM_SEGS) : 1;
  localparam int unsigned BIT_W = $clog2(FLIT_W);
  localparam int unsigned INDEX_W = BANK_WORD_W + BIT_W;
  localparam logic [BIT_W-1:0] READ_AHEAD_BIT = BIT_W'(FLIT_W - 1);
  localparam logic [BIT_W-1:0] WRITE_BACK_BIT = BIT_W'(0);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_READ,
    ST_SELECT,
    ST_CAPTURE,
    ST_SHIFT,
    ST_LAST,
    ST_UPDATE,
    ST_DONE,
    ST_ABORT
  } state_e;

  state_e                   state_r;
  state_e                   state_nxt;
  logic                     bank_r;
  logic                     capture_r;
  logic   [      SEG_W-1:0] seg_r;
  logic   [    INDEX_W-1:0] last_r;
  logic   [    INDEX_W-1:0] index_r;
  logic   [     FLIT_W-1:0] scan_r;
  logic   [     FLIT_W-1:0] scan_shifted;

  logic                     advance;
  logic                     advance_last;
  logic                     shifting;
  logic                     read_first;
  logic                     read_ahead;
  logic                     write_back;
  logic                     write_final;
  logic   [BANK_WORD_W-1:0] word;
  logic   [      BIT_W-1:0] align;
  logic   [     FLIT_W-1:0] scan_rotated;

  // index_r is the bank bit that shifts in the next cycle
  assign advance = (state_r == ST_SELECT && !capture_r) || state_r == ST_CAPTURE
      || state_r == ST_SHIFT;
  assign advance_last = (index_r == last_r);
  assign shifting = (state_r == ST_SHIFT) || (state_r == ST_LAST);

  // next state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) state_nxt = i_stop ? ST_ABORT : ST_READ;
      end
      ST_READ: state_nxt = ST_SELECT;
      ST_SELECT, ST_CAPTURE, ST_SHIFT: begin
        if (!advance) state_nxt = ST_CAPTURE;
        else state_nxt = advance_last ? ST_LAST : ST_SHIFT;
      end
      ST_LAST: state_nxt = ST_UPDATE;
      ST_UPDATE: state_nxt = ST_DONE;
      ST_DONE, ST_ABORT: state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
    if (i_stop && o_busy && state_r != ST_DONE && state_r != ST_ABORT) begin
      state_nxt = ST_ABORT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      bank_r    <= 1'b0;
      capture_r <= 1'b0;
      seg_r     <= '0;
      last_r    <= '0;
      index_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_start && !o_busy) begin
        bank_r    <= i_start_bank;
        capture_r <= i_start_capture;
        seg_r     <= SEG_W'(i_start_seg);
        last_r    <= INDEX_W'(i_start_length - 1'b1);
        index_r   <= '0;
      end else if (advance) begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  // The scan register sends its bit 0 to tdi and takes the returned bit in at
  // the top, so after 32 shifts it holds the word to write back. It loads the
  // ram output only in the cycle after a read, as the output does not hold.
  assign scan_shifted = {i_seg_tdo[seg_r], scan_r[FLIT_W-1:1]};

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SELECT || write_back) begin
      scan_r <= i_ram_rdata;
    end else if (shifting) begin
      scan_r <= scan_shifted;
    end
  end

  // staging ram: word 0 first, each next word in the cycle before the last
  // shift of the word ahead of it, which is written back in that last shift
  assign read_first  = (state_r == ST_READ);
  assign read_ahead  = advance && index_r[BIT_W-1:0] == READ_AHEAD_BIT && !advance_last;
  assign write_back  = (state_r == ST_SHIFT) && index_r[BIT_W-1:0] == WRITE_BACK_BIT;
  assign write_final = (state_r == ST_UPDATE);

  always_comb begin
    if (write_final) word = last_r[INDEX_W-1:BIT_W];
    else if (write_back) word = index_r[INDEX_W-1:BIT_W] - 1'b1;
    else if (read_ahead) word = index_r[INDEX_W-1:BIT_W] + 1'b1;
    else word = '0;
  end

  assign o_ram_req = read_first || read_ahead || write_back || write_final;
  assign o_ram_we = write_back || write_final;
  assign o_ram_addr = {1'b0, word};

  // The returned bit of a word's last shift goes from the segment straight to
  // the ram data input. The last word may be partly shifted, with its returned
  // bits at the top of the scan register above the unshifted ones, so it is
  // rotated back into place.
  assign align = ~last_r[BIT_W-1:0];
  assign scan_rotated = FLIT_W'({scan_r, scan_r} >> align);
  assign o_ram_wdata = write_final ? scan_rotated : scan_shifted;

  // status
  assign o_busy = (state_r != ST_IDLE);
  assign o_bank = bank_r;
  assign o_last_chunk = last_r[INDEX_W-1-:ARG_CHUNK_W];
  assign o_done = (state_r == ST_DONE);
  assign o_abort = (state_r == ST_ABORT);

  // segment interface
  always_comb begin
    o_seg_sel = '0;
    if (state_r inside {ST_SELECT, ST_CAPTURE, ST_SHIFT, ST_LAST, ST_UPDATE}) begin
      o_seg_sel[seg_r] = 1'b1;
    end
  end

  assign o_seg_capture = (state_r == ST_CAPTURE);
  assign o_seg_shift = shifting;
  assign o_seg_tdi = shifting && scan_r[0];

  // a stop in the update cycle takes the pulse back, so no segment ever
  // updates in or after the cycle of a stop
  assign o_seg_update = (state_r == ST_UPDATE) && !i_stop;

`ifndef SYNTHESIS
  initial begin
    assert (NUM_SEGS >= 1 && NUM_SEGS <= MAX_SEGS)
    else $error("segment count out of range");
    assert (ARG_CHUNK_W + CHUNK_WORD_W + BIT_W == INDEX_W)
    else $error("bank bit index does not split into chunk, word and bit");
  end

  // shadow of the running commit
  logic [SHIFT_LEN_W-1:0] check_length_r;
  logic [SHIFT_LEN_W-1:0] check_shifts_r;
  logic                   check_capture_r;
  logic                   check_stopped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_length_r  <= '0;
      check_shifts_r  <= '0;
      check_capture_r <= 1'b0;
      check_stopped_r <= 1'b0;
    end else if (i_start && !o_busy) begin
      check_length_r  <= i_start_length;
      check_shifts_r  <= '0;
      check_capture_r <= i_start_capture;
      check_stopped_r <= i_stop;
    end else begin
      if (o_seg_shift) check_shifts_r <= check_shifts_r + 1'b1;
      if (i_stop && o_busy) check_stopped_r <= 1'b1;
    end
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_start_arguments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_start_length >= 1 && i_start_length <= SHIFT_LEN_W'(MAX_SHIFT_BITS)
        && 32'(i_start_seg) < NUM_SEGS);

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  a_busy_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_start |=> o_busy);

  a_busy_until_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_busy && !o_done && !o_abort |=> o_busy);

  a_end_leaves_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done || o_abort |=> !o_busy);

  a_end_is_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done || o_abort |-> o_busy);

  a_done_or_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_abort));

  a_done_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(o_seg_update));

  a_abort_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |-> check_stopped_r);

  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_busy && !o_done && !o_abort |=> $stable(
      o_bank
  ) && $stable(
      o_last_chunk
  ));

  a_ram_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_req |-> o_busy);

  a_load_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_SELECT || write_back |-> $past(
      o_ram_req && !o_ram_we
  ));

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_seg_sel));

  a_steps_need_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg_shift || o_seg_capture || o_seg_update |-> o_seg_sel != '0);

  a_select_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seg_sel != '0 |-> o_busy);

  a_capture_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seg_capture |-> check_capture_r);

  a_shift_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg_shift |-> check_shifts_r < check_length_r);

  a_shift_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_seg_shift && !i_stop && check_shifts_r + 1'b1 < check_length_r |=> o_seg_shift);

  a_update_after_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg_update |-> check_shifts_r == check_length_r && !check_stopped_r);

  a_no_update_at_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> !o_seg_update);

  a_quiet_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop && o_busy |=> o_seg_sel == '0 && !o_seg_shift && !o_seg_capture && !o_seg_update);
`endif

endmodule
