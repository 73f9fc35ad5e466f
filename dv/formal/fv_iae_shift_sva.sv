module fv_iae_shift_sva
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned QUIET_CYCLES = 1,
    parameter int unsigned EXTRA_CYCLES = 5
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_start,
    input logic                    i_start_bank,
    input logic [   ARG_SEG_W-1:0] i_start_seg,
    input logic [ SHIFT_LEN_W-1:0] i_start_length,
    input logic                    i_start_capture,
    input logic                    i_stop,
    input logic                    o_busy,
    input logic                    o_bank,
    input logic [ ARG_CHUNK_W-1:0] o_last_chunk,
    input logic                    o_done,
    input logic                    o_abort,
    input logic                    o_ram_req,
    input logic                    o_ram_we,
    input logic [STAGE_ADDR_W-1:0] o_ram_addr,
    input logic [      FLIT_W-1:0] o_ram_wdata,
    input logic [      FLIT_W-1:0] i_ram_rdata,
    input logic [    NUM_SEGS-1:0] o_seg_sel,
    input logic                    o_seg_capture,
    input logic                    o_seg_shift,
    input logic                    o_seg_update,
    input logic                    o_seg_tdi,
    input logic [    NUM_SEGS-1:0] i_seg_tdo
);

  localparam int unsigned COUNT_W = SHIFT_LEN_W + 1;

  // the commit in progress, and one word of it picked by a free-running sequence
  logic                   active_r;
  logic                   bank_r;
  logic [  ARG_SEG_W-1:0] seg_r;
  logic [    COUNT_W-1:0] length_r;
  logic                   capture_r;
  logic [    COUNT_W-1:0] shifts_r;
  logic [    COUNT_W-1:0] cycles_r;
  logic                   captured_r;
  logic                   updated_r;
  logic                   update_q;
  logic                   stopped_r;
  logic                   start_stop_r;
  logic [            2:0] since_stop_r;
  logic [            6:0] pick_r;
  logic [BANK_WORD_W-1:0] word_r;
  logic                   read_q;
  logic                   word_known_r;
  logic [     FLIT_W-1:0] word_data_r;
  logic [     FLIT_W-1:0] returned_r;
  logic [    COUNT_W-1:0] word_first;
  logic                   word_shift;
  logic [   NUM_SEGS-1:0] seg_onehot;
  logic                   seg_strobe;
  logic                   seg_quiet;
  logic [    COUNT_W-1:0] word_covered;
  logic [     FLIT_W-1:0] word_mask;

  assign word_first = COUNT_W'(word_r) << 5;
  assign word_shift = o_seg_shift && shifts_r >= word_first
      && shifts_r < word_first + COUNT_W'(FLIT_W);
  assign seg_onehot = NUM_SEGS'(1) << seg_r;
  assign seg_strobe = o_seg_capture || o_seg_shift || o_seg_update;
  assign seg_quiet = o_seg_sel == '0 && !seg_strobe;
  assign word_covered = (shifts_r <= word_first) ? '0 :
      (shifts_r >= word_first + COUNT_W'(FLIT_W)) ? COUNT_W'(FLIT_W) : shifts_r - word_first;
  assign word_mask = FLIT_W'((33'd1 << word_covered) - 33'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      bank_r       <= 1'b0;
      seg_r        <= '0;
      length_r     <= '0;
      capture_r    <= 1'b0;
      shifts_r     <= '0;
      cycles_r     <= '0;
      captured_r   <= 1'b0;
      updated_r    <= 1'b0;
      update_q     <= 1'b0;
      stopped_r    <= 1'b0;
      start_stop_r <= 1'b0;
      since_stop_r <= '0;
      pick_r       <= 7'h2b;
      word_r       <= '0;
      read_q       <= 1'b0;
      word_known_r <= 1'b0;
      word_data_r  <= '0;
      returned_r   <= '0;
    end else begin
      update_q <= o_seg_update;
      pick_r   <= {pick_r[5:0], pick_r[6] ^ pick_r[5]};
      read_q   <= o_ram_req && !o_ram_we && o_ram_addr == STAGE_ADDR_W'(word_r);
      if (read_q && !word_known_r) begin
        word_known_r <= 1'b1;
        word_data_r  <= i_ram_rdata;
      end
      if (i_start) begin
        active_r     <= 1'b1;
        bank_r       <= i_start_bank;
        seg_r        <= i_start_seg;
        length_r     <= COUNT_W'(i_start_length);
        capture_r    <= i_start_capture;
        shifts_r     <= '0;
        cycles_r     <= '0;
        captured_r   <= 1'b0;
        updated_r    <= 1'b0;
        stopped_r    <= 1'b0;
        start_stop_r <= i_stop;
        since_stop_r <= '0;
        word_r       <= BANK_WORD_W'(pick_r % ((i_start_length + 12'd31) >> 5));
        word_known_r <= 1'b0;
        returned_r   <= '0;
      end else begin
        if (o_done || o_abort) active_r <= 1'b0;
        if (o_seg_shift) shifts_r <= shifts_r + 1'b1;
        if (active_r && cycles_r != '1) cycles_r <= cycles_r + 1'b1;
        if (o_seg_capture) captured_r <= 1'b1;
        if (o_seg_update) updated_r <= 1'b1;
        if (i_stop && active_r) stopped_r <= 1'b1;
        if ((stopped_r || i_stop && active_r) && since_stop_r != '1) begin
          since_stop_r <= since_stop_r + 1'b1;
        end
        if (word_shift) returned_r[shifts_r[4:0]] <= i_seg_tdo[seg_r];
      end
    end
  end

  // stimulus
  m_start_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy && !o_done && !o_abort);

  m_start_arguments :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_start_seg < ARG_SEG_W'(NUM_SEGS) && i_start_length != '0
        && i_start_length <= SHIFT_LEN_W'(MAX_SHIFT_BITS));

  // segment interface
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_seg_sel & (o_seg_sel - 1'b1)) == '0);

  a_select_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg_sel == '0 || active_r && o_seg_sel == seg_onehot);

  a_strobe_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !seg_strobe || active_r && o_seg_sel == seg_onehot);

  a_capture_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_seg_capture || capture_r && !captured_r && shifts_r == '0);

  a_capture_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_seg_shift || !capture_r || captured_r);

  a_shift_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_seg_shift || shifts_r < length_r && !updated_r);

  a_shift_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(active_r && shifts_r != '0 && shifts_r < length_r && !stopped_r) || o_seg_shift || i_stop);

  a_update_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_seg_update || shifts_r == length_r && !updated_r);

  a_update_not_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_seg_update || !stopped_r && !i_stop);

  a_select_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !update_q || o_seg_sel == '0);

  a_quiet_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(stopped_r && since_stop_r >= 3'(QUIET_CYCLES)) || seg_quiet);

  a_quiet_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r || seg_quiet && !o_ram_req);

  // status toward the command engine
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == active_r);

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_abort));

  a_end_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done || o_abort) || active_r);

  a_done_updated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_done || updated_r);

  a_abort_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_abort || !updated_r && (stopped_r || start_stop_r));

  a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r || o_bank == bank_r);

  a_last_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !active_r || COUNT_W'(o_last_chunk) == (length_r - 1'b1) >> 8);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !active_r || cycles_r <= length_r + COUNT_W'(EXTRA_CYCLES));

  // bank data
  a_ram_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ram_req || active_r);

  a_ram_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ram_req || o_ram_addr < LANDING_BASE);

  a_write_in_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_ram_req && o_ram_we) || (COUNT_W'(o_ram_addr) << 5) < length_r);

  a_tdi_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(word_shift && word_known_r) || o_seg_tdi == word_data_r[shifts_r[4:0]]);

  a_write_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_ram_req && o_ram_we && o_ram_addr == STAGE_ADDR_W'(word_r))
        || ((o_ram_wdata ^ returned_r) & word_mask) == '0);

  c_stop_mid_shift :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_abort && shifts_r != '0);

  c_tracked_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_req && o_ram_we && o_ram_addr == STAGE_ADDR_W'(word_r) && word_covered != '0);

endmodule
