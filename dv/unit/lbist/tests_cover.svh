// every phase of a run exists with these: S 2, N 3, I 2, R 4, two patterns of eight shifts
task automatic phase_config();
  configure(32'h0bad_cafe, 2, 8, 3, 2, 2, 4, 6);
endtask

// cycles of a run that fall in each phase of the sequencer
typedef struct {
  string name;
  longint target;
} phase_target_t;

function automatic void phase_targets(output phase_target_t targets[$]);
  longint a = run_windows[1];
  longint r = window_end(a);
  longint first_pulse = a + 1 + ctl.field_value[LBM_FIELD_SETTLE];
  targets = '{
      '{"load, on a generator step", run_shifts[12] - 2},
      '{"load, between steps", run_shifts[12] - 1},
      '{"drain before a window", a - 1},
      '{"settle", a + 1},
      '{"pulse", first_pulse + 1},
      '{"recover", r - 1},
      '{"resume", r},
      '{"drain before DONE", run_done - 2},
      '{"finish", run_done - 1}
  };
endfunction

// a fall of one power input placed so that the abort acts in cycle a; the outputs toward the
// domain must be low from cycle a + 1 and as predicted up to cycle a
task automatic power_fall_at(longint a, bit wake_input);
  cycle_t planned;
  if (cycle > a - 2) error("test: abort cycle already past");
  set_power(wake_input, !wake_input, 1'b0, a - 2);

  // a data shift in cycle a - 2 plans its chain shift for cycle a only then
  wait_until(a);
  after_monitor();
  planned = expect_at(a);
  if (test_mode !== planned.test_mode || scan_en !== planned.scan_en || clk_en !== planned.clk_en)
    error($sformatf(
          "abort cycle a: test %b scan %b clk %b, expected %b %b %b",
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
            "cycle a + %0d after an abort: test %b scan %b clk %b si %h",
            k,
            test_mode,
            scan_en,
            clk_en,
            chain_si
            ));
  end
  set_power(1'b1, 1'b1);
endtask

// STOP with its update in each phase of a run
task automatic test_cover_stop();
  phase_target_t targets[$];
  start_up(8, 31);
  phase_config();

  for (int unsigned i = 0; ; i++) begin
    ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
    phase_targets(targets);
    if (i >= targets.size()) begin
      finish_run();
      break;
    end
    note($sformatf("STOP in %s, cycle %0d of the run", targets[i].name, targets[i].target - run_start));
    op_at(LBM_OP_STOP, LBM_FIELD_SIGNATURE, '0, targets[i].target);
    wait_cycles(8);
    read_results();
    model_check_signature();
    ctl_op(LBM_OP_EXIT, LBM_FIELD_SIGNATURE, '0);
    wake_domain();
  end
endtask

// a power abort at each offset from the update of a data commit of `bits` + `extra` shifts;
// the model hears of the fall before the commit is planned, because planning runs it to the
// end of the commit's window
task automatic scan_abort(int unsigned bits, longint offsets[$], int unsigned extra = 0);
  int unsigned ticket;
  longint select;
  longint update;
  foreach (offsets[i]) begin
    ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
    scan_pattern(bits);
    select = cycle + 30;
    update = select + 1 + bits + extra + 1;
    power_tell(1'b0, update + offsets[i] - 2);
    ticket = commit_push(1'b1, 1'b1, bits + extra, '0, select);
    note($sformatf("abort %0d cycles from a data commit's update", offsets[i]));
    power_fall_at(update + offsets[i], i % 2 == 0);
    commit_wait(ticket);

    // the count keeps the shifts before cycle a, and an update in cycle a checks nothing
    if (offsets[i] <= 0 && (ctl.shift_count != bits + extra + offsets[i] || ctl.length_error))
      error($sformatf(
            "test: shift count %0d and length error %b predicted, expected %0d and 0",
            ctl.shift_count,
            ctl.length_error,
            bits + extra + offsets[i]
            ));
    read_results();
    exit_and_wake();
  end
endtask

// a power abort in each phase of a run, and in compressed mode between commits, in the cycle
// after a data commit's update and in its window
task automatic test_cover_power();
  phase_target_t targets[$];
  int unsigned bits;
  start_up(8, 33);
  phase_config();

  for (int unsigned i = 0; ; i++) begin
    ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
    phase_targets(targets);
    if (i >= targets.size()) begin
      finish_run();
      break;
    end
    note($sformatf(
         "abort in %s, cycle %0d of the run", targets[i].name, targets[i].target - run_start));
    power_fall_at(targets[i].target, i % 2 == 1);
    read_results();
    exit_and_wake();
  end

  // compressed mode: in the cycle after a data commit's update and in its window, which the
  // hub cannot place a control commit near
  bits = ctl.warmup() + ctl.length() + DEPTH;
  scan_abort(bits, '{1, 4});

  // and between commits
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  scan_pattern(bits);
  wait_cycles(60);
  power_fall_at(cycle + 4, 1'b0);
  read_results();
  exit_and_wake();
endtask

// a power abort during a data commit's shifts, in its first shift, in the middle and in the
// last, then in the update of a commit one shift too long
task automatic test_cover_scan_abort();
  start_up(8, 37);
  phase_config();
  scan_abort(ctl.warmup() + ctl.length() + DEPTH, '{-1, -6, -18});
  scan_abort(ctl.warmup() + ctl.length() + DEPTH, '{0}, 1);
endtask

// an op whose update falls in cycle a of a power abort meets a running state and a domain that
// is not awake at once; BUSY comes first
task automatic order_at_abort(int unsigned op, int unsigned field, logic [31:0] value, longint a,
                              bit wake_input);
  int unsigned ticket;
  ticket = ctl_push(op, field, value, 1'b1, a - CTL_BITS - 2, LBM_RESULT_BUSY);
  update_near_power = a;
  set_power(wake_input, !wake_input, 1'b0, a - 2);
  commit_wait(ticket);
  update_near_power = -1;
  if (update_cycle != a) error("test: op missed the abort cycle");
  set_power(1'b1, 1'b1);
  status();
  read_results();
  exit_and_wake();
endtask

task automatic test_cover_order();
  start_up(8, 35);
  phase_config();

  ctl_op(LBM_OP_START_BIST, LBM_FIELD_STATUS, '0);
  order_at_abort(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'd0, run_shifts[12], 1'b0);

  ctl_op(LBM_OP_START_BIST, LBM_FIELD_STATUS, '0);
  order_at_abort(LBM_OP_START_BIST, LBM_FIELD_STATUS, '0, run_windows[1] + 2, 1'b1);

  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  order_at_abort(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0, cycle + 60, 1'b0);
endtask

// the tests of this file, dispatched by name
string cover_names[$] = '{
    "unit_lbist_cover_stop",
    "unit_lbist_cover_power",
    "unit_lbist_cover_scan_abort",
    "unit_lbist_cover_order"
};

initial begin
  wait (started);
  if (test_name == "unit_lbist_cover_stop") begin
    test_cover_stop();
    finished = 1'b1;
  end
end

initial begin
  wait (started);
  if (test_name == "unit_lbist_cover_power") begin
    test_cover_power();
    finished = 1'b1;
  end
end

initial begin
  wait (started);
  if (test_name == "unit_lbist_cover_order") begin
    test_cover_order();
    finished = 1'b1;
  end
end

initial begin
  wait (started);
  if (test_name == "unit_lbist_cover_scan_abort") begin
    test_cover_scan_abort();
    finished = 1'b1;
  end
end
