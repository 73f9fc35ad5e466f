module fv_lbist_sva
  import sbr_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_pwr_good,
    input logic                    i_wake_req,
    input logic                    i_ctl_sel,
    input logic                    i_dat_sel,
    input logic                    i_seg_shift,
    input logic                    i_seg_update,
    input logic                    o_dat_busy,
    input logic                    o_test_mode,
    input logic                    o_scan_en,
    input logic                    o_clk_en,
    input logic   [NUM_CHAINS-1:0] o_chain_si,
    input state_e                  i_state,
    input logic   [     CTL_W-1:0] i_ctl_reg,
    input cfg_t                    i_cfg,
    input logic   [NUM_CHAINS-1:0] i_mask,
    input logic   [     GEN_W-1:0] i_gen
);

  localparam int unsigned AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int unsigned NUM_FIELDS = 10;
  localparam int unsigned LO_CHAINS = (NUM_CHAINS < 32) ? NUM_CHAINS : 32;
  localparam int unsigned HI_CHAINS = NUM_CHAINS - LO_CHAINS;
  localparam logic [63:0] ALL_CHAINS = (NUM_CHAINS == 64) ? '1 : (64'd1 << NUM_CHAINS) - 64'd1;
  localparam logic [NUM_FIELDS-1:0][CTL_VALUE_W-1:0] FIELDS_RESET = {
    32'd0, 32'd0, 32'd32, 32'd1, 32'd1, 32'd1, 32'd2, 32'd32, 32'd1, 32'd1
  };

  // checked from the first reset edge on
  logic primed_r = 1'b0;
  logic reset_q = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) primed_r <= 1'b1;
    reset_q <= !i_rst_n;
  end

  // field values as read back
  typedef logic [NUM_FIELDS-1:0][CTL_VALUE_W-1:0] fields_t;

  function automatic fields_t read_back(cfg_t cfg, logic [NUM_CHAINS-1:0] mask);
    logic [63:0] mask_wide = '0;
    mask_wide[NUM_CHAINS-1:0] = mask;
    read_back[FIELD_SEED] = cfg.seed;
    read_back[FIELD_PATTERNS] = CTL_VALUE_W'(cfg.patterns);
    read_back[FIELD_LENGTH] = CTL_VALUE_W'(cfg.length);
    read_back[FIELD_PULSES] = CTL_VALUE_W'(cfg.pulses_m1) + 1;
    read_back[FIELD_INTERVAL] = CTL_VALUE_W'(1) << cfg.interval_log;
    read_back[FIELD_SETTLE] = CTL_VALUE_W'(cfg.settle);
    read_back[FIELD_RATE] = CTL_VALUE_W'(1) << cfg.rate_log;
    read_back[FIELD_WARMUP] = CTL_VALUE_W'(cfg.warmup);
    read_back[FIELD_MASK_LO] = mask_wide[31:0];
    read_back[FIELD_MASK_HI] = mask_wide[63:32];
  endfunction

  cfg_t                     cfg_q;
  logic    [NUM_CHAINS-1:0] mask_q;
  fields_t                  fields;
  fields_t                  fields_q;

  assign fields   = read_back(i_cfg, i_mask);
  assign fields_q = read_back(cfg_q, mask_q);

  // domain awake through two synchronizer stages
  logic [1:0] pwr_sync_r;
  logic [1:0] wake_sync_r;
  logic       awake;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwr_sync_r  <= '0;
      wake_sync_r <= '0;
    end else begin
      pwr_sync_r  <= {pwr_sync_r[0], i_pwr_good};
      wake_sync_r <= {wake_sync_r[0], i_wake_req};
    end
  end

  assign awake = pwr_sync_r[1] && wake_sync_r[1];

  // control op of an update
  logic                   ctl_update;
  logic [   CTL_OP_W-1:0] op;
  logic [CTL_FIELD_W-1:0] field;
  logic [CTL_VALUE_W-1:0] value;
  logic [           63:0] value_wide;
  logic                   running;
  logic                   legal;
  logic                   write_ok;
  logic                   exit_op;

  assign ctl_update = i_ctl_sel && i_seg_update;
  assign op = i_ctl_reg[CTL_OP_LSB+:CTL_OP_W];
  assign field = i_ctl_reg[CTL_FIELD_LSB+:CTL_FIELD_W];
  assign value = i_ctl_reg[CTL_VALUE_W-1:0];
  assign running = i_state inside {STATE_BIST, STATE_WINDOW, STATE_SCAN};
  assign exit_op = ctl_update && op == 3'd5;

  always_comb begin
    value_wide = '0;
    case (field)
      4'd0: legal = value != 0;
      4'd1: legal = value >= 1 && value <= 65535;
      4'd2: legal = value >= 1 && value <= 4096;
      4'd3: legal = value >= 1 && value <= 4;
      4'd4, 4'd6: legal = value inside {32'd1, 32'd2, 32'd4, 32'd8};
      4'd5: legal = value <= 7;
      4'd7: legal = value <= 255;
      4'd8: begin
        value_wide[31:0] = value;
        legal = (value_wide & ~ALL_CHAINS) == '0;
      end
      4'd9: begin
        value_wide[63:32] = value;
        legal = HI_CHAINS != 0 && (value_wide & ~ALL_CHAINS) == '0;
      end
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
    cfg_q       <= i_cfg;
    mask_q      <= i_mask;
    write_ok_q  <= write_ok;
    field_q     <= field;
    value_q     <= value;
    exit_q      <= exit_op;
    test_mode_q <= o_test_mode;
    gen_q       <= i_gen;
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

  logic dat_open;

  assign dat_open = i_dat_sel && !o_dat_busy && i_state == STATE_SCAN && awake;
  assign dat_shift_taken = dat_open && i_seg_shift;
  assign dat_update_taken = dat_open && i_seg_update;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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

  assign settle = AGE_W'(i_cfg.settle);
  assign pulses = AGE_W'(i_cfg.pulses_m1) + 1'b1;
  assign interval = AGE_W'(1) << i_cfg.interval_log;
  assign window_last = 2 * settle + (pulses - 1'b1) * interval + AGE_W'(2);

  // scan enable and capture pulse ages
  logic             pulse;
  logic             scan_q;
  logic             scan_changed;
  logic [AGE_W-1:0] scan_age_r;
  logic [AGE_W-1:0] pulse_age_r;
  logic             halted_r;

  assign pulse = o_clk_en && !o_scan_en;
  assign scan_changed = o_scan_en != scan_q;

  always_ff @(posedge i_clk) begin
    scan_q <= o_scan_en;
    if (!i_rst_n) begin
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

  assign window_age = (in_window_q && i_state == STATE_WINDOW) ? window_age_r + 1'b1 : '0;
  assign window_pulses = ((in_window_q && i_state == STATE_WINDOW) ? window_pulses_r : '0)
      + AGE_W'(pulse);
  assign pulse_offset = window_age - settle - 1'b1;
  assign pulse_due = window_age > settle
      && (pulse_offset & (interval - 1'b1)) == '0
      && (pulse_offset >> i_cfg.interval_log) < pulses;

  always_ff @(posedge i_clk) begin
    in_window_q     <= i_rst_n && i_state == STATE_WINDOW;
    window_age_r    <= window_age;
    window_pulses_r <= window_pulses;
  end

  // data commit window, from u + 1 up to r
  logic             commit_open_r;
  logic [AGE_W-1:0] commit_age_r;
  logic [AGE_W-1:0] commit_age;
  logic             commit_open;

  assign commit_age  = commit_age_r + 1'b1;
  assign commit_open = commit_open_r && running && commit_age <= window_last + AGE_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
    power_low_r <= {power_low_r[1:0], !(i_pwr_good && i_wake_req)};
  end

  logic chain_shift;
  assign chain_shift = o_clk_en && o_scan_en;

  // reset
  a_busy_reset :
  assert property (@(posedge i_clk) !reset_q || o_dat_busy);

  a_cfg_reset :
  assert property (@(posedge i_clk) !reset_q || fields == FIELDS_RESET);

  // scan enable around the clock
  a_scan_stable_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed_r || !o_clk_en || !scan_changed);

  a_settle_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !pulse || scan_age_r > settle);

  a_settle_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !scan_changed || halted_r || pulse_age_r > settle);

  // capture windows
  a_pulse_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !pulse || i_state == STATE_WINDOW);

  a_window_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || i_state != STATE_WINDOW || o_clk_en == pulse_due);

  a_window_scan_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || i_state != STATE_WINDOW || o_scan_en == (window_age == window_last));

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || i_state != STATE_WINDOW || window_age <= window_last);

  a_window_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !(i_state == STATE_WINDOW && o_scan_en) || window_pulses == pulses);

  a_window_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !(in_window_q && i_state != STATE_WINDOW)
      || scan_q && i_state inside {STATE_BIST, STATE_SCAN}
      || i_state inside {STATE_STOPPED, STATE_IDLE, STATE_ABORTED});

  // test mode
  a_quiet_outside_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || o_test_mode || !o_clk_en && !o_scan_en && o_chain_si == '0);

  // data segment busy
  a_busy_outside_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || i_state == STATE_SCAN || o_dat_busy);

  a_busy_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed_r || !commit_open || o_dat_busy);

  a_busy_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || i_state != STATE_SCAN || o_dat_busy == commit_open);

  a_commit_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !(commit_open && commit_age == AGE_W'(2)) || i_state == STATE_WINDOW);

  a_shift_trailing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !(chain_shift && o_dat_busy && i_state != STATE_BIST)
      || dat_update_q && dat_shift_q2);

  a_scan_shift_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !primed_r || !(chain_shift && i_state == STATE_SCAN) || dat_shift_q2);

  // configuration
  a_cfg_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed_r || reset_q || cfg_kept);

  a_cfg_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed_r || reset_q || cfg_written);

  // power abort: low from edge k + 2
  a_power_quiet :
  assert property (@(posedge i_clk)
    !primed_r || !power_low_r[2] || !o_test_mode && !o_scan_en && !o_clk_en && o_chain_si == '0);

  a_power_aborted :
  assert property (@(posedge i_clk)
    !primed_r || !(power_low_r[2] && test_mode_q && !exit_q && !reset_q)
      || i_state == STATE_ABORTED);

  a_power_no_step :
  assert property (@(posedge i_clk) !primed_r || !(power_low_r[2] && !reset_q) || i_gen == gen_q);

  c_abort_in_test :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    primed_r && power_low_r[2] && test_mode_q && i_state == STATE_ABORTED);

  c_trailing_shift :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    primed_r && chain_shift && o_dat_busy && i_state == STATE_SCAN);

endmodule
