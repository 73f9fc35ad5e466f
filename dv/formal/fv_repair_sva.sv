module fv_repair_sva
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_COL_BITS = 2,
    parameter int unsigned QUIET_CYCLES = 1,
    parameter int unsigned EXTRA_CYCLES = 4
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_stop,
    input logic                                        i_timeout,
    input logic        [NUM_MEMS-1:0][            2:0] i_record_state,
    input logic        [NUM_MEMS-1:0][ROW_FIELD_W-1:0] i_record_row,
    input logic                                        i_chain_start,
    input chain_mode_e                                 i_chain_mode,
    input logic                                        o_chain_busy,
    input logic                                        o_chain_done,
    input logic                                        o_chain_ok,
    input logic        [NUM_MEMS-1:0][            2:0] o_live_state,
    input logic        [NUM_MEMS-1:0][ROW_FIELD_W-1:0] o_live_row,
    input logic                                        o_rep_shift,
    input logic                                        o_rep_sdi,
    input logic                                        o_rep_update,
    input logic                                        i_rep_sdo
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned FIELD_W = 1 + ROW_W;
  localparam int unsigned CHAIN_LEN = NUM_MEMS * FIELD_W;
  localparam int unsigned COUNT_W = $clog2(2 * CHAIN_LEN + EXTRA_CYCLES + 2);

  // load bits in shift order
  logic [CHAIN_LEN-1:0] load_bits;
  logic [CHAIN_LEN-1:0] load_checked;

  always_comb begin
    load_bits    = '0;
    load_checked = '0;
    for (int i = 0; i < CHAIN_LEN; i++) begin
      automatic int unsigned instance_index = NUM_MEMS - 1 - i / FIELD_W;
      automatic int unsigned position = i % FIELD_W;
      automatic logic enable = 1'b0;
      automatic logic [ROW_FIELD_W-1:0] row = '0;
      if (i_chain_mode == CHAIN_ALLOCATED) begin
        enable = o_live_state[instance_index] == MEM_ALLOCATED;
        row    = o_live_row[instance_index];
      end else if (i_chain_mode == CHAIN_RECORD) begin
        enable = i_record_state[instance_index] == MEM_REPAIRED;
        row    = i_record_row[instance_index];
      end
      load_bits[i]    = (position == ROW_W) ? enable : row[position];
      load_checked[i] = (position == ROW_W) || enable;
    end
  end

  // the chain operation in progress
  logic                 halt;
  logic                 active_r;
  logic [CHAIN_LEN-1:0] expect_r;
  logic [CHAIN_LEN-1:0] checked_r;
  logic [CHAIN_LEN-1:0] sent_r;
  logic [  COUNT_W-1:0] shifts_r;
  logic [  COUNT_W-1:0] cycles_r;
  logic                 mismatch_r;
  logic                 updated_r;
  logic                 stopped_r;
  logic [          2:0] since_stop_r;
  logic                 in_first;
  logic                 in_second;
  logic [  COUNT_W-1:0] second_index;

  assign halt = i_stop || i_timeout;
  assign in_first = o_rep_shift && shifts_r < COUNT_W'(CHAIN_LEN);
  assign in_second = o_rep_shift && shifts_r >= COUNT_W'(CHAIN_LEN);
  assign second_index = shifts_r - COUNT_W'(CHAIN_LEN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      expect_r     <= '0;
      checked_r    <= '0;
      sent_r       <= '0;
      shifts_r     <= '0;
      cycles_r     <= '0;
      mismatch_r   <= 1'b0;
      updated_r    <= 1'b0;
      stopped_r    <= 1'b0;
      since_stop_r <= '0;
    end else if (i_chain_start) begin
      active_r     <= !halt;
      expect_r     <= load_bits;
      checked_r    <= load_checked;
      sent_r       <= '0;
      shifts_r     <= '0;
      cycles_r     <= '0;
      mismatch_r   <= 1'b0;
      updated_r    <= 1'b0;
      stopped_r    <= halt;
      since_stop_r <= 3'(halt);
    end else begin
      if (o_chain_done || halt) active_r <= 1'b0;
      if (o_rep_shift) shifts_r <= shifts_r + 1'b1;
      if (in_first) sent_r[shifts_r] <= o_rep_sdi;
      if (in_second && i_rep_sdo != sent_r[second_index]) mismatch_r <= 1'b1;
      if (active_r && cycles_r != '1) cycles_r <= cycles_r + 1'b1;
      if (o_rep_update) updated_r <= 1'b1;
      if (halt && active_r) stopped_r <= 1'b1;
      if ((stopped_r || halt && active_r) && since_stop_r != '1)
        since_stop_r <= since_stop_r + 1'b1;
    end
  end

  a_shift_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rep_shift || active_r);

  a_update_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rep_update || active_r);

  a_shift_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_rep_shift || shifts_r < COUNT_W'(2 * CHAIN_LEN));

  a_load_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_first && !stopped_r && checked_r[shifts_r]) || o_rep_sdi == expect_r[shifts_r]);

  a_same_bits_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_second && !stopped_r) || o_rep_sdi == sent_r[second_index]);

  a_update_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_rep_update || shifts_r == COUNT_W'(2 * CHAIN_LEN) && !mismatch_r && !updated_r);

  a_update_not_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rep_update || !stopped_r);

  a_quiet_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(stopped_r && since_stop_r >= 3'(QUIET_CYCLES)) || !o_rep_shift && !o_rep_update);

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_chain_busy || active_r);

  a_ok_updated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_chain_done || o_chain_ok == (updated_r || o_rep_update));

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !active_r || cycles_r <= COUNT_W'(2 * CHAIN_LEN + EXTRA_CYCLES));

  c_check_failure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_chain_done && !o_chain_ok);

  c_stop_mid_chain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt && o_rep_shift);

endmodule
