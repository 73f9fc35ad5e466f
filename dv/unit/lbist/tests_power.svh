// shapes of the two power inputs, the first input falling in cycle a - 2
localparam int unsigned SHAPE_APART = 0;
localparam int unsigned SHAPE_BOUNCE = 1;
localparam int unsigned SHAPE_SINGLE = 2;

// where cycle a of the abort falls
localparam int unsigned PLACE_STEP = 0;
localparam int unsigned PLACE_SHIFT = 1;
localparam int unsigned PLACE_WINDOW = 2;
localparam int unsigned PLACE_SCAN_SHIFT = 3;
localparam int unsigned PLACE_SCAN_WINDOW = 4;
localparam int unsigned PLACE_IDLE = 5;

string shape_names[3] = '{"apart", "bounce", "single-cycle fall"};
string place_names[6] = '{
    "run, generator step requested",
    "run, chain shift",
    "run, capture pulse",
    "compressed scan, data shift",
    "compressed scan, capture pulse",
    "idle and awake"
};

// levels {i_pwr_good, i_wake_req} cycle by cycle. Apart: the second input follows the first one
// cycle later. Bounce: the first rises again as the second falls, then falls once more. Single:
// the first is low for one cycle.
function automatic void power_shape(int unsigned shape, bit wake_first, output bit [1:0] levels[$]);
  bit [1:0] first_low = wake_first ? 2'b10 : 2'b01;
  case (shape)
    SHAPE_APART: levels = '{first_low, 2'b00};
    SHAPE_BOUNCE: levels = '{first_low, ~first_low, 2'b00};
    default: levels = '{first_low, 2'b11};
  endcase
endfunction

// the model hears of each change of the domain's awake ahead, for a data commit planned across it
function automatic void power_tell_all(bit [1:0] levels[$], longint from);
  bit awake = awake_in;
  foreach (levels[i]) begin
    if ((&levels[i]) != awake) begin
      awake = &levels[i];
      void'(model.power_input(awake, from + i));
    end
  end
endfunction

// awake_in is a continuous assignment, so each change waits a step for it before the next
// set_power reads it
task automatic power_drive(bit [1:0] levels[$], longint from, bit told);
  foreach (levels[i]) begin
    if (told) power_told = from + i;
    set_power(levels[i][1], levels[i][0], 1'b0, from + i);
    #1;
  end
endtask

// cycle a as planned, then every output toward the domain low for four cycles
task automatic abort_pins(longint a);
  cycle_t planned;
  wait_until(a);
  after_monitor();
  planned = expect_at(a);
  if (test_mode !== planned.test_mode || scan_en !== planned.scan_en || clk_en !== planned.clk_en)
    error($sformatf(
          "cycle a of the falls: test %b scan %b clk %b, expected %b %b %b",
          test_mode,
          scan_en,
          clk_en,
          planned.test_mode,
          planned.scan_en,
          planned.clk_en
          ));
  for (int unsigned k = 1; k <= 4; k++) begin
    step();
    after_monitor();
    if (test_mode !== 1'b0 || scan_en !== 1'b0 || clk_en !== 1'b0 || chain_si !== '0)
      error($sformatf(
            "cycle a + %0d of the falls: test %b scan %b clk %b si %h",
            k,
            test_mode,
            scan_en,
            clk_en,
            chain_si
            ));
  end
endtask

task automatic power_apart_case(int unsigned place, int unsigned shape, bit wake_first);
  bit [1:0] levels[$];
  int unsigned bits = ctl.warmup() + ctl.length() + DEPTH;
  int ticket = -1;
  bit told = 1'b0;
  bit held;
  longint update;
  longint a;

  power_shape(shape, wake_first, levels);
  exit_and_wake();
  case (place)
    PLACE_STEP: begin
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
      a = run_shifts[30] - 2;
    end
    PLACE_SHIFT: begin
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
      a = run_shifts[31];
    end
    PLACE_WINDOW: begin
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
      a = run_windows[1] + 1 + ctl.field_value[LBM_FIELD_SETTLE];
    end
    PLACE_SCAN_SHIFT, PLACE_SCAN_WINDOW: begin
      ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
      scan_pattern(bits);
      update = cycle + 30 + bits + 2;
      if (place == PLACE_SCAN_SHIFT) a = update - 12;
      else a = update + 3 + ctl.field_value[LBM_FIELD_SETTLE];
      power_tell_all(levels, a - 2);
      told   = 1'b1;
      ticket = commit_push(1'b1, 1'b1, bits, '0, update - bits - 2);
    end
    default: a = cycle + 20;
  endcase
  held = expect_at(a).test_mode;
  note($sformatf(
       "%s, %s first, abort cycle in %s",
       shape_names[shape],
       wake_first ? "i_wake_req" : "i_pwr_good",
       place_names[place]
       ));

  power_drive(levels, a - 2, told);
  abort_pins(a);
  if (held && !u_domain.held_reset) error("domain not held in reset after the abort");
  if (ticket >= 0) commit_wait(ticket);
  if (place == PLACE_SCAN_SHIFT && (ctl.shift_count != bits - 12 || ctl.length_error))
    error($sformatf(
          "test: shift count %0d and length error %b predicted, expected %0d and 0",
          ctl.shift_count,
          ctl.length_error,
          bits - 12
          ));
  read_results();

  // refused until both inputs return
  if (!awake_in) begin
    ctl_op(LBM_OP_START_BIST, LBM_FIELD_STATUS, '0, LBM_RESULT_NO_POWER);
    ctl_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd5, LBM_RESULT_NO_POWER);
    set_power(1'b1, 1'b1);
  end
  status();

  // a single-cycle fall ends before test mode falls, so the domain needs a wake of its own
  if (u_domain.held_reset) begin
    set_power(1'b1, 1'b0);
    set_power(1'b1, 1'b1);
  end
  if (u_domain.held_reset) error("domain still held after the wake");

  // a later start runs whole
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  wait_until(run_done + 2);
  read_results();
  model_check_signature();
  if (place inside {PLACE_SCAN_SHIFT, PLACE_SCAN_WINDOW}) begin
    exit_and_wake();
    ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
    scan_pattern(bits);
    scan_pattern(bits);
    model_check_commit();
    status();
  end
endtask

task automatic test_power_apart();
  start_up(24, 39);
  stop_config();

  for (int unsigned shape = SHAPE_APART; shape <= SHAPE_BOUNCE; shape++) begin
    for (int unsigned place = PLACE_STEP; place <= PLACE_IDLE; place++) begin
      for (int unsigned order = 0; order < 2; order++) power_apart_case(place, shape, order != 0);
    end
  end

  for (int unsigned order = 0; order < 2; order++) begin
    power_apart_case(PLACE_STEP, SHAPE_SINGLE, order != 0);
    power_apart_case(PLACE_WINDOW, SHAPE_SINGLE, order != 0);
    power_apart_case(PLACE_SCAN_SHIFT, SHAPE_SINGLE, order != 0);
  end
  exit_and_wake();
endtask

string power_names[$] = '{"unit_lbist_power_apart"};

initial begin
  wait (started);
  if (test_name == "unit_lbist_power_apart") begin
    test_power_apart();
    finished = 1'b1;
  end
end
