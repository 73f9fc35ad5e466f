// a bind to a missing signal must fail the build rather than create an undriven net
`default_nettype none

module sbr_lbist_cover_ctrl
  import sbr_lbist_pkg::*;
(
    input wire logic                   i_clk,
    input wire logic                   i_rst_n,
    input wire logic                   i_update,
    input wire op_e                    i_op,
    input wire logic [CTL_FIELD_W-1:0] i_field,
    input wire logic [CTL_VALUE_W-1:0] i_value,
    input wire logic                   i_value_legal,
    input wire logic                   i_run_busy,
    input wire logic                   i_awake,
    input wire logic                   i_scan_fits,
    input wire logic                   i_write_taken,
    input wire logic                   i_start_bist,
    input wire logic                   i_start_scan,
    input wire result_e                i_result_nxt
);
  logic update;
  logic write;
  logic start_scan;
  logic refused_busy;
  logic refused_power;
  logic config_field;

  assign update = i_rst_n && i_update;
  assign write = update && i_op == OP_WRITE;
  assign start_scan = update && i_op == OP_START_SCAN;
  assign refused_busy = i_result_nxt == RESULT_BUSY;
  assign refused_power = i_result_nxt == RESULT_NO_POWER;
  assign config_field = i_field <= CTL_FIELD_W'(FIELD_WARMUP);

  // ops taken
  c_op_nop :
  cover property (@(posedge i_clk) update && i_op == OP_NOP);
  c_op_write :
  cover property (@(posedge i_clk) i_rst_n && i_write_taken);
  c_op_start_bist :
  cover property (@(posedge i_clk) i_rst_n && i_start_bist);
  c_op_start_scan :
  cover property (@(posedge i_clk) i_rst_n && i_start_scan);
  c_op_stop :
  cover property (@(posedge i_clk) update && i_op == OP_STOP);
  c_op_exit :
  cover property (@(posedge i_clk) update && i_op == OP_EXIT);

  // refusals, each for every op that can meet it
  c_busy_write :
  cover property (@(posedge i_clk) write && refused_busy);
  c_busy_start_bist :
  cover property (@(posedge i_clk) update && i_op == OP_START_BIST && refused_busy);
  c_busy_start_scan :
  cover property (@(posedge i_clk) start_scan && refused_busy);
  c_no_power_write :
  cover property (@(posedge i_clk) write && refused_power);
  c_no_power_start_bist :
  cover property (@(posedge i_clk) update && i_op == OP_START_BIST && refused_power);
  c_no_power_start_scan :
  cover property (@(posedge i_clk) start_scan && refused_power);
  c_range_value :
  cover property (@(posedge i_clk) write && i_result_nxt == RESULT_RANGE && config_field);
  c_range_read_only :
  cover property (@(posedge i_clk)
    write && i_result_nxt == RESULT_RANGE && i_field >= CTL_FIELD_W'(FIELD_SIGNATURE)
      && i_field <= CTL_FIELD_W'(FIELD_STATUS));
  c_range_absent :
  cover property (@(posedge i_clk)
    write && i_result_nxt == RESULT_RANGE && i_field > CTL_FIELD_W'(FIELD_STATUS));
  c_range_mask_chain :
  cover property (@(posedge i_clk)
    write && i_result_nxt == RESULT_RANGE
      && (i_field == CTL_FIELD_W'(FIELD_MASK_LO) || i_field == CTL_FIELD_W'(FIELD_MASK_HI)));
  c_length_start_scan :
  cover property (@(posedge i_clk) start_scan && i_result_nxt == RESULT_LENGTH);
  c_bad_op_6 :
  cover property (@(posedge i_clk) update && i_op == op_e'(3'd6) && i_result_nxt == RESULT_BAD_OP);
  c_bad_op_7 :
  cover property (@(posedge i_clk) update && i_op == op_e'(3'd7) && i_result_nxt == RESULT_BAD_OP);

  // order of the refusals
  c_busy_over_no_power :
  cover property (@(posedge i_clk)
    update && i_op inside {OP_WRITE, OP_START_BIST, OP_START_SCAN} && !i_awake && refused_busy);
  c_busy_over_range :
  cover property (@(posedge i_clk) write && i_run_busy && !i_value_legal && refused_busy);
  c_busy_over_length :
  cover property (@(posedge i_clk) start_scan && i_run_busy && !i_scan_fits && refused_busy);
  c_no_power_over_range :
  cover property (@(posedge i_clk) write && !i_awake && !i_value_legal && refused_power);
  c_no_power_over_length :
  cover property (@(posedge i_clk) start_scan && !i_awake && !i_scan_fits && refused_power);

  // mask fields
  c_mask_lo_write :
  cover property (@(posedge i_clk)
    i_write_taken && i_field == CTL_FIELD_W'(FIELD_MASK_LO) && i_value != '0);
  c_mask_hi_write :
  cover property (@(posedge i_clk)
    i_write_taken && i_field == CTL_FIELD_W'(FIELD_MASK_HI) && i_value != '0);
endmodule

module sbr_lbist_cover_seq
  import sbr_lbist_pkg::*;
(
    input wire logic       i_clk,
    input wire logic       i_rst_n,
    input wire state_e     i_state,
    input wire seq_phase_e i_phase,
    input wire cfg_t       i_cfg,
    input wire logic       i_misr_on,
    input wire logic       i_group_step,
    input wire logic       i_last_shift,
    input wire logic       i_window_done,
    input wire logic       i_stop,
    input wire logic       i_exit,
    input wire logic       i_abort,
    input wire logic       i_dat_shift
);
  logic window_done;
  logic window_pulses;
  logic group_shift;
  logic stop;
  logic abort;

  assign window_done = i_rst_n && i_window_done;
  assign window_pulses = window_done && i_cfg.pulses_m1 != '0;
  assign group_shift = i_rst_n && i_group_step && !i_last_shift;
  assign stop = i_rst_n && i_stop && !i_exit;
  assign abort = i_rst_n && i_abort && !i_exit;

  // both modes, each to its end
  c_mode_bist_done :
  cover property (@(posedge i_clk) i_rst_n && i_phase == PHASE_FINISH && !i_abort && !i_stop && !i_exit);
  c_mode_bist_window :
  cover property (@(posedge i_clk) window_done && i_misr_on);
  c_mode_scan_window :
  cover property (@(posedge i_clk) window_done && !i_misr_on);
  c_mode_scan_shift :
  cover property (@(posedge i_clk) i_rst_n && i_dat_shift && i_state == STATE_SCAN);

  // window shapes, counted when the window ends
  c_pulses_1 :
  cover property (@(posedge i_clk) window_done && i_cfg.pulses_m1 == 2'd0);
  c_pulses_2 :
  cover property (@(posedge i_clk) window_done && i_cfg.pulses_m1 == 2'd1);
  c_pulses_3 :
  cover property (@(posedge i_clk) window_done && i_cfg.pulses_m1 == 2'd2);
  c_pulses_4 :
  cover property (@(posedge i_clk) window_done && i_cfg.pulses_m1 == 2'd3);

  // the interval only shows between two pulses
  c_interval_1 :
  cover property (@(posedge i_clk) window_pulses && i_cfg.interval_log == 2'd0);
  c_interval_2 :
  cover property (@(posedge i_clk) window_pulses && i_cfg.interval_log == 2'd1);
  c_interval_4 :
  cover property (@(posedge i_clk) window_pulses && i_cfg.interval_log == 2'd2);
  c_interval_8 :
  cover property (@(posedge i_clk) window_pulses && i_cfg.interval_log == 2'd3);

  c_settle_0 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd0);
  c_settle_1 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd1);
  c_settle_2 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd2);
  c_settle_3 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd3);
  c_settle_4 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd4);
  c_settle_5 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd5);
  c_settle_6 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd6);
  c_settle_7 :
  cover property (@(posedge i_clk) window_done && i_cfg.settle == 3'd7);

  // the rate only shows between two shifts of a group
  c_rate_1 :
  cover property (@(posedge i_clk) group_shift && i_cfg.rate_log == 2'd0);
  c_rate_2 :
  cover property (@(posedge i_clk) group_shift && i_cfg.rate_log == 2'd1);
  c_rate_4 :
  cover property (@(posedge i_clk) group_shift && i_cfg.rate_log == 2'd2);
  c_rate_8 :
  cover property (@(posedge i_clk) group_shift && i_cfg.rate_log == 2'd3);

  // STOP in every state
  c_stop_idle :
  cover property (@(posedge i_clk) stop && i_state == STATE_IDLE);
  c_stop_bist :
  cover property (@(posedge i_clk) stop && i_state == STATE_BIST);
  c_stop_window :
  cover property (@(posedge i_clk) stop && i_state == STATE_WINDOW);
  c_stop_scan :
  cover property (@(posedge i_clk) stop && i_state == STATE_SCAN);
  c_stop_done :
  cover property (@(posedge i_clk) stop && i_state == STATE_DONE);
  c_stop_stopped :
  cover property (@(posedge i_clk) stop && i_state == STATE_STOPPED);
  c_stop_aborted :
  cover property (@(posedge i_clk) stop && i_state == STATE_ABORTED);

  // STOP in every phase of a run
  c_stop_load_on_shift :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_LOAD && i_group_step);
  c_stop_load_between :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_LOAD && !i_group_step);
  c_stop_drain :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_DRAIN && i_state == STATE_BIST);
  c_stop_finish :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_FINISH);
  c_stop_settle :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_SETTLE);
  c_stop_pulse :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_PULSE);
  c_stop_recover :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_RECOVER);
  c_stop_resume :
  cover property (@(posedge i_clk) stop && i_phase == PHASE_RESUME);

  // power abort in every state with test mode
  c_abort_bist :
  cover property (@(posedge i_clk) abort && i_state == STATE_BIST);
  c_abort_window :
  cover property (@(posedge i_clk) abort && i_state == STATE_WINDOW);
  c_abort_scan :
  cover property (@(posedge i_clk) abort && i_state == STATE_SCAN);
  c_abort_done :
  cover property (@(posedge i_clk) abort && i_state == STATE_DONE);
  c_abort_stopped :
  cover property (@(posedge i_clk) abort && i_state == STATE_STOPPED);

  // power abort in every phase of a run, and in compressed mode
  c_abort_load_on_shift :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_LOAD && i_group_step);
  c_abort_load_between :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_LOAD && !i_group_step);
  c_abort_drain :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_DRAIN && i_state == STATE_BIST);
  c_abort_finish :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_FINISH);
  c_abort_settle :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_SETTLE);
  c_abort_pulse :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_PULSE);
  c_abort_recover :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_RECOVER);
  c_abort_resume :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_RESUME);
  c_abort_scan_drain :
  cover property (@(posedge i_clk) abort && i_phase == PHASE_DRAIN && i_state == STATE_SCAN);
  c_abort_scan_window :
  cover property (@(posedge i_clk) abort && i_state == STATE_WINDOW && !i_misr_on);
endmodule

module sbr_lbist_cover_cmp
  import sbr_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32
) (
    input wire logic                  i_clk,
    input wire logic                  i_rst_n,
    input wire logic                  i_misr_take,
    input wire logic [NUM_CHAINS-1:0] i_chain_so,
    input wire logic [NUM_CHAINS-1:0] i_mask
);
  logic [2*MISR_W-1:0] outputs;
  logic [2*MISR_W-1:0] mask;
  logic [2*MISR_W-1:0] hidden;
  logic [2*MISR_W-1:0] taken;
  logic                take;

  assign outputs = (2 * MISR_W)'(i_chain_so);
  assign mask = (2 * MISR_W)'(i_mask);
  assign hidden = outputs & mask;
  assign taken = outputs & ~mask;
  assign take = i_rst_n && i_misr_take;

  // a one from a chain of 32 and up folded into the MISR
  c_fold_high :
  cover property (@(posedge i_clk) take && taken[2*MISR_W-1:MISR_W] != '0);

  // a one that the mask keeps out of the MISR, per mask field
  c_mask_lo_hides :
  cover property (@(posedge i_clk) take && hidden[MISR_W-1:0] != '0);
  c_mask_hi_hides :
  cover property (@(posedge i_clk) take && hidden[2*MISR_W-1:MISR_W] != '0);
endmodule

bind sbr_lbist_ctrl sbr_lbist_cover_ctrl u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_update     (update),
    .i_op         (op),
    .i_field      (field),
    .i_value      (value),
    .i_value_legal(value_legal),
    .i_run_busy   (run_busy),
    .i_awake      (i_awake),
    .i_scan_fits  (scan_fits_r),
    .i_write_taken(write_taken),
    .i_start_bist (o_start_bist),
    .i_start_scan (o_start_scan),
    .i_result_nxt (result_nxt)
);

bind sbr_lbist_seq sbr_lbist_cover_seq u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_state      (state_r),
    .i_phase      (phase_r),
    .i_cfg        (i_cfg),
    .i_misr_on    (misr_on_r),
    .i_group_step (group_step),
    .i_last_shift (count_r == SPAN_W'(1)),
    .i_window_done(window_done),
    .i_stop       (i_stop),
    .i_exit       (i_exit),
    .i_abort      (abort),
    .i_dat_shift  (dat_shift)
);

bind sbr_lbist_cmp sbr_lbist_cover_cmp #(
    .NUM_CHAINS(NUM_CHAINS)
) u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_misr_take(i_misr_take),
    .i_chain_so (chain_so_r),
    .i_mask     (i_mask)
);

`default_nettype wire
