task automatic stop_config();
  configure(32'hc0de_0001, 3, 24, 2, 2, 2, 4, 8);
endtask

task automatic read_results();
  ctl_commit(LBM_OP_NOP, LBM_FIELD_SIGNATURE, '0);
  ctl_commit(LBM_OP_NOP, LBM_FIELD_PATTERN_COUNT, '0);
  ctl_commit(LBM_OP_NOP, LBM_FIELD_STATUS, '0);
  ctl_commit(LBM_OP_NOP, LBM_FIELD_STATUS, '0);
endtask

// a fall of test mode holds the domain in reset until its next wake
task automatic wake_domain();
  wait_cycles(4);
  if (!u_domain.held_reset) error("domain not held in reset after test mode fell");
  set_power(1'b1, 1'b0);
  set_power(1'b1, 1'b1);
  if (u_domain.held_reset) error("test: domain still held after a wake");
endtask

task automatic test_stop();
  longint offsets[$];
  start_up(24, 21);
  stop_config();

  // mid-shift of the first unloading group, on a shift and between shifts
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  offsets = '{
      run_shifts[34] - run_start,
      run_shifts[34] + 2 - run_start,
      run_windows[1] - run_start,
      run_windows[1] + 1 - run_start,
      run_windows[1] + 3 - run_start,
      run_windows[1] + 4 - run_start,
      window_end(run_windows[1]) - run_start
  };
  ctl_op(LBM_OP_EXIT, LBM_FIELD_SIGNATURE, '0);
  wake_domain();
  foreach (offsets[i]) begin
    longint offset = offsets[i];
    ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
    note($sformatf(
         "STOP %0d cycles after the start, in %s",
         offset,
         state_name(
             expect_at(run_start + offset).state
         )
         ));
    op_at(LBM_OP_STOP, LBM_FIELD_SIGNATURE, '0, run_start + offset);
    wait_cycles(8);
    read_results();
    model_check_signature();
    ctl_op(LBM_OP_EXIT, LBM_FIELD_SIGNATURE, '0);
    wake_domain();
  end

  // compressed mode between patterns: the data segment closes, a new start reopens it
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(8 + 24 + DEPTH);
  model_check_commit();
  ctl_op(LBM_OP_STOP, LBM_FIELD_STATUS, '0);
  status();
  data_commit(8 + 24 + DEPTH);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(8 + 24 + DEPTH);
  scan_pattern(8 + 24 + DEPTH);
  model_check_commit();
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);
  wake_domain();

  // EXIT in mid-shift and mid-window drops every output toward the domain
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  op_at(LBM_OP_EXIT, LBM_FIELD_SIGNATURE, '0, run_shifts[40]);
  read_results();
  wake_domain();

  // EXIT with a generator step requested in its cycle: compressed mode shows G without it
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  op_at(LBM_OP_EXIT, LBM_FIELD_SIGNATURE, '0, run_shifts[41] - 2);
  read_results();
  wake_domain();
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  status();
  exit_and_wake();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  op_at(LBM_OP_EXIT, LBM_FIELD_SIGNATURE, '0, run_windows[0] + 4);
  read_results();
  wake_domain();

  // a later run from the start is whole
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  wait_until(run_done + 2);
  read_results();
  model_check_signature();

  // compressed mode keeps the generator: a commit without capture after DONE and after a
  // STOP between shifts continues from it
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(8 + 24 + DEPTH, 1'b0);
  status();
  exit_and_wake();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  op_at(LBM_OP_STOP, LBM_FIELD_SIGNATURE, '0, run_shifts[40] + 2);
  wait_cycles(4);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(8 + 24 + DEPTH, 1'b0);
  scan_pattern(8 + 24 + DEPTH, 1'b0);
  status();
  exit_and_wake();
endtask

// each power input alone falls in each state, in BIST with a generator step requested in the
// abort cycle or a chain shift in it, and in SCAN with a data shift in it; compressed mode then
// shows the generator
task automatic test_power();
  int unsigned states[6] = '{
      LBM_STATE_IDLE,
      LBM_STATE_BIST,
      LBM_STATE_WINDOW,
      LBM_STATE_SCAN,
      LBM_STATE_DONE,
      LBM_STATE_STOPPED
  };
  int unsigned bits = 8 + 24 + DEPTH;
  longint target;
  longint at;
  int ticket;
  start_up(24, 23);
  stop_config();

  foreach (states[s]) begin
    for (int unsigned input_index = 0; input_index < 2; input_index++) begin
      bit held_before;
      bit good = input_index != 0;
      bit wake = input_index == 0;
      enter_state(states[s], target);
      at = target;
      ticket = -1;
      if (states[s] == LBM_STATE_BIST) at = target - 4 + 2 * input_index;
      if (states[s] == LBM_STATE_SCAN) begin
        scan_pattern(bits);
        wait_cycles(12);
        at = cycle + 24;
        power_tell(1'b0, at);
        ticket = commit_push(1'b1, input_index == 0, bits, '0, cycle + 4);
      end
      set_power(good, wake, 1'b1, at);
      note($sformatf(
           "%s fell in cycle %0d in %s",
           input_index == 0 ? "i_pwr_good" : "i_wake_req",
           power_fell,
           state_name(
               expect_at(power_fell + 2).state
           )
           ));
      held_before = expect_at(power_fell + 2).test_mode;
      if (ticket >= 0) commit_wait(ticket);
      read_results();

      // not awake: starts and writes refused, STOP and EXIT taken
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_STATUS, '0, LBM_RESULT_NO_POWER);
      ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0, LBM_RESULT_NO_POWER);
      ctl_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd5, LBM_RESULT_NO_POWER);
      ctl_op(LBM_OP_STOP, LBM_FIELD_STATUS, '0);

      // the other input falls as well in ABORTED, then both return
      set_power(1'b0, 1'b0);
      status();
      if (held_before && !u_domain.held_reset) error("domain not held in reset after the abort");
      set_power(1'b1, 1'b1);
      if (u_domain.held_reset) error("domain still held after the wake");
      status();
      ctl_op(LBM_OP_START_SCAN, LBM_FIELD_SIGNATURE, '0);
      read_results();
      model_check_signature();
    end
  end
endtask

// reset in mid-run, then a control commit from the first cycle after it
task automatic reset_at(longint target, bit capture, logic [31:0] patterns);
  wait_until(target);
  reset_companion(5, 1'b1, capture, ctl_word(LBM_OP_WRITE, LBM_FIELD_PATTERNS, patterns));
  if (ctl.field_value[LBM_FIELD_PATTERNS] != patterns) error("test: first write not predicted");
  status();
  status();
endtask

task automatic test_reset_run();
  longint target;
  int unsigned ticket;
  int unsigned cut_before;
  int unsigned states[4] = '{LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_DONE, LBM_STATE_STOPPED};
  start_up(24, 25);

  foreach (states[s]) begin
    stop_config();
    enter_state(states[s], target);
    if (target < 0) target = cycle + 10;
    note($sformatf("reset in %s", state_name(expect_at(target).state)));
    reset_at(target, s % 2 == 0, 32'd7 + s);
    if (!u_domain.held_reset) error("domain not held in reset after the reset");
    for (int unsigned field = 0; field < NUM_FIELDS; field++) ctl_commit(LBM_OP_NOP, field, '0);
    wake_domain();
  end

  // in compressed mode, in the middle of a data commit's shifts
  stop_config();
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(8 + 24 + DEPTH);
  cut_before = commits_cut;
  model_plan_off = 1'b1;
  ticket = commit_push(1'b1, 1'b1, 8 + 24 + DEPTH, '0, cycle + 4);
  reset_at(cycle + 20, 1'b1, 32'd11);
  commit_wait(ticket);
  model_plan_off = 1'b0;
  if (commits_cut != cut_before + 1) error("test: data commit not cut by the reset");
  wake_domain();

  // from idle, a commit whose first shift is in the first cycle after reset
  reset_at(cycle + 5, 1'b0, 32'd12);

  // a whole run afterwards
  stop_config();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  wait_until(run_done + 2);
  read_results();
  model_check_signature();
endtask

// a control commit whose 40 shifts end as the reset begins, its update cut by the reset; the
// word is chosen so that the 39 shifts taken leave WRITE PATTERNS 10 in the shift register
task automatic shifted_then_reset(int unsigned edges, bit first_commit, bit first_capture,
                                  logic [CTL_BITS-1:0] first_word, int unsigned first_length);
  logic [CTL_BITS-1:0] left = ctl_word(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd10);
  longint t = cycle + 50;
  int unsigned cut_before = commits_cut;
  void'(commit_push(1'b0, 1'b1, CTL_BITS, left >> 1, t - 40));
  wait_until(t);
  reset_companion(edges, first_commit, first_capture, first_word, first_length);
  if (commits_cut != cut_before + 1) error("test: control commit not cut by the reset");
endtask

// reads after an update in the first cycle after reset: SEED, STATUS, then PATTERNS
task automatic read_seed_status();
  ctl_commit(LBM_OP_NOP, LBM_FIELD_STATUS, '0);
  ctl_commit(LBM_OP_NOP, LBM_FIELD_PATTERNS, '0);
  ctl_commit(LBM_OP_NOP, LBM_FIELD_SEED, '0);
endtask

// the first cycle after reset: an update alone acts on the cleared shift register, so it is
// NOP on SEED; a capture there; a WRITE whose first shift is there; each after a reset in IDLE
// and after one in mid-traffic
task automatic test_reset_first();
  longint target;
  start_up(24, 27);
  stop_config();

  // from IDLE, the last word shifted names PATTERNS
  ctl_commit(LBM_OP_NOP, LBM_FIELD_PATTERNS, '0);
  wait_cycles(10);
  reset_companion(4, 1'b1, 1'b0, '0, 0);
  read_seed_status();
  reset_companion(2, 1'b1, 1'b0, '0, 0);
  read_seed_status();

  // a WRITE shifted in and cut by the reset, with nothing else going, then in mid-run
  shifted_then_reset(4, 1'b1, 1'b0, '0, 0);
  read_seed_status();
  stop_config();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  shifted_then_reset(5, 1'b1, 1'b0, '0, 0);
  read_seed_status();
  wake_domain();

  // a capture in the first cycle, and a WRITE whose first shift is there, from IDLE
  reset_at(cycle + 5, 1'b1, 32'd13);
  reset_at(cycle + 5, 1'b0, 32'd14);

  // the same in mid-run and after a cut control commit
  stop_config();
  enter_state(LBM_STATE_WINDOW, target);
  reset_at(target, 1'b1, 32'd15);
  wake_domain();
  stop_config();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  shifted_then_reset(3, 1'b1, 1'b0, ctl_word(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd16), CTL_BITS);
  if (ctl.field_value[LBM_FIELD_PATTERNS] != 32'd16) error("test: first write not predicted");
  status();
  status();
  wake_domain();

  // a whole run afterwards
  stop_config();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  wait_until(run_done + 2);
  read_results();
  model_check_signature();
endtask

// compressed mode after a reset: G as reset and the shift count clear show that no data shift
// of an ignored commit was taken
task automatic scan_after_reset();
  ctl_commit(LBM_OP_NOP, LBM_FIELD_STATUS, '0);
  ctl_commit(LBM_OP_NOP, LBM_FIELD_STATUS, '0);
  if (ctl.shift_count != 0) error("test: shift count predicted after reset");
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  status();
  scan_pattern(8 + 24 + DEPTH, 1'b0);
  model_check_commit();
  status();
  exit_and_wake();
endtask

// data commits that meet the reset: one driven on through a reset in mid-shift, and one from
// the first cycle after reset, which meets a high busy bit, each after a reset in IDLE or
// in mid-traffic
task automatic test_reset_data();
  int unsigned bits = 8 + 24 + DEPTH;
  int unsigned ticket;
  int unsigned cut_before;
  start_up(24, 29);
  stop_config();

  // through a reset in mid-shift, with the hub's select held on
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(bits);
  model_plan_off = 1'b1;
  ticket = commit_push(1'b1, 1'b1, bits, '0, cycle + 4, 1'b0, -1, 1'b1);
  wait_until(cycle + 20);
  model_plan_off = 1'b0;
  reset_companion(4);
  commit_wait(ticket);
  wake_domain();
  scan_after_reset();

  // from the first cycle after a reset in IDLE, with and without capture
  reset_companion(4, 1'b1, 1'b1, '0, bits, 1'b1);
  scan_after_reset();
  reset_companion(2, 1'b1, 1'b0, '0, bits, 1'b1);
  scan_after_reset();

  // from the first cycle after a reset that cut a data commit in mid-shift
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(bits);
  cut_before = commits_cut;
  model_plan_off = 1'b1;
  ticket = commit_push(1'b1, 1'b1, bits, '0, cycle + 4);
  wait_until(cycle + 20);
  model_plan_off = 1'b0;
  reset_companion(4, 1'b1, 1'b1, '0, bits, 1'b1);
  commit_wait(ticket);
  if (commits_cut != cut_before + 1) error("test: data commit not cut by the reset");
  wake_domain();
  scan_after_reset();
endtask

// a reset of reset_edges edges, the first of them ending cycle x. The first cycle after it holds
// an update alone, the first shift of a WRITE, or a capture followed by that WRITE, taken in
// turn. Every field is then read back, and the domain is woken where test mode fell.
int unsigned reset_edges = 1;
int unsigned short_resets = 0;

task automatic short_reset(longint x);
  int unsigned access = short_resets % 3;
  logic [31:0] patterns = 32'd20 + short_resets;
  logic [CTL_BITS-1:0] word = ctl_word(LBM_OP_WRITE, LBM_FIELD_PATTERNS, patterns);
  bit held;
  wait_until(x - 1);
  if (cycle != x - 1)
    error($sformatf("test: reset for cycle %0d placed in cycle %0d", x, cycle + 1));
  held = expect_at(x).test_mode;
  note($sformatf(
       "reset of %0d edges from cycle %0d in %s", reset_edges, x, state_name(expect_at(x).state)));
  short_resets++;
  case (access)
    0: reset_companion(reset_edges, 1'b1, 1'b0, '0, 0);
    1: reset_companion(reset_edges, 1'b1, 1'b0, word);
    default: reset_companion(reset_edges, 1'b1, 1'b1, word);
  endcase
  if (reset_from != x) error($sformatf("test: reset from cycle %0d, not %0d", reset_from, x));
  if (access == 0) read_seed_status();
  else if (awake_in && ctl.field_value[LBM_FIELD_PATTERNS] != patterns)
    error("test: first write not predicted");
  for (int unsigned field = 0; field < NUM_FIELDS; field++) ctl_commit(LBM_OP_NOP, field, '0);
  if (held && !u_domain.held_reset) error("domain not held in reset after the reset");
  if (u_domain.held_reset || !awake_in) begin
    set_power(1'b1, 1'b0);
    set_power(1'b1, 1'b1);
  end
endtask

// an op whose update lands offset cycles before the first reset edge
task automatic op_then_reset(int unsigned op, longint offset,
                             int unsigned field = LBM_FIELD_PATTERNS);
  longint select = cycle + 5;
  void'(ctl_push(op, field, 32'd5, 1'b1, select, -1));
  short_reset(select + CTL_BITS + 2 + offset);
endtask

// a data commit in SCAN, hidden from the model, cut by a reset offset cycles after its select
task automatic data_then_reset(longint offset);
  int unsigned cut_before = commits_cut;
  longint select = cycle + 4;
  int unsigned ticket;
  model_plan_off = 1'b1;
  ticket = commit_push(1'b1, 1'b1, 8 + 24 + DEPTH, '0, select);
  short_reset(select + offset);
  commit_wait(ticket);
  model_plan_off = 1'b0;
  if (commits_cut != cut_before + 1) error("test: data commit not cut by the reset");
endtask

task automatic test_reset_short();
  int unsigned bits = 8 + 24 + DEPTH;
  int unsigned cut_before;
  int unsigned ticket;
  longint offsets[$];
  longint target;
  longint a;
  if ($value$plusargs("reset_edges=%d", reset_edges))
    note($sformatf("resets of %0d edges", reset_edges));
  start_up(24, 31);

  // idle
  stop_config();
  short_reset(cycle + 10);

  // a control commit in its capture, a shift and its update, the update a WRITE or a start
  offsets = '{-longint'(CTL_BITS) - 1, -20, 0};
  foreach (offsets[i]) begin
    cut_before = commits_cut;
    stop_config();
    op_then_reset(LBM_OP_WRITE, offsets[i]);
    if (commits_cut != cut_before + 1) error("test: control commit not cut by the reset");
  end
  stop_config();
  op_then_reset(LBM_OP_START_BIST, 0);

  // the first cycle of test mode after a start
  stop_config();
  op_then_reset(LBM_OP_START_BIST, 1);
  stop_config();
  op_then_reset(LBM_OP_START_SCAN, 1);

  // a data commit in its capture, a shift and its update
  offsets = '{1, 12, bits + 2};
  foreach (offsets[i]) begin
    stop_config();
    ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
    data_then_reset(offsets[i]);
  end

  // compressed scan at the first pulse of a window and between windows
  for (int unsigned k = 0; k < 2; k++) begin
    stop_config();
    ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
    model_plan_off = 1'b1;
    ticket = commit_push(1'b1, 1'b1, bits, '0, cycle + 4);
    commit_wait(ticket);
    a = update_cycle + 2;
    short_reset(k == 0 ? a + 1 + ctl.field_value[LBM_FIELD_SETTLE] : window_end(a) + 3);
    model_plan_off = 1'b0;
  end

  // a run: shifts of the first load and between them, an unloading shift, the settle, a pulse
  // and the last cycle of a window, the last chain shift and the cycle after it
  for (int unsigned k = 0; k < 9; k++) begin
    stop_config();
    ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
    case (k)
      0: target = run_shifts[2];
      1: target = run_shifts[3] - 2;
      2: target = run_shifts[24 + 5];
      3: target = run_windows[0] + 1;
      4: target = run_windows[0] + 1 + ctl.field_value[LBM_FIELD_SETTLE];
      5: target = window_end(run_windows[1]);
      6: target = run_done - 2;
      7: target = run_done - 1;
      default: target = run_shifts[24 + 6] + 1;
    endcase
    short_reset(target);
  end

  // DONE, STOPPED and ABORTED
  stop_config();
  enter_state(LBM_STATE_DONE, target);
  short_reset(cycle + 5);
  stop_config();
  enter_state(LBM_STATE_STOPPED, target);
  short_reset(cycle + 10);
  stop_config();
  enter_state(LBM_STATE_ABORTED, target);
  short_reset(cycle + 10);

  // cycle a of a power abort in mid-run, test mode still high
  stop_config();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  set_power(1'b1, 1'b0, 1'b0, run_shifts[30] - 2);
  short_reset(power_fell + 2);

  // a whole run afterwards
  stop_config();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  wait_until(run_done + 2);
  read_results();
  model_check_signature();
endtask

// resets on the update of an op refused as BUSY or NO_POWER, and of a NOP naming each field
task automatic test_reset_refused();
  int unsigned ops[3] = '{LBM_OP_WRITE, LBM_OP_START_BIST, LBM_OP_START_SCAN};
  if ($value$plusargs("reset_edges=%d", reset_edges))
    note($sformatf("resets of %0d edges", reset_edges));
  start_up(24, 31);

  // busy
  foreach (ops[i]) begin
    stop_config();
    ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
    op_then_reset(ops[i], 0);
    stop_config();
    ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
    op_then_reset(ops[i], 0);
  end

  // domain not awake
  foreach (ops[i]) begin
    stop_config();
    if (i == 1) set_power(1'b0, 1'b1);
    else set_power(1'b1, 1'b0);
    op_then_reset(ops[i], 0);
  end

  // read field
  for (int unsigned field = 1; field < NUM_FIELDS; field++) op_then_reset(LBM_OP_NOP, 0, field);

  // a whole run afterwards
  stop_config();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  wait_until(run_done + 2);
  read_results();
  model_check_signature();
endtask

// random ops, data commits, power falls and resets at random cycles, all predicted
task automatic random_write();
  int unsigned field = $urandom_range(NUM_FIELDS - 1);
  logic [31:0] value = $urandom;
  case ($urandom_range(
      5
  ))
    0: value = 0;
    1: value = $urandom_range(8);
    2: value = 32'd1 << $urandom_range(31);
    3: value = (field == LBM_FIELD_LENGTH) ? 4_096 : 65_535;
    default: ;
  endcase
  if (field == LBM_FIELD_LENGTH && value > 48 && value != 4_096) value = 1 + value % 48;
  if (field == LBM_FIELD_PATTERNS && value > 6 && value != 65_535) value = 1 + value % 6;
  ctl_op(LBM_OP_WRITE, field, value, random_result(field, value));
endtask

function automatic int unsigned random_result(int unsigned field, logic [31:0] value);
  int unsigned state = expect_at(cycle + CTL_BITS + 3).state;
  if (state inside {LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_SCAN}) return LBM_RESULT_BUSY;
  if (!awake_in) return LBM_RESULT_NO_POWER;
  return ctl.legal(field, value) ? LBM_RESULT_OK : LBM_RESULT_RANGE;
endfunction

// a run or a compressed pattern of a few hundred cycles at most
task automatic random_sizes();
  if (ctl.field_value[LBM_FIELD_LENGTH] > 48) write_field(LBM_FIELD_LENGTH, 1 + $urandom_range(47));
  if (ctl.field_value[LBM_FIELD_PATTERNS] > 6)
    write_field(LBM_FIELD_PATTERNS, 1 + $urandom_range(5));
endtask

task automatic random_action();
  int unsigned pick = $urandom_range(99);
  int unsigned state = expect_at(cycle).state;
  int unsigned bits = ctl.warmup() + ctl.length() + DEPTH;
  if (trace) note($sformatf("action %0d in %s", pick, state_name(state)));
  if (pick < 18) begin
    if (state inside {LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_SCAN})
      ctl_commit(LBM_OP_WRITE, $urandom_range(NUM_FIELDS - 1), $urandom);
    else random_write();
  end else if (pick < 26) begin
    if (awake_in && !(state inside {LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_SCAN}))
      random_sizes();
    ctl_commit(LBM_OP_START_BIST, $urandom_range(NUM_FIELDS - 1), '0);
  end else if (pick < 34) begin
    if (awake_in && !(state inside {LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_SCAN}))
      random_sizes();
    ctl_commit(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  end else if (pick < 56) begin
    if (state == LBM_STATE_SCAN || state == LBM_STATE_WINDOW && steady.state == LBM_STATE_SCAN) begin
      case ($urandom_range(
          5
      ))
        0: bits = bits - 1;
        1: bits = bits + 1;
        2: bits = 1 + $urandom_range(bits);
        default: ;
      endcase
      if (bits > COMMIT_BITS) bits = COMMIT_BITS;
      scan_pattern(bits, $urandom_range(4) != 0);
    end else if (!(state inside {LBM_STATE_WINDOW, LBM_STATE_SCAN}) &&
                 steady.state != LBM_STATE_SCAN) begin
      data_commit(1 + $urandom_range(60), $urandom_range(1));
    end
  end else if (pick < 64) begin
    ctl_commit(LBM_OP_STOP, $urandom_range(NUM_FIELDS - 1), '0);
  end else if (pick < 69) begin
    ctl_commit(LBM_OP_EXIT, $urandom_range(NUM_FIELDS - 1), '0);
  end else if (pick < 78) begin
    ctl_commit($urandom_range(1) ? LBM_OP_NOP : 6 + $urandom_range(1), $urandom_range(NUM_FIELDS - 1
               ), $urandom);
  end else if (pick < 84) begin
    if ($urandom_range(1)) set_power(1'b0, 1'b1);
    else set_power(1'b1, 1'b0);
    wait_cycles($urandom_range(100));
    set_power(1'b1, 1'b1);
  end else if (pick < 88) begin
    // in the first cycle after the reset: nothing, a WRITE, an update alone or a data commit
    int unsigned first = $urandom_range(3);
    int unsigned edges = 2 + $urandom_range(4);
    wait_cycles($urandom_range(200));
    case (first)
      0: reset_companion(edges);
      1:
      reset_companion(edges, 1'b1, $urandom_range(1), ctl_word(
                      LBM_OP_WRITE, LBM_FIELD_SEED, $urandom | 1));
      2: reset_companion(edges, 1'b1, 1'b0, '0, 0);
      default: reset_companion(edges, 1'b1, $urandom_range(1), '0, 1 + $urandom_range(60), 1'b1);
    endcase
  end else begin
    wait_cycles($urandom_range(300));
  end
endtask

task automatic test_random();
  start_up(40, $urandom);
  configure($urandom | 1, 2, 24, 2, 1, 1, 1, 8);
  for (int unsigned n = 0; n < 200; n++) random_action();
  exit_and_wake();
endtask
