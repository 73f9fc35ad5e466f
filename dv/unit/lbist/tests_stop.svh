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

// each power input alone falls in each state
task automatic test_power();
  int unsigned states[6] = '{
      LBM_STATE_IDLE,
      LBM_STATE_BIST,
      LBM_STATE_WINDOW,
      LBM_STATE_SCAN,
      LBM_STATE_DONE,
      LBM_STATE_STOPPED
  };
  longint target;
  start_up(24, 23);
  stop_config();

  foreach (states[s]) begin
    for (int unsigned input_index = 0; input_index < 2; input_index++) begin
      bit held_before;
      enter_state(states[s], target);
      if (target >= 0) wait_until(target);
      note($sformatf(
           "%s falls in %s",
           input_index == 0 ? "i_pwr_good" : "i_wake_req",
           state_name(
               expect_at(cycle).state
           )
           ));
      held_before = expect_at(cycle).test_mode;
      set_power(input_index != 0, input_index == 0);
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
    end
  end
endtask

// reset in mid-run, then a control commit from the first cycle after it
task automatic reset_at(longint target, bit capture, logic [31:0] patterns);
  wait_until(target);
  reset_companion(4, 1'b1, capture, ctl_word(LBM_OP_WRITE, LBM_FIELD_PATTERNS, patterns));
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
