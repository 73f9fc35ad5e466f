module fv_repair
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 2,
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{16, 12},
    parameter int unsigned MEM_COL_BITS = 2,
    parameter int unsigned QUIET_CYCLES = 1,
    parameter int unsigned EXTRA_CYCLES = 4
) (
    input logic                                                   i_clk,
    input logic                                                   rst_n,
    input logic                                                   clear,
    input logic                                                   rerun,
    input logic                                                   pass_done,
    input logic                                                   rerun_done,
    input logic                                                   stop,
    input logic                                                   timeout,
    input logic                                                   record_copy,
    input logic        [           NUM_MEMS-1:0][            2:0] record_state,
    input logic        [           NUM_MEMS-1:0][ROW_FIELD_W-1:0] record_row,
    input logic                                                   fail,
    input logic        [        MEM_INDEX_W-1:0]                  fail_mem,
    input logic        [ADDR_W-MEM_COL_BITS-1:0]                  fail_row,
    input logic                                                   chain_start,
    input chain_mode_e                                            chain_mode,
    input logic                                                   rep_sdo
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned FIELD_W = 1 + ROW_W;
  localparam int unsigned CHAIN_LEN = NUM_MEMS * FIELD_W;
  localparam int unsigned COUNT_W = $clog2(2 * CHAIN_LEN + EXTRA_CYCLES + 2);

  logic                                 chain_busy;
  logic                                 chain_done;
  logic                                 chain_ok;
  logic [NUM_MEMS-1:0][            2:0] live_state;
  logic [NUM_MEMS-1:0]                  live_timeout;
  logic [NUM_MEMS-1:0][ROW_FIELD_W-1:0] live_row;
  logic [NUM_MEMS-1:0]                  allocated;
  logic [NUM_MEMS-1:0]                  unrepairable;
  logic                                 rep_shift;
  logic                                 rep_sdi;
  logic                                 rep_update;

  sbr_repair #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_rerun       (rerun),
      .i_pass_done   (pass_done),
      .i_rerun_done  (rerun_done),
      .i_stop        (stop),
      .i_timeout     (timeout),
      .i_record_copy (record_copy),
      .i_record_state(record_state),
      .i_record_row  (record_row),
      .i_fail        (fail),
      .i_fail_mem    (fail_mem),
      .i_fail_row    (fail_row),
      .i_chain_start (chain_start),
      .i_chain_mode  (chain_mode),
      .o_chain_busy  (chain_busy),
      .o_chain_done  (chain_done),
      .o_chain_ok    (chain_ok),
      .o_live_state  (live_state),
      .o_live_timeout(live_timeout),
      .o_live_row    (live_row),
      .o_allocated   (allocated),
      .o_unrepairable(unrepairable),
      .o_rep_shift   (rep_shift),
      .o_rep_sdi     (rep_sdi),
      .o_rep_update  (rep_update),
      .i_rep_sdo     (rep_sdo)
  );

  logic first_r = 1'b1;
  logic reset_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    reset_r <= !rst_n;
  end

  // the chain operation in progress, from the cycle after its start
  logic                                         active_r;
  chain_mode_e                                  mode_r;
  logic        [CHAIN_LEN-1:0]                  expect_r;
  logic        [CHAIN_LEN-1:0]                  checked_r;
  logic        [CHAIN_LEN-1:0]                  sent_r;
  logic        [  COUNT_W-1:0]                  shifts_r;
  logic        [  COUNT_W-1:0]                  cycles_r;
  logic                                         mismatch_r;
  logic                                         updated_r;
  logic                                         stopped_r;
  logic        [          2:0]                  since_stop_r;
  logic        [ NUM_MEMS-1:0][            2:0] record_state_r;
  logic        [ NUM_MEMS-1:0][ROW_FIELD_W-1:0] record_row_r;

  // load bits in shift order
  logic        [CHAIN_LEN-1:0]                  load_bits;
  logic        [CHAIN_LEN-1:0]                  load_checked;

  always_comb begin
    load_bits    = '0;
    load_checked = '0;
    for (int i = 0; i < CHAIN_LEN; i++) begin
      automatic int unsigned instance_index = NUM_MEMS - 1 - i / FIELD_W;
      automatic int unsigned position = i % FIELD_W;
      automatic logic enable;
      automatic logic [ROW_FIELD_W-1:0] row;
      case (chain_mode)
        CHAIN_ALLOCATED: begin
          enable = live_state[instance_index] == MEM_ALLOCATED;
          row    = live_row[instance_index];
        end
        CHAIN_RECORD: begin
          enable = record_state[instance_index] == MEM_REPAIRED;
          row    = record_row[instance_index];
        end
        default: begin
          enable = 1'b0;
          row    = '0;
        end
      endcase
      if (position == ROW_W) begin
        load_bits[i]    = enable;
        load_checked[i] = 1'b1;
      end else begin
        load_bits[i]    = row[position];
        load_checked[i] = enable;
      end
    end
  end

  logic in_first;
  logic in_second;
  logic first_index;
  logic sdo_expected;
  logic [COUNT_W-1:0] second_index;

  assign in_first = rep_shift && shifts_r < COUNT_W'(CHAIN_LEN);
  assign in_second = rep_shift && shifts_r >= COUNT_W'(CHAIN_LEN);
  assign second_index = shifts_r - COUNT_W'(CHAIN_LEN);
  assign sdo_expected = sent_r[second_index];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_r       <= 1'b0;
      mode_r         <= CHAIN_CLEAR;
      expect_r       <= '0;
      checked_r      <= '0;
      sent_r         <= '0;
      shifts_r       <= '0;
      cycles_r       <= '0;
      mismatch_r     <= 1'b0;
      updated_r      <= 1'b0;
      stopped_r      <= 1'b0;
      since_stop_r   <= '0;
      record_state_r <= '0;
      record_row_r   <= '0;
    end else if (chain_start) begin
      active_r       <= !(stop || timeout);
      mode_r         <= chain_mode;
      expect_r       <= load_bits;
      checked_r      <= load_checked;
      sent_r         <= '0;
      shifts_r       <= '0;
      cycles_r       <= '0;
      mismatch_r     <= 1'b0;
      updated_r      <= 1'b0;
      stopped_r      <= stop || timeout;
      since_stop_r   <= 3'(stop || timeout);
      record_state_r <= record_state;
      record_row_r   <= record_row;
    end else begin
      if (chain_done || stop || timeout) begin
        active_r <= 1'b0;
      end
      if (rep_shift) begin
        shifts_r <= shifts_r + 1'b1;
      end
      if (in_first) begin
        sent_r[shifts_r] <= rep_sdi;
      end
      if (in_second && rep_sdo != sdo_expected) begin
        mismatch_r <= 1'b1;
      end
      if (active_r && cycles_r != '1) begin
        cycles_r <= cycles_r + 1'b1;
      end
      if (rep_update) begin
        updated_r <= 1'b1;
      end
      if ((stop || timeout) && active_r) begin
        stopped_r <= 1'b1;
      end
      if ((stopped_r || (stop || timeout) && active_r) && since_stop_r != '1) begin
        since_stop_r <= since_stop_r + 1'b1;
      end
    end
  end

  // one operation at a time, allocator and record still meanwhile
  always_comb begin
    if (first_r) assume (!rst_n);
    if (chain_start) assume (rst_n && !active_r && !chain_busy && chain_mode != 2'd3);
    if (active_r || chain_start) begin
      assume (!clear && !rerun && !pass_done && !rerun_done && !record_copy && !fail);
    end
    if (active_r) assume (record_state == record_state_r && record_row == record_row_r);
  end

  always_comb begin
    if (rst_n && !first_r) begin
      a_shift_active : assert (!rep_shift || active_r);
      a_update_active : assert (!rep_update || active_r);
      a_shift_update : assert (!(rep_shift && rep_update));
      a_shift_count : assert (!rep_shift || shifts_r < COUNT_W'(2 * CHAIN_LEN));
      a_load_bits :
      assert (!(in_first && !stopped_r && checked_r[shifts_r]) || rep_sdi == expect_r[shifts_r]);
      a_same_bits_twice : assert (!(in_second && !stopped_r) || rep_sdi == sent_r[second_index]);
      a_update_checked :
      assert (!rep_update || shifts_r == COUNT_W'(2 * CHAIN_LEN) && !mismatch_r && !updated_r);
      a_update_not_stopped : assert (!rep_update || !stopped_r);
      a_quiet_after_stop :
      assert (!(stopped_r && since_stop_r >= 3'(QUIET_CYCLES)) || !rep_shift && !rep_update);
      a_quiet_reset : assert (!reset_r || !rep_shift && !rep_update && !chain_busy && !chain_done);
      a_busy : assert (!chain_busy || active_r);
      a_busy_until_done : assert (!active_r || chain_busy || chain_done);
      a_done_active : assert (!chain_done || active_r);
      a_ok_updated : assert (!chain_done || chain_ok == (updated_r || rep_update));
      a_progress : assert (!active_r || cycles_r <= COUNT_W'(2 * CHAIN_LEN + EXTRA_CYCLES));
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_clean_update :
      cover (chain_done && chain_ok && mode_r == CHAIN_ALLOCATED && expect_r != '0);
      c_record_update : cover (chain_done && chain_ok && mode_r == CHAIN_RECORD && expect_r != '0);
      c_check_failure : cover (chain_done && !chain_ok && !stopped_r);
      c_stop_second_shift :
      cover (stopped_r && shifts_r > COUNT_W'(CHAIN_LEN) && since_stop_r == 3'd2);
      c_timeout_at_update : cover (timeout && rep_update);
    end
  end

endmodule
