// a fall of test mode holds the domain in reset until its next wake
task automatic exit_and_wake();
  ctl_op(LBM_OP_EXIT, ctl.read_field, '0);
  wait_cycles(4);
  if (u_domain.held_reset) begin
    set_power(1'b1, 1'b0);
    set_power(1'b1, 1'b1);
  end
endtask

// bring-up shared by every test
task automatic start_up(int unsigned length = 32, int unsigned seed = 1);
  setup_domain(length, seed);
  model_start();
  reset_companion();
  set_power(1'b1, 1'b1);
endtask

task automatic test_reset_values();
  setup_domain(32, 1);
  model_start();
  reset_companion();

  // the first capture returns SEED, then each field named by the commit before
  for (int unsigned field = 0; field < NUM_FIELDS; field++) ctl_commit(LBM_OP_NOP, field, '0);
  status();

  // the domain's power does not change what is read
  set_power(1'b1, 1'b1);
  for (int unsigned field = 0; field < NUM_FIELDS; field++) ctl_commit(LBM_OP_NOP, field, '0);
  status();
  if (ctl.field_value[LBM_FIELD_LENGTH] != 32 || ctl.field_value[LBM_FIELD_WARMUP] != 32)
    error("test: reset values of the prediction");
endtask

// each field at its limits and one past; the prediction decides OK or RANGE
task automatic try_write(int unsigned field, logic [31:0] value);
  int unsigned expected = ctl.legal(field, value) ? LBM_RESULT_OK : LBM_RESULT_RANGE;
  write_field(field, value, expected);
  status();
endtask

task automatic test_fields();
  field_write_t writes[$];
  logic [31:0] lo_bits;
  logic [31:0] hi_bits;
  start_up();

  writes = '{
      '{LBM_FIELD_SEED, 32'd0},
      '{LBM_FIELD_SEED, 32'd1},
      '{LBM_FIELD_SEED, 32'hffff_ffff},
      '{LBM_FIELD_SEED, 32'h8000_0000},
      '{LBM_FIELD_PATTERNS, 32'd0},
      '{LBM_FIELD_PATTERNS, 32'd65_535},
      '{LBM_FIELD_PATTERNS, 32'd65_536},
      '{LBM_FIELD_PATTERNS, 32'd1},
      '{LBM_FIELD_PATTERNS, 32'hffff_ffff},
      '{LBM_FIELD_LENGTH, 32'd0},
      '{LBM_FIELD_LENGTH, 32'd4_096},
      '{LBM_FIELD_LENGTH, 32'd4_097},
      '{LBM_FIELD_LENGTH, 32'd1},
      '{LBM_FIELD_LENGTH, 32'd8_192},
      '{LBM_FIELD_LENGTH, 32'h8000_0001},
      '{LBM_FIELD_PULSES, 32'd0},
      '{LBM_FIELD_PULSES, 32'd4},
      '{LBM_FIELD_PULSES, 32'd5},
      '{LBM_FIELD_PULSES, 32'd1},
      '{LBM_FIELD_PULSES, 32'h1_0002},
      '{LBM_FIELD_INTERVAL, 32'h1_0001},
      '{LBM_FIELD_RATE, 32'h8000_0004},
      '{LBM_FIELD_SETTLE, 32'd7},
      '{LBM_FIELD_SETTLE, 32'd8},
      '{LBM_FIELD_SETTLE, 32'd0},
      '{LBM_FIELD_SETTLE, 32'hffff_ffff},
      '{LBM_FIELD_WARMUP, 32'd255},
      '{LBM_FIELD_WARMUP, 32'd256},
      '{LBM_FIELD_WARMUP, 32'd0},
      '{LBM_FIELD_WARMUP, 32'h100_0000}
  };
  for (int unsigned value = 0; value <= 17; value++) begin
    writes.push_back('{LBM_FIELD_INTERVAL, value});
    writes.push_back('{LBM_FIELD_RATE, value});
  end

  // masks: every existing chain, then each missing chain alone
  lo_bits = ctl.mask_bits(LBM_FIELD_MASK_LO);
  hi_bits = ctl.mask_bits(LBM_FIELD_MASK_HI);
  writes.push_back('{LBM_FIELD_MASK_LO, lo_bits});
  writes.push_back('{LBM_FIELD_MASK_LO, 32'd1});
  for (int unsigned b = NUM_CHAINS; b < 32; b++) writes.push_back('{LBM_FIELD_MASK_LO, 32'd1 << b});
  writes.push_back('{LBM_FIELD_MASK_LO, 32'd0});
  writes.push_back('{LBM_FIELD_MASK_HI, hi_bits});
  writes.push_back('{LBM_FIELD_MASK_HI, 32'd1});
  for (int unsigned b = (NUM_CHAINS > 32) ? NUM_CHAINS - 32 : 0; b < 32; b++)
    writes.push_back('{LBM_FIELD_MASK_HI, 32'd1 << b});
  writes.push_back('{LBM_FIELD_MASK_HI, 32'd0});
  writes.push_back('{LBM_FIELD_MASK_HI, 32'hffff_ffff});

  // read-only and absent fields refuse every value, zero included
  for (int unsigned field = LBM_FIELD_SIGNATURE; field < NUM_FIELDS; field++) begin
    writes.push_back('{field, 32'd0});
    writes.push_back('{field, 32'd1});
    writes.push_back('{field, 32'hffff_ffff});
  end

  foreach (writes[i]) try_write(writes[i].field, writes[i].value);

  // every field once more, as left
  for (int unsigned field = 0; field < NUM_FIELDS; field++) ctl_commit(LBM_OP_NOP, field, '0);
  status();
endtask

// op-by-state table: a run long enough to aim an update at a shift or a window
task automatic ops_config();
  configure(32'h1357_9bdf, 3, 24, 4, 8, 7, 8, 20);
endtask

task automatic enter_state(int unsigned state, output longint target);
  target = -1;
  exit_and_wake();
  case (state)
    LBM_STATE_BIST: begin
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_PATTERNS, '0);
      target = run_shifts[36];
    end
    LBM_STATE_WINDOW: begin
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_PATTERNS, '0);
      target = (run_windows[1] + window_end(run_windows[1])) / 2;
    end
    LBM_STATE_SCAN: ctl_op(LBM_OP_START_SCAN, LBM_FIELD_PATTERNS, '0);
    LBM_STATE_DONE: begin
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_PATTERNS, '0);
      wait_until(run_done + 1);
    end
    LBM_STATE_STOPPED: begin
      ctl_op(LBM_OP_START_BIST, LBM_FIELD_PATTERNS, '0);
      wait_cycles(100);
      ctl_op(LBM_OP_STOP, LBM_FIELD_PATTERNS, '0);
    end
    LBM_STATE_ABORTED: begin
      ctl_op(LBM_OP_START_SCAN, LBM_FIELD_PATTERNS, '0);
      set_power(1'b1, 1'b0, 1'b0);
      wait_cycles(ABORT_CYCLES + 4);
      set_power(1'b1, 1'b1);
    end
    default: ;
  endcase
endtask

// the op's update lands in the target cycle when one is given
task automatic op_at(int unsigned op, int unsigned field, logic [31:0] value, longint target);
  ctl_commit(op, field, value, 1'b1, (target < 0) ? -1 : target - CTL_BITS - 2);
  if (target >= 0 && update_cycle != target) error("test: op missed its target cycle");
endtask

// a run left going is followed to its end, so that a refused op shows no trace in the signature
task automatic finish_run();
  if (expect_at(cycle).state inside {LBM_STATE_BIST, LBM_STATE_WINDOW}) begin
    wait_until(run_done + 4);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_SIGNATURE, '0);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_SIGNATURE, '0);
  end
endtask

task automatic test_ops();
  longint target;
  int unsigned states[7] = '{
      LBM_STATE_IDLE,
      LBM_STATE_BIST,
      LBM_STATE_WINDOW,
      LBM_STATE_SCAN,
      LBM_STATE_DONE,
      LBM_STATE_STOPPED,
      LBM_STATE_ABORTED
  };
  start_up(24, 3);
  ops_config();

  foreach (states[s]) begin
    for (int unsigned op = 0; op < NUM_OPS; op++) begin
      enter_state(states[s], target);
      note($sformatf("%s in %s", op_name(op), state_name(states[s])));
      op_at(op, LBM_FIELD_PATTERNS, 32'd2, target);
      if (expect_at(update_cycle).state != states[s])
        error($sformatf("test: op landed in %s", state_name(expect_at(update_cycle).state)));
      status();
      finish_run();
      status();
      if (op == LBM_OP_WRITE && ctl_last_result == LBM_RESULT_OK) ops_config();
    end
  end

  // refusal order: BUSY before RANGE and LENGTH, NO_POWER before RANGE and LENGTH
  ctl_op(LBM_OP_EXIT, LBM_FIELD_PATTERNS, '0);
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_PATTERNS, '0);
  op_at(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd0, run_shifts[30]);
  status();
  if (ctl.result != LBM_RESULT_BUSY) error("test: BUSY before RANGE not set up");
  finish_run();
  ctl_op(LBM_OP_EXIT, LBM_FIELD_PATTERNS, '0);

  write_field(LBM_FIELD_WARMUP, 32'd255);
  write_field(LBM_FIELD_LENGTH, 32'd4_096);
  write_field(LBM_FIELD_PATTERNS, 32'd1);
  write_field(LBM_FIELD_RATE, 32'd1);
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_LENGTH, '0);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_LENGTH, '0, LBM_RESULT_BUSY);
  status();
  ctl_op(LBM_OP_STOP, LBM_FIELD_LENGTH, '0);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_LENGTH, '0, LBM_RESULT_LENGTH);
  status();

  set_power(1'b0, 1'b1);
  ctl_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd0, LBM_RESULT_NO_POWER);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_LENGTH, '0, LBM_RESULT_NO_POWER);
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_LENGTH, '0, LBM_RESULT_NO_POWER);
  status();
  set_power(1'b1, 1'b1);
  ctl_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd0, LBM_RESULT_RANGE);
  ctl_op(LBM_OP_EXIT, LBM_FIELD_PATTERNS, '0);
  status();

  // nothing but the read field changes with NOP and the unassigned ops
  for (int unsigned op = 6; op < NUM_OPS; op++) begin
    ctl_op(op, LBM_FIELD_WARMUP, 32'd3, LBM_RESULT_BAD_OP);
    ctl_op(LBM_OP_NOP, LBM_FIELD_SEED, 32'd3, LBM_RESULT_BAD_OP);
    for (int unsigned field = 0; field < NUM_FIELDS; field++) ctl_commit(LBM_OP_NOP, field, '1);
  end
endtask
