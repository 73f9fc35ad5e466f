typedef struct {
  int unsigned warmup;
  int unsigned length;
  int unsigned pulses;
  int unsigned interval;
  int unsigned settle;
} scan_config_t;

task automatic scan_enter(scan_config_t setting);
  configure(32'h1, 1, setting.length, setting.pulses, setting.interval, setting.settle, 1,
            setting.warmup);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
endtask

// patterns of W + L + D bits, then one without capture, then the unload
task automatic scan_patterns(int unsigned count);
  int unsigned bits = ctl.warmup() + ctl.length() + DEPTH;
  for (int unsigned p = 0; p < count; p++) begin
    scan_pattern(bits, p != count / 2);
    model_check_commit();
    status();
    if (ctl.length_error) error("test: length error predicted");
  end
  scan_pattern(bits);
  model_check_commit();
  status();
endtask

task automatic test_scan();
  scan_config_t configs[$];
  configs = '{
      '{0, 20, 2, 1, 1},
      '{1, 33, 1, 1, 0},
      '{17, 64, 3, 2, 3},
      '{255, 40, 4, 8, 7},
      '{128, 5, 2, 4, 2},
      '{32, 1, 1, 2, 5},
      '{254, 100, 2, 1, 4}
  };
  start_up(100, 13);
  foreach (configs[i]) begin
    note($sformatf(
         "W %0d L %0d N %0d I %0d S %0d",
         configs[i].warmup,
         configs[i].length,
         configs[i].pulses,
         configs[i].interval,
         configs[i].settle
         ));
    setup_domain(configs[i].length, 13 + i);
    model_configure_domain();
    scan_enter(configs[i]);
    scan_patterns(4);
    ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);
  end
endtask

// the largest legal chain length, a commit of 4,096 bits, and commits a bit short and long
task automatic test_scan_length();
  int unsigned longest = (MAX_LENGTH < 4_092) ? MAX_LENGTH : 4_092;
  start_up(longest, 15);

  configure(32'h1, 1, 4_093, 2, 1, 1, 1, 0);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0, LBM_RESULT_LENGTH);
  write_field(LBM_FIELD_WARMUP, 32'd255);
  write_field(LBM_FIELD_LENGTH, 32'd3_838);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0, LBM_RESULT_LENGTH);
  write_field(LBM_FIELD_LENGTH, 32'd3_837);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_patterns(1);
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);

  write_field(LBM_FIELD_WARMUP, 32'd0);
  write_field(LBM_FIELD_LENGTH, 32'd4_092);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_patterns(2);
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);

  // one bit short, then one bit long: the flag holds until EXIT, STATUS has each count
  configure(32'h1, 1, 30, 2, 1, 1, 1, 10);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(10 + 30 + DEPTH);
  status();
  scan_pattern(10 + 30 + DEPTH - 1);
  status();
  if (!ctl.length_error) error("test: short commit not predicted");
  scan_pattern(10 + 30 + DEPTH);
  status();
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);
  status();
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(10 + 30 + DEPTH + 1);
  status();
  ctl_op(LBM_OP_STOP, LBM_FIELD_STATUS, '0);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  status();
  scan_pattern(1);
  status();
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);
endtask

// busy in every state, and a data commit driven against the busy bit is ignored while it is high
task automatic test_scan_busy();
  start_up(20, 17);
  configure(32'h9, 2, 20, 2, 2, 3, 2, 8);

  data_commit(8 + 20 + DEPTH);
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_STATUS, '0);
  data_commit(8 + 20 + DEPTH, 1'b1, run_windows[0] - 5);
  wait_until(run_done + 2);
  data_commit(8 + 20 + DEPTH);
  ctl_op(LBM_OP_STOP, LBM_FIELD_STATUS, '0);
  data_commit(8 + 20 + DEPTH);

  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(8 + 20 + DEPTH);
  scan_pattern(8 + 20 + DEPTH);

  // a short commit right after an update falls wholly in the window and is ignored
  data_commit(5, 1'b1, update_cycle + 2);
  status();
  wait_cycles(40);
  scan_pattern(8 + 20 + DEPTH);
  scan_pattern(8 + 20 + DEPTH);
  status();
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);
  data_commit(8 + 20 + DEPTH);
endtask

// the next commit decided at each offset after an update: refused while busy, else run whole
task automatic lb3_offsets(scan_config_t setting);
  int unsigned bits = setting.warmup + setting.length + DEPTH;
  bit refused;
  longint update;
  scan_enter(setting);
  scan_pattern(bits);
  model_check_commit();
  for (int unsigned offset = 1; offset <= 10; offset++) begin
    update = update_cycle;
    hub_data_commit(bits, 1'b1, update + offset, refused);
    note($sformatf("offset %0d: %s", offset, refused ? "refused" : "run"));
    if (refused != expect_at(update + offset).busy) error("test: decision differs from the plan");
    if (refused) scan_pattern(bits);
    model_check_commit();
  end
  scan_pattern(bits);
  model_check_commit();
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);
endtask

task automatic test_scan_lb3();
  start_up(24, 19);
  lb3_offsets(scan_config_t'{6, 24, 1, 1, 0});
  lb3_offsets(scan_config_t'{0, 24, 2, 2, 1});
  lb3_offsets(scan_config_t'{3, 24, 3, 2, 2});
  if (refusals == 0) error("test: no commit was refused");
endtask
