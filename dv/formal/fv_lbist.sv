module fv_lbist
  import sbr_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 2
) (
    input logic                  i_clk,
    input logic                  rst_n,
    input logic                  pwr_good,
    input logic                  wake_req,
    input logic                  hub_go,
    input logic                  hub_data,
    input logic                  hub_capture,
    input logic                  hub_last,
    input logic                  hub_cut,
    input logic                  hub_tdi,
    input logic [NUM_CHAINS-1:0] chain_so
);

  localparam int unsigned AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int unsigned NUM_FIELDS = 10;

  // hub segment driver
  typedef enum logic [2:0] {
    HUB_IDLE,
    HUB_SELECT,
    HUB_CAPTURE,
    HUB_SHIFT,
    HUB_UPDATE
  } hub_phase_e;

  hub_phase_e                  hub_phase_r;
  logic                        hub_data_r;
  logic                        hub_capture_r;

  logic                        ctl_sel;
  logic                        dat_sel;
  logic                        seg_capture;
  logic                        seg_shift;
  logic                        seg_update;
  logic                        seg_tdi;

  logic                        ctl_tdo;
  logic                        dat_tdo;
  logic                        dat_busy;
  logic                        test_mode;
  logic                        scan_en;
  logic                        clk_en;
  logic       [NUM_CHAINS-1:0] chain_si;

  assign ctl_sel     = hub_phase_r != HUB_IDLE && !hub_data_r;
  assign dat_sel     = hub_phase_r != HUB_IDLE && hub_data_r;
  assign seg_capture = hub_phase_r == HUB_CAPTURE;
  assign seg_shift   = hub_phase_r == HUB_SHIFT;
  assign seg_update  = hub_phase_r == HUB_UPDATE;
  assign seg_tdi     = seg_shift && hub_tdi;

  sbr_lbist #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_lbist (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_pwr_good   (pwr_good),
      .i_wake_req   (wake_req),
      .i_ctl_sel    (ctl_sel),
      .i_dat_sel    (dat_sel),
      .i_seg_capture(seg_capture),
      .i_seg_shift  (seg_shift),
      .i_seg_update (seg_update),
      .i_seg_tdi    (seg_tdi),
      .o_ctl_tdo    (ctl_tdo),
      .o_dat_tdo    (dat_tdo),
      .o_dat_busy   (dat_busy),
      .o_test_mode  (test_mode),
      .o_scan_en    (scan_en),
      .o_clk_en     (clk_en),
      .o_chain_si   (chain_si),
      .i_chain_so   (chain_so)
  );

  // one commit at a time; a data commit is decided only on a low busy bit
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hub_phase_r   <= HUB_IDLE;
      hub_data_r    <= 1'b0;
      hub_capture_r <= 1'b0;
    end else if (hub_cut) begin
      hub_phase_r <= HUB_IDLE;
    end else begin
      unique case (hub_phase_r)
        HUB_IDLE: begin
          if (hub_go && !(hub_data && dat_busy)) begin
            hub_phase_r   <= HUB_SELECT;
            hub_data_r    <= hub_data;
            hub_capture_r <= hub_capture;
          end
        end
        HUB_SELECT: hub_phase_r <= hub_capture_r ? HUB_CAPTURE : HUB_SHIFT;
        HUB_CAPTURE: hub_phase_r <= HUB_SHIFT;
        HUB_SHIFT: if (hub_last) hub_phase_r <= HUB_UPDATE;
        default: hub_phase_r <= HUB_IDLE;
      endcase
    end
  end

  // architectural registers of the specification: control register, state, fields, generator
  logic   [     CTL_W-1:0] ctl_reg;
  state_e                  state;
  cfg_t                    cfg;
  logic   [NUM_CHAINS-1:0] mask;
  logic   [     GEN_W-1:0] gen;

  assign ctl_reg = u_lbist.u_ctrl.shift_r;
  assign state   = u_lbist.u_seq.state_r;
  assign cfg     = u_lbist.cfg;
  assign mask    = u_lbist.mask;
  assign gen     = u_lbist.u_gen.gen_r;

  logic first_r = 1'b1;
  logic reset_q = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    reset_q <= !rst_n;
  end

  always_comb begin
    if (first_r) assume (!rst_n);
  end

  // field values as read back
  typedef logic [NUM_FIELDS-1:0][CTL_VALUE_W-1:0] fields_t;

  function automatic fields_t read_back(cfg_t cfg, logic [NUM_CHAINS-1:0] mask);
    read_back[FIELD_SEED] = cfg.seed;
    read_back[FIELD_PATTERNS] = CTL_VALUE_W'(cfg.patterns);
    read_back[FIELD_LENGTH] = CTL_VALUE_W'(cfg.length);
    read_back[FIELD_PULSES] = CTL_VALUE_W'(cfg.pulses_m1) + 1;
    read_back[FIELD_INTERVAL] = CTL_VALUE_W'(1) << cfg.interval_log;
    read_back[FIELD_SETTLE] = CTL_VALUE_W'(cfg.settle);
    read_back[FIELD_RATE] = CTL_VALUE_W'(1) << cfg.rate_log;
    read_back[FIELD_WARMUP] = CTL_VALUE_W'(cfg.warmup);
    read_back[FIELD_MASK_LO] = CTL_VALUE_W'(mask);
    read_back[FIELD_MASK_HI] = '0;
  endfunction

  cfg_t                     cfg_q;
  logic    [NUM_CHAINS-1:0] mask_q;
  fields_t                  fields;
  fields_t                  fields_q;

  assign fields   = read_back(cfg, mask);
  assign fields_q = read_back(cfg_q, mask_q);

  localparam logic [NUM_FIELDS-1:0][CTL_VALUE_W-1:0] FIELDS_RESET = {
    32'd0, 32'd0, 32'd32, 32'd1, 32'd1, 32'd1, 32'd2, 32'd32, 32'd1, 32'd1
  };

  // domain awake through two synchronizer stages
  logic [1:0] pwr_sync_r;
  logic [1:0] wake_sync_r;
  logic       awake;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pwr_sync_r  <= '0;
      wake_sync_r <= '0;
    end else begin
      pwr_sync_r  <= {pwr_sync_r[0], pwr_good};
      wake_sync_r <= {wake_sync_r[0], wake_req};
    end
  end

  assign awake = pwr_sync_r[1] && wake_sync_r[1];

  // control op of an update
  logic                   ctl_update;
  logic [   CTL_OP_W-1:0] op;
  logic [CTL_FIELD_W-1:0] field;
  logic [CTL_VALUE_W-1:0] value;
  logic                   running;
  logic                   legal;
  logic                   write_ok;
  logic                   exit_op;

  assign ctl_update = ctl_sel && seg_update;
  assign op = ctl_reg[CTL_OP_LSB+:CTL_OP_W];
  assign field = ctl_reg[CTL_FIELD_LSB+:CTL_FIELD_W];
  assign value = ctl_reg[CTL_VALUE_W-1:0];
  assign running = state inside {STATE_BIST, STATE_WINDOW, STATE_SCAN};
  assign exit_op = ctl_update && op == 3'd5;

  always_comb begin
    unique case (field)
      4'd0: legal = value != 0;
      4'd1: legal = value >= 1 && value <= 65535;
      4'd2: legal = value >= 1 && value <= 4096;
      4'd3: legal = value >= 1 && value <= 4;
      4'd4, 4'd6: legal = value inside {32'd1, 32'd2, 32'd4, 32'd8};
      4'd5: legal = value <= 7;
      4'd7: legal = value <= 255;
      4'd8: legal = value < (32'd1 << NUM_CHAINS);
      default: legal = 1'b0;
    endcase
  end

  assign write_ok = ctl_update && op == 3'd1 && !running && awake && legal;

  logic                   write_ok_q;
  logic [CTL_FIELD_W-1:0] field_q;
  logic [CTL_VALUE_W-1:0] value_q;
  logic                   exit_q;
  logic                   test_mode_q;
  logic [      GEN_W-1:0] gen_q;

  always_ff @(posedge i_clk) begin
    cfg_q       <= cfg;
    mask_q      <= mask;
    write_ok_q  <= write_ok;
    field_q     <= field;
    value_q     <= value;
    exit_q      <= exit_op;
    test_mode_q <= test_mode;
    gen_q       <= gen;
  end

  logic cfg_kept;
  logic cfg_written;

  always_comb begin
    cfg_kept = 1'b1;
    cfg_written = 1'b1;
    for (int f = 0; f < int'(NUM_FIELDS); f++) begin
      if (!(write_ok_q && field_q == CTL_FIELD_W'(f)) && fields[f] != fields_q[f]) cfg_kept = 1'b0;
    end
    if (write_ok_q && field_q < CTL_FIELD_W'(NUM_FIELDS) && fields[field_q] != value_q)
      cfg_written = 1'b0;
  end

  // data segment as the specification takes it
  logic dat_shift_taken;
  logic dat_update_taken;
  logic dat_shift_q1;
  logic dat_shift_q2;
  logic dat_update_q;

  assign dat_shift_taken  = dat_sel && seg_shift && !dat_busy && state == STATE_SCAN && awake;
  assign dat_update_taken = dat_sel && seg_update && !dat_busy && state == STATE_SCAN && awake;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      dat_shift_q1 <= 1'b0;
      dat_shift_q2 <= 1'b0;
      dat_update_q <= 1'b0;
    end else begin
      dat_shift_q1 <= dat_shift_taken;
      dat_shift_q2 <= dat_shift_q1;
      dat_update_q <= dat_update_taken;
    end
  end

  // window figures of the configuration
  logic [AGE_W-1:0] settle;
  logic [AGE_W-1:0] pulses;
  logic [AGE_W-1:0] interval;
  logic [AGE_W-1:0] window_last;

  assign settle = AGE_W'(cfg.settle);
  assign pulses = AGE_W'(cfg.pulses_m1) + 1'b1;
  assign interval = AGE_W'(1) << cfg.interval_log;
  assign window_last = 2 * settle + (pulses - 1'b1) * interval + AGE_W'(2);

  // scan enable and capture pulse ages
  logic             pulse;
  logic             scan_q;
  logic             scan_changed;
  logic [AGE_W-1:0] scan_age_r;
  logic [AGE_W-1:0] pulse_age_r;
  logic             halted_r;

  assign pulse = clk_en && !scan_en;
  assign scan_changed = scan_en != scan_q;

  always_ff @(posedge i_clk) begin
    scan_q <= scan_en;
    if (!rst_n) begin
      scan_age_r  <= AGE_MAX;
      pulse_age_r <= AGE_MAX;
      halted_r    <= 1'b1;
    end else begin
      if (pulse) halted_r <= 1'b0;
      else if (!running) halted_r <= 1'b1;
      if (scan_changed) scan_age_r <= AGE_W'(1);
      else if (scan_age_r != AGE_MAX) scan_age_r <= scan_age_r + 1'b1;
      if (pulse) pulse_age_r <= AGE_W'(1);
      else if (pulse_age_r != AGE_MAX) pulse_age_r <= pulse_age_r + 1'b1;
    end
  end

  // capture window, counted from its first cycle a
  logic             in_window_q;
  logic [AGE_W-1:0] window_age;
  logic [AGE_W-1:0] window_age_r;
  logic [AGE_W-1:0] window_pulses;
  logic [AGE_W-1:0] window_pulses_r;
  logic [AGE_W-1:0] pulse_offset;
  logic             pulse_due;

  assign window_age = (in_window_q && state == STATE_WINDOW) ? window_age_r + 1'b1 : '0;
  assign window_pulses = ((in_window_q && state == STATE_WINDOW) ? window_pulses_r : '0)
      + AGE_W'(pulse);
  assign pulse_offset = window_age - settle - 1'b1;
  assign pulse_due = window_age > settle
      && (pulse_offset & (interval - 1'b1)) == '0
      && (pulse_offset >> cfg.interval_log) < pulses;

  always_ff @(posedge i_clk) begin
    in_window_q     <= rst_n && state == STATE_WINDOW;
    window_age_r    <= window_age;
    window_pulses_r <= window_pulses;
  end

  // in a logic bist run since its start
  logic bist_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || !running) bist_r <= 1'b0;
    else if (state == STATE_BIST) bist_r <= 1'b1;
  end

  // data commit window, from u + 1 up to r
  logic             commit_open_r;
  logic [AGE_W-1:0] commit_age_r;
  logic [AGE_W-1:0] commit_age;
  logic             commit_open;

  assign commit_age  = commit_age_r + 1'b1;
  assign commit_open = commit_open_r && running && commit_age <= window_last + AGE_W'(2);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      commit_open_r <= 1'b0;
      commit_age_r  <= '0;
    end else if (dat_update_taken) begin
      commit_open_r <= 1'b1;
      commit_age_r  <= '0;
    end else begin
      commit_open_r <= commit_open;
      commit_age_r  <= commit_age;
    end
  end

  // power input falls, three edges back
  logic [2:0] power_low_r = '0;

  always_ff @(posedge i_clk) begin
    power_low_r <= {power_low_r[1:0], !(pwr_good && wake_req)};
  end

  logic chain_shift;
  assign chain_shift = clk_en && scan_en;

`ifdef FV_CLOCK
  always_comb begin
    if (rst_n && !first_r) begin
      // scan enable around the clock
      a_scan_stable_clock : assert (!clk_en || !scan_changed);
      a_settle_before : assert (!pulse || scan_age_r > settle);
      a_settle_after : assert (!scan_changed || halted_r || pulse_age_r > settle);

      // capture pulses and the end of a window
      a_pulse_in_window : assert (!pulse || state == STATE_WINDOW);
      a_window_exit :
      assert (!(in_window_q && state != STATE_WINDOW)
          || scan_q && state inside {STATE_BIST, STATE_SCAN}
          || state inside {STATE_STOPPED, STATE_IDLE, STATE_ABORTED});

      // test mode
      a_quiet_outside_test : assert (test_mode || !clk_en && !scan_en && chain_si == '0);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_settle_end : cover (scan_changed && scan_en && pulse_age_r == settle + 1'b1 && settle == 0);
      c_stop_window : cover (in_window_q && state == STATE_STOPPED && pulse_age_r == 1);
    end
  end
`endif

`ifdef FV_WINDOW
  always_comb begin
    if (rst_n && !first_r) begin
      // capture window schedule
      a_window_clock : assert (state != STATE_WINDOW || clk_en == pulse_due);
      a_window_scan_en : assert (state != STATE_WINDOW || scan_en == (window_age == window_last));
      a_window_length : assert (state != STATE_WINDOW || window_age <= window_last);
      a_window_pulses : assert (!(state == STATE_WINDOW && scan_en) || window_pulses == pulses);

      // data segment busy up to the end of the window
      a_busy_commit : assert (!commit_open || dat_busy);
      a_busy_scan : assert (state != STATE_SCAN || dat_busy == commit_open);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_window_end : cover (state == STATE_WINDOW && scan_en && window_pulses == 2);
      c_window_no_settle : cover (state == STATE_WINDOW && scan_en && settle == 0);
      c_bist_window : cover (state == STATE_WINDOW && scan_en && bist_r);
      c_scan_window : cover (commit_open && state == STATE_WINDOW && scan_en);
    end
  end
`endif

`ifdef FV_HELPERS
  // The helpers tie the sequencer's phase, cycle count and pulse count to the window age, so
  // that induction closes. They name internal registers and phase codes of the sequencer.
  seq_phase_e              phase;
  logic       [TICK_W-1:0] tick;
  logic       [SPAN_W-1:0] count;
  logic       [ AGE_W-1:0] recover_first;
  logic       [ AGE_W-1:0] pulse_index;
  logic       [ AGE_W-1:0] pulses_so_far;

  assign phase = u_lbist.u_seq.phase_r;
  assign tick = u_lbist.u_seq.tick_r;
  assign count = u_lbist.u_seq.count_r;
  assign recover_first = settle + (pulses - 1'b1) * interval + AGE_W'(2);
  assign pulse_index = pulse_offset >> cfg.interval_log;
  assign pulses_so_far = (window_age <= settle) ? '0
      : (pulse_index + 1'b1 < pulses) ? pulse_index + 1'b1 : pulses;

  always_comb begin
    if (rst_n && !first_r) begin
      h_phase :
      assert ((state == STATE_WINDOW)
          == (phase inside {PHASE_SETTLE, PHASE_PULSE, PHASE_RECOVER, PHASE_RESUME}));
      h_first : assert (!(state == STATE_WINDOW && window_age == '0) || phase == PHASE_SETTLE);
      h_settle :
      assert (phase != PHASE_SETTLE || window_age <= settle && AGE_W'(tick) == settle - window_age);
      h_pulse :
      assert (phase != PHASE_PULSE || window_age > settle && window_age < recover_first
          && AGE_W'(tick) == (interval - 1'b1) - (pulse_offset & (interval - 1'b1))
          && count == SPAN_W'((pulses - 1'b1) - pulse_index));
      h_recover :
      assert (phase != PHASE_RECOVER || window_age >= recover_first && window_age < window_last
          && AGE_W'(tick) == window_last - 1'b1 - window_age && tick < TICK_W'(7));
      h_resume : assert (phase != PHASE_RESUME || window_age == window_last);
      h_no_step : assert (state != STATE_WINDOW || !u_lbist.u_seq.step_r);
      h_scan_en : assert (state != STATE_WINDOW || scan_en == (phase == PHASE_RESUME));
      h_window_pulses : assert (state != STATE_WINDOW || window_pulses == pulses_so_far);
      h_drain_step : assert (!(phase == PHASE_DRAIN && tick == '0) || !u_lbist.u_seq.step_r);
      h_drain_scan : assert (!(phase == PHASE_DRAIN && state == STATE_SCAN) || tick == '0);
      h_sync :
      assert (pwr_sync_r == {u_lbist.u_pwr_good_sync.sync_r, u_lbist.u_pwr_good_sync.meta_r}
          && wake_sync_r == {u_lbist.u_wake_req_sync.sync_r, u_lbist.u_wake_req_sync.meta_r});
      h_test_mode :
      assert (test_mode
          == (state inside {STATE_BIST, STATE_WINDOW, STATE_SCAN, STATE_DONE, STATE_STOPPED}));
      h_rest : assert (running || phase == PHASE_IDLE && !u_lbist.u_seq.step_r);
      h_bist_phase :
      assert (state != STATE_BIST || phase inside {PHASE_LOAD, PHASE_DRAIN, PHASE_FINISH});
      h_scan_phase : assert (state != STATE_SCAN || phase inside {PHASE_IDLE, PHASE_DRAIN});
      h_scan_misr : assert (state != STATE_SCAN || !u_lbist.u_seq.misr_on_r);
      h_busy_reg : assert (dat_busy == !(state == STATE_SCAN && phase == PHASE_IDLE));
      h_commit_drain :
      assert (!(state == STATE_SCAN && phase == PHASE_DRAIN)
          || commit_open && commit_age == AGE_W'(1));
      h_commit_idle : assert (!(state == STATE_SCAN && phase == PHASE_IDLE) || !commit_open);
      h_commit_window :
      assert (!(state == STATE_WINDOW && !u_lbist.u_seq.misr_on_r)
          || commit_open && commit_age == window_age + AGE_W'(2));
      h_bist_window : assert (!(state == STATE_WINDOW && u_lbist.u_seq.misr_on_r) || !commit_open);
      h_commit_run : assert (!commit_open || state != STATE_BIST);
    end
  end
`endif

`ifdef FV_BUSY
  always_comb begin
    if (!first_r) begin
      a_busy_reset : assert (!reset_q || dat_busy);
    end
    if (rst_n && !first_r) begin
      a_busy_outside_scan : assert (state == STATE_SCAN || dat_busy);
      a_commit_window : assert (!(commit_open && commit_age == AGE_W'(2)) || state == STATE_WINDOW);
      a_shift_trailing :
      assert (!(chain_shift && dat_busy && state != STATE_BIST) || dat_update_q && dat_shift_q2);
      a_scan_shift_data : assert (!(chain_shift && state == STATE_SCAN) || dat_shift_q2);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_trailing_shift : cover (chain_shift && dat_busy && state == STATE_SCAN);
      c_scan_shift : cover (chain_shift && !dat_busy && state == STATE_SCAN);
    end
  end
`endif

`ifdef FV_POWER
  always_comb begin
    if (!first_r) begin
      a_power_quiet :
      assert (!power_low_r[2] || !test_mode && !scan_en && !clk_en && chain_si == '0);
      a_power_aborted :
      assert (!(power_low_r[2] && test_mode_q && !exit_q && !reset_q) || state == STATE_ABORTED);
      a_power_no_step : assert (!(power_low_r[2] && !reset_q) || gen == gen_q);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_abort_tight : cover (power_low_r[1] && test_mode && clk_en);
      c_abort_window :
      cover (power_low_r[2] && test_mode_q && state == STATE_ABORTED && in_window_q);
    end
  end
`endif

`ifdef FV_CFG
  always_comb begin
    if (!first_r) begin
      a_cfg_reset : assert (!reset_q || fields == FIELDS_RESET);
    end
    if (rst_n && !first_r) begin
      a_cfg_kept : assert (reset_q || cfg_kept);
      a_cfg_written : assert (reset_q || cfg_written);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_write_taken : cover (!reset_q && write_ok_q && fields != fields_q);
      c_start_kept : cover (ctl_update && op == 3'd2 && !running && awake);
      c_write_busy : cover (ctl_update && op == 3'd1 && running && awake && legal);
    end
  end
`endif

endmodule
