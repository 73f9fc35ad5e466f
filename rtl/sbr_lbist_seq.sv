module sbr_lbist_seq
  import sbr_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_awake,
    input cfg_t i_cfg,

    input logic i_start_bist,
    input logic i_start_scan,
    input logic i_stop,
    input logic i_exit,

    input logic i_dat_sel,
    input logic i_capture,
    input logic i_shift,
    input logic i_update,
    input logic i_tdi,

    output state_e o_state,
    output logic   o_test_mode,
    output logic   o_scan_en,
    output logic   o_clk_en,
    output logic   o_dat_busy,

    output logic o_gen_enable,
    output logic o_gen_load,
    output logic o_gen_clear,
    output logic o_gen_step,
    output logic o_gen_inject,
    output logic o_misr_clear,
    output logic o_misr_take,

    output logic [PATTERNS_W-1:0] o_pattern_count,
    output logic [   COUNT_W-1:0] o_shift_count,
    output logic                  o_length_error
);

  // the drain covers the two cycles from the last group step to its chain shift
  localparam logic [TICK_W-1:0] DRAIN_TICKS = TICK_W'(1);

  state_e                      state_r;
  state_e                      state_nxt;
  seq_phase_e                  phase_r;
  seq_phase_e                  phase_nxt;
  logic       [    TICK_W-1:0] tick_r;
  logic       [    TICK_W-1:0] tick_nxt;
  logic       [    SPAN_W-1:0] count_r;
  logic       [    SPAN_W-1:0] count_nxt;
  logic                        misr_on_r;
  logic                        misr_on_nxt;
  logic                        step_r;
  logic                        take_r;
  logic                        test_mode_r;
  logic                        test_mode_nxt;
  logic                        scan_en_r;
  logic                        scan_en_nxt;
  logic                        clk_en_r;
  logic                        clk_en_nxt;
  logic                        dat_busy_r;
  logic                        dat_busy_nxt;

  logic       [PATTERNS_W-1:0] pattern_count_r;
  logic       [   COUNT_W-1:0] shift_count_r;
  logic                        fresh_r;
  logic                        length_error_r;

  // reload values
  logic       [    SPAN_W-1:0] group_shifts;
  logic       [    SPAN_W-1:0] warmup;
  logic       [    TICK_W-1:0] rate_m1;
  logic       [    TICK_W-1:0] interval_m1;
  logic       [    TICK_W-1:0] settle;
  logic       [    TICK_W-1:0] settle_m1;
  logic       [    SPAN_W-1:0] pulses_m1;
  logic       [   COUNT_W-1:0] commit_bits;
  logic                        patterns_done;

  // A group counts its shifts from L down to 1. L = 4096 loads as 0 and wraps at its first step, which
  // keeps a decrement of the configuration off the start path.
  assign group_shifts = SPAN_W'(i_cfg.length);
  assign warmup = SPAN_W'(i_cfg.warmup);
  assign rate_m1 = ~({TICK_W{1'b1}} << i_cfg.rate_log);
  assign interval_m1 = ~({TICK_W{1'b1}} << i_cfg.interval_log);
  assign settle = TICK_W'(i_cfg.settle);
  assign settle_m1 = settle - TICK_W'(1);
  assign pulses_m1 = SPAN_W'(i_cfg.pulses_m1);
  assign patterns_done = pattern_count_r == i_cfg.patterns;

  // This sum is a static path, because the configuration cannot change in BIST, WINDOW or SCAN.
  assign commit_bits = COUNT_W'(i_cfg.warmup) + i_cfg.length + COUNT_W'(SCAN_DEPTH);

  // the seed goes straight to the generator
  logic unused_seed;
  assign unused_seed = ^i_cfg.seed;

  // stop, exit and power abort
  logic running;
  logic abort;
  logic stop;
  logic halt;

  assign running = state_r inside {STATE_BIST, STATE_WINDOW, STATE_SCAN};
  assign abort = test_mode_r && !i_awake;
  assign stop = i_stop && running;
  assign halt = i_exit || abort || stop;

  // data segment
  logic dat_open;
  logic dat_capture;
  logic dat_shift;
  logic dat_update;
  logic [COUNT_W-1:0] commit_count;

  // Only the power abort closes the segment here. The op pulses arrive late and never meet a data
  // commit, because the hub runs one commit at a time.
  assign dat_open = i_dat_sel && state_r == STATE_SCAN && !dat_busy_r && !abort;
  assign dat_capture = dat_open && i_capture;
  assign dat_shift = dat_open && i_shift;
  assign dat_update = dat_open && i_update;
  assign commit_count = fresh_r ? '0 : shift_count_r;

  // generator steps
  logic group_step;
  logic chain_step;

  assign group_step = tick_r == '0
      && (phase_r == PHASE_LOAD || (phase_r == PHASE_RESUME && misr_on_r));
  assign chain_step = group_step || (dat_shift && count_r == '0);

  // sequencing
  logic pulse;
  logic window_done;

  always_comb begin
    state_nxt     = state_r;
    phase_nxt     = phase_r;
    tick_nxt      = tick_r;
    count_nxt     = count_r;
    misr_on_nxt   = misr_on_r;
    test_mode_nxt = test_mode_r;
    scan_en_nxt   = scan_en_r;
    pulse         = 1'b0;
    window_done   = 1'b0;

    unique case (phase_r)
      PHASE_LOAD: begin
        if (tick_r != '0) tick_nxt = tick_r - 1'b1;
      end
      PHASE_DRAIN: begin
        if (tick_r != '0) begin
          tick_nxt = tick_r - 1'b1;
        end else if (state_r == STATE_BIST && patterns_done) begin
          phase_nxt   = PHASE_FINISH;
          scan_en_nxt = 1'b0;
        end else begin
          state_nxt   = STATE_WINDOW;
          phase_nxt   = PHASE_SETTLE;
          tick_nxt    = settle;
          misr_on_nxt = misr_on_r || state_r == STATE_BIST;
          scan_en_nxt = 1'b0;
        end
      end
      PHASE_FINISH: begin
        state_nxt = STATE_DONE;
        phase_nxt = PHASE_IDLE;
      end
      PHASE_SETTLE: begin
        if (tick_r != '0) begin
          tick_nxt = tick_r - 1'b1;
        end else begin
          phase_nxt = PHASE_PULSE;
          tick_nxt  = interval_m1;
          count_nxt = pulses_m1;
          pulse     = 1'b1;
        end
      end
      PHASE_PULSE: begin
        // the count reaches zero in the cycle of the last pulse
        if (count_r == '0) begin
          phase_nxt = settle == '0 ? PHASE_RESUME : PHASE_RECOVER;
          tick_nxt  = settle_m1;
        end else if (tick_r != '0) begin
          tick_nxt = tick_r - 1'b1;
        end else begin
          tick_nxt  = interval_m1;
          count_nxt = count_r - 1'b1;
          pulse     = 1'b1;
        end
      end
      PHASE_RECOVER: begin
        if (tick_r != '0) tick_nxt = tick_r - 1'b1;
        else phase_nxt = PHASE_RESUME;
      end
      // misr_on_r tells a logic BIST window from a compressed one
      PHASE_RESUME: begin
        window_done = 1'b1;
        state_nxt   = misr_on_r ? STATE_BIST : STATE_SCAN;
        phase_nxt   = misr_on_r ? PHASE_LOAD : PHASE_IDLE;
      end
      default: ;
    endcase

    // last window cycle r
    if (phase_nxt == PHASE_RESUME) begin
      tick_nxt    = '0;
      count_nxt   = misr_on_r ? group_shifts : warmup;
      scan_en_nxt = 1'b1;
    end

    // group shifts, every R cycles from r of the window before
    if (group_step) begin
      if (count_r == SPAN_W'(1)) begin
        phase_nxt = PHASE_DRAIN;
        tick_nxt  = DRAIN_TICKS;
      end else begin
        count_nxt = count_r - 1'b1;
        tick_nxt  = rate_m1;
      end
    end

    // data commit: warm-up count, then the window two cycles after the update
    if (dat_capture) count_nxt = warmup;
    if (dat_shift && count_r != '0) count_nxt = count_r - 1'b1;
    if (dat_update) begin
      phase_nxt = PHASE_DRAIN;
      tick_nxt  = '0;
    end

    if (i_start_bist) begin
      state_nxt     = STATE_BIST;
      phase_nxt     = PHASE_LOAD;
      tick_nxt      = '0;
      count_nxt     = group_shifts;
      misr_on_nxt   = 1'b0;
      test_mode_nxt = 1'b1;
      scan_en_nxt   = 1'b1;
    end else if (i_start_scan) begin
      state_nxt     = STATE_SCAN;
      phase_nxt     = PHASE_IDLE;
      count_nxt     = warmup;
      misr_on_nxt   = 1'b0;
      test_mode_nxt = 1'b1;
      scan_en_nxt   = 1'b1;
    end

    // exit ahead of a power abort ahead of stop
    if (halt) begin
      state_nxt     = i_exit ? STATE_IDLE : abort ? STATE_ABORTED : STATE_STOPPED;
      phase_nxt     = PHASE_IDLE;
      test_mode_nxt = stop && !i_exit && !abort;
      scan_en_nxt   = 1'b0;
    end
  end

  assign clk_en_nxt   = !halt && (step_r || pulse);
  assign dat_busy_nxt = !(state_nxt == STATE_SCAN && phase_nxt == PHASE_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= STATE_IDLE;
      phase_r     <= PHASE_IDLE;
      tick_r      <= '0;
      count_r     <= '0;
      misr_on_r   <= 1'b0;
      step_r      <= 1'b0;
      take_r      <= 1'b0;
      test_mode_r <= 1'b0;
      scan_en_r   <= 1'b0;
      clk_en_r    <= 1'b0;
      dat_busy_r  <= 1'b1;
    end else begin
      state_r     <= state_nxt;
      phase_r     <= phase_nxt;
      tick_r      <= tick_nxt;
      count_r     <= count_nxt;
      misr_on_r   <= misr_on_nxt;
      step_r      <= !halt && chain_step;
      // the take of a chain shift in the stop cycle is kept, because that shift reached the domain
      take_r      <= clk_en_r && scan_en_r && misr_on_r;
      test_mode_r <= test_mode_nxt;
      scan_en_r   <= scan_en_nxt;
      clk_en_r    <= clk_en_nxt;
      dat_busy_r  <= dat_busy_nxt;
    end
  end

  // pattern count, shift count and length check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pattern_count_r <= '0;
      shift_count_r   <= '0;
      fresh_r         <= 1'b0;
      length_error_r  <= 1'b0;
    end else begin
      if (i_start_bist || i_start_scan) pattern_count_r <= '0;
      else if (window_done) pattern_count_r <= pattern_count_r + 1'b1;

      if (i_start_scan || dat_capture) begin
        shift_count_r <= '0;
        fresh_r       <= 1'b0;
      end else if (dat_shift) begin
        // a commit without capture starts its count at its first shift
        shift_count_r <= commit_count + 1'b1;
        fresh_r       <= 1'b0;
      end else if (dat_update) begin
        fresh_r <= 1'b1;
      end

      if (i_start_bist || i_start_scan || i_exit) length_error_r <= 1'b0;
      else if (dat_update && commit_count != commit_bits) length_error_r <= 1'b1;
    end
  end

  assign o_state         = state_r;
  assign o_test_mode     = test_mode_r;
  assign o_scan_en       = scan_en_r;
  assign o_clk_en        = clk_en_r;
  assign o_dat_busy      = dat_busy_r;
  assign o_gen_enable    = test_mode_nxt;
  assign o_gen_load      = i_start_bist;
  assign o_gen_clear     = dat_capture;
  assign o_gen_step      = !halt && (group_step || dat_shift);
  assign o_gen_inject    = dat_shift && i_tdi;
  assign o_misr_clear    = i_start_bist;
  assign o_misr_take     = take_r;
  assign o_pattern_count = pattern_count_r;
  assign o_shift_count   = shift_count_r;
  assign o_length_error  = length_error_r;

`ifndef SYNTHESIS
  // window figures and ages, for the checks only
  localparam int unsigned AGE_W = 4;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic             capture_pulse;
  logic [AGE_W-1:0] settle_age;
  logic [AGE_W-1:0] interval_age;
  logic [AGE_W-1:0] pulse_count;
  logic [AGE_W-1:0] scan_age_r;
  logic [AGE_W-1:0] pulse_age_r;
  logic [AGE_W-1:0] window_pulses_r;
  logic             commit_open_r;
  logic             dat_shift_r;
  logic             dat_shift_2_r;
  logic             dat_update_r;

  assign capture_pulse = o_clk_en && !o_scan_en;
  assign settle_age = AGE_W'(i_cfg.settle) + AGE_W'(1);
  assign interval_age = AGE_W'(1) << i_cfg.interval_log;
  assign pulse_count = AGE_W'(i_cfg.pulses_m1) + AGE_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_age_r      <= AGE_MAX;
      pulse_age_r     <= AGE_MAX;
      window_pulses_r <= '0;
      commit_open_r   <= 1'b0;
      dat_shift_r     <= 1'b0;
      dat_shift_2_r   <= 1'b0;
      dat_update_r    <= 1'b0;
    end else begin
      if (scan_en_nxt != scan_en_r) scan_age_r <= '0;
      else if (scan_age_r != AGE_MAX) scan_age_r <= scan_age_r + 1'b1;

      if (capture_pulse) pulse_age_r <= AGE_W'(1);
      else if (pulse_age_r != AGE_MAX) pulse_age_r <= pulse_age_r + 1'b1;

      if (state_r != STATE_WINDOW) window_pulses_r <= '0;
      else if (capture_pulse) window_pulses_r <= window_pulses_r + 1'b1;

      if (dat_update) commit_open_r <= 1'b1;
      else if (!running || (state_r == STATE_WINDOW && o_scan_en)) commit_open_r <= 1'b0;

      dat_shift_r   <= dat_shift;
      dat_shift_2_r <= dat_shift_r;
      dat_update_r  <= dat_update;
    end
  end

  // inputs from the control register
  assume_start_awake :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_start_bist || i_start_scan |-> i_awake);

  assume_start_not_running :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_bist || i_start_scan |-> !running);

  assume_one_op :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_start_bist, i_start_scan, i_stop, i_exit}
  ));

  assume_op_apart_from_data :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_bist || i_start_scan || i_stop || i_exit |-> !i_dat_sel);

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assume_cfg_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && running |=> $stable(i_cfg));

  // scan enable settles around every capture pulse
  a_scan_stable_at_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clk_en |-> $stable(o_scan_en));

  a_settle_before_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_pulse |-> scan_age_r >= settle_age);

  a_settle_after_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_scan_en
  ) |-> pulse_age_r >= settle_age);

  // window of N pulses, I cycles apart, S + 1 cycles from each end
  a_pulse_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_pulse |-> state_r == STATE_WINDOW);

  a_first_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture_pulse && window_pulses_r == '0 |-> scan_age_r == settle_age);

  a_pulse_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture_pulse && window_pulses_r != '0 |-> pulse_age_r == interval_age);

  a_window_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_WINDOW && o_scan_en |-> window_pulses_r == pulse_count
        && pulse_age_r == settle_age);

  a_window_scan_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_WINDOW && o_scan_en |-> phase_r == PHASE_RESUME);

  // test mode
  a_quiet_outside_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_test_mode |-> !o_clk_en && !o_scan_en && !o_gen_step);

  a_test_mode_by_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_test_mode == (state_r inside {STATE_BIST, STATE_WINDOW, STATE_SCAN, STATE_DONE, STATE_STOPPED}));

  a_generator_follows_test_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_gen_enable |=> o_test_mode);

  a_clock_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clk_en |-> $past(running));

  // data segment busy
  a_busy_outside_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_dat_busy |-> state_r == STATE_SCAN);

  a_busy_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dat_update |=> o_dat_busy);

  a_busy_until_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_open_r |-> o_dat_busy);

  a_busy_in_scan_only_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_SCAN && o_dat_busy && $past(
      i_rst_n
  ) |-> dat_update_r);

  a_busy_falls_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_dat_busy
  ) |-> $past(
      i_start_scan
  ) || $past(
      state_r == STATE_WINDOW && o_scan_en
  ));

  a_scan_shift_follows_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_SCAN && o_clk_en |-> dat_shift_2_r && (!o_dat_busy || dat_update_r));

  a_no_misr_in_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_SCAN |-> !o_misr_take && !o_gen_load);

  a_inject_in_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_inject |-> dat_shift);

  // stop, exit and power
  a_power_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_awake |=> !o_test_mode && !o_scan_en && !o_clk_en);

  a_power_generator_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_awake |-> !o_gen_enable);

  a_halt_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    halt |=> !o_scan_en && !o_clk_en && !step_r && phase_r == PHASE_IDLE);

  a_no_step_at_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt |-> !o_gen_step);

  // states
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {STATE_IDLE, STATE_BIST, STATE_WINDOW, STATE_SCAN, STATE_DONE, STATE_STOPPED,
        STATE_ABORTED});

  a_phase_by_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STATE_BIST) == (phase_r inside {PHASE_LOAD, PHASE_DRAIN, PHASE_FINISH})
        || (state_r == STATE_SCAN && phase_r == PHASE_DRAIN));

  a_phase_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STATE_WINDOW) == (phase_r inside {PHASE_SETTLE, PHASE_PULSE, PHASE_RECOVER,
        PHASE_RESUME}));

  a_phase_at_rest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !running |-> phase_r == PHASE_IDLE && !step_r);
`endif

endmodule
