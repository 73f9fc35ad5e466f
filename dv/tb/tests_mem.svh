// memory side tests of the chain testbench

  localparam longint unsigned HUB1_BOOT_LIMIT = 174_032;
  localparam longint unsigned RUN_PACKET_MARGIN = 12_000;

  // The memory tasks run in serving processes, one per hub, and the model steps in one more,
  // so that the open simulator compiles each body once instead of into every caller.
  localparam int unsigned OP_WAKE = 0;
  localparam int unsigned OP_GOOD = 1;
  localparam int unsigned OP_WAIT_READY = 2;
  localparam int unsigned OP_WAIT_PHASE = 3;
  localparam int unsigned OP_CYCLES = 4;
  localparam int unsigned OP_BOOT = 5;
  localparam int unsigned OP_CHECK = 6;
  localparam int unsigned OP_STOP = 7;
  localparam int unsigned OP_SLEEP = 8;
  localparam int unsigned OP_FALLS_RUN = 9;
  localparam int unsigned OP_FALLS_READY = 10;

  localparam int unsigned STEP_PREDICT = 0;
  localparam int unsigned STEP_STARTED = 1;
  localparam int unsigned STEP_COMPLETED = 2;
  localparam int unsigned STEP_STOPPED = 3;
  localparam int unsigned STEP_EXPIRED = 4;
  localparam int unsigned STEP_OFF = 5;
  localparam int unsigned STEP_LATCHES = 6;
  localparam int unsigned STEP_STOP_LATCHES = 7;

  bit [NUM_HUBS-1:0] mem_req = '0;
  int unsigned mem_req_op[NUM_HUBS];
  longint unsigned mem_req_value[NUM_HUBS];
  int unsigned mem_req_phase[NUM_HUBS];
  bit mem_req_flag[NUM_HUBS];
  string mem_req_what[NUM_HUBS];
  bit mem_req_ok[NUM_HUBS];

  // the event is the whole vector, because an indexed wait became a trigger of its own at
  // every call in the open simulator, and every trigger is polled in every evaluation
  task automatic mem_request(int unsigned h, int unsigned op, longint unsigned value = 0,
                             int unsigned phase = 0, bit flag = 1'b0, string what = "");
    while (mem_req[h]) @(mem_req);
    mem_req_op[h] = op;
    mem_req_value[h] = value;
    mem_req_phase[h] = phase;
    mem_req_flag[h] = flag;
    mem_req_what[h] = what;
    mem_req[h] = 1'b1;
    while (mem_req[h]) @(mem_req);
  endtask

  initial forever begin
    while (!mem_req[0]) @(mem_req);
    mem_serve(0);
    mem_req[0] = 1'b0;
  end

  initial forever begin
    while (!mem_req[1]) @(mem_req);
    mem_serve(1);
    mem_req[1] = 1'b0;
  end

  initial forever begin
    while (!mem_req[2]) @(mem_req);
    mem_serve(2);
    mem_req[2] = 1'b0;
  end

  bit step_req = 1'b0;
  int unsigned step_op;
  int unsigned step_hub;
  int unsigned step_value;
  string step_what;

  task automatic model_step(int unsigned op, int unsigned h, int unsigned value = 0,
                            string what = "");
    while (step_req) @(step_req);
    step_op = op;
    step_hub = h;
    step_value = value;
    step_what = what;
    step_req = 1'b1;
    while (step_req) @(step_req);
  endtask

  initial forever begin
    while (!step_req) @(step_req);
    case (step_op)
      STEP_PREDICT: predict_run(step_hub, step_value[0]);
      STEP_STARTED: mem_run_started(step_hub);
      STEP_COMPLETED: mem_run_completed(step_hub);
      STEP_STOPPED: mem_run_stopped(step_hub);
      STEP_EXPIRED: mem_run_expired(step_hub);
      STEP_OFF: mem_domain_off(step_hub);
      STEP_STOP_LATCHES: latches_after_stop(step_hub, step_value);
      default: check_latches(step_hub, step_what);
    endcase
    step_req = 1'b0;
  end

  // the run a wake request makes: bist, or a reload in boot mode 1
  task automatic predict_boot_step(int unsigned h);
    model_step(STEP_PREDICT, h, reg_boot_ctrl[h][BOOT_MODE_BIT]);
  endtask

  // power controllers by hub number, for the serving processes only

  task automatic serve_wake(int unsigned h, bit value);
    case (h)
      0: power0.set_wake(value);
      1: power1.set_wake(value);
      default: power2.set_wake(value);
    endcase
  endtask

  task automatic serve_good(int unsigned h, bit value);
    case (h)
      0: power0.set_power(value);
      1: power1.set_power(value);
      default: power2.set_power(value);
    endcase
    model_set_pwr_good(h, value);
  endtask

  task automatic serve_wait_ready(int unsigned h, longint unsigned timeout_cycles, output bit ok);
    case (h)
      0: power0.wait_ready(timeout_cycles, ok);
      1: power1.wait_ready(timeout_cycles, ok);
      default: power2.wait_ready(timeout_cycles, ok);
    endcase
  endtask

  task automatic serve_wait_phase(int unsigned h, int unsigned phase,
                                  longint unsigned timeout_cycles, output bit ok);
    case (h)
      0: power0.wait_phase(phase, timeout_cycles, ok);
      1: power1.wait_phase(phase, timeout_cycles, ok);
      default: power2.wait_phase(phase, timeout_cycles, ok);
    endcase
  endtask

  task automatic serve_cycles(int unsigned h, int unsigned n);
    case (h)
      0: power0.wait_cycles(n);
      1: power1.wait_cycles(n);
      default: power2.wait_cycles(n);
    endcase
  endtask

  task automatic mem_serve(int unsigned h);
    bit ok = 1'b1;
    case (mem_req_op[h])
      OP_WAKE: serve_wake(h, mem_req_flag[h]);
      OP_GOOD: serve_good(h, mem_req_flag[h]);
      OP_WAIT_READY: serve_wait_ready(h, mem_req_value[h], ok);
      OP_WAIT_PHASE: serve_wait_phase(h, mem_req_phase[h], mem_req_value[h], ok);
      OP_CYCLES: serve_cycles(h, mem_req_value[h]);
      OP_BOOT: serve_boot(h, mem_req_what[h]);
      OP_CHECK: serve_completed(h, mem_req_what[h]);
      OP_STOP: serve_stop(h, mem_req_phase[h], mem_req_value[h], mem_req_flag[h], mem_req_what[h]);
      OP_FALLS_RUN: serve_falls_run(h, mem_req_phase[h], mem_req_value[h], mem_req_flag[h], mem_req_what[h]);
      OP_FALLS_READY: serve_falls_ready(h, mem_req_flag[h], mem_req_what[h]);
      default: serve_sleep(h);
    endcase
    mem_req_ok[h] = ok;
  endtask

  // what the tests call

  task automatic power_wake(int unsigned h, bit value);
    mem_request(h, OP_WAKE, 0, 0, value);
  endtask

  task automatic power_good(int unsigned h, bit value);
    mem_request(h, OP_GOOD, 0, 0, value);
  endtask

  task automatic power_wait_ready(int unsigned h, longint unsigned timeout_cycles, output bit ok);
    mem_request(h, OP_WAIT_READY, timeout_cycles);
    ok = mem_req_ok[h];
  endtask

  task automatic power_wait_phase(int unsigned h, int unsigned phase,
                                  longint unsigned timeout_cycles, output bit ok);
    mem_request(h, OP_WAIT_PHASE, timeout_cycles, phase);
    ok = mem_req_ok[h];
  endtask

  task automatic power_cycles(int unsigned h, int unsigned n);
    mem_request(h, OP_CYCLES, n);
  endtask

  task automatic mem_boot(int unsigned h, string what);
    mem_request(h, OP_BOOT, 0, 0, 1'b0, what);
  endtask

  task automatic check_completed(int unsigned h, string what);
    mem_request(h, OP_CHECK, 0, 0, 1'b0, what);
  endtask

  task automatic mem_stop_in_phase(int unsigned h, int unsigned phase, int unsigned delay,
                                   bit by_power, string what);
    mem_request(h, OP_STOP, delay, phase, by_power, what);
  endtask

  task automatic mem_sleep(int unsigned h);
    mem_request(h, OP_SLEEP);
  endtask

  task automatic mem_falls_in_phase(int unsigned h, int unsigned phase, int unsigned delay,
                                    bit good_first, string what);
    mem_request(h, OP_FALLS_RUN, delay, phase, good_first, what);
  endtask

  task automatic mem_falls_ready(int unsigned h, bit good_first, string what);
    mem_request(h, OP_FALLS_READY, 0, 0, good_first, what);
  endtask

  function automatic void power_rerun_start(int unsigned h);
    case (h)
      0: power0.rerun_start();
      1: power1.rerun_start();
      default: power2.rerun_start();
    endcase
  endfunction

  function automatic longint unsigned power_boot_cycles(int unsigned h);
    case (h)
      0: return power0.boot_cycles;
      1: return power1.boot_cycles;
      default: return power2.boot_cycles;
    endcase
  endfunction

  function automatic longint unsigned power_wake_cycle(int unsigned h);
    case (h)
      0: return power0.wake_cycle;
      1: return power1.wake_cycle;
      default: return power2.wake_cycle;
    endcase
  endfunction

  function automatic longint unsigned power_last_select(int unsigned h);
    case (h)
      0: return power0.last_select_cycle;
      1: return power1.last_select_cycle;
      default: return power2.last_select_cycle;
    endcase
  endfunction

  function automatic int unsigned power_updates(int unsigned h);
    case (h)
      0: return power0.updates;
      1: return power1.updates;
      default: return power2.updates;
    endcase
  endfunction

  function automatic longint unsigned power_selects(int unsigned h);
    case (h)
      0: return power0.select_cycles;
      1: return power1.select_cycles;
      default: return power2.select_cycles;
    endcase
  endfunction

  function automatic int unsigned power_phase(int unsigned h);
    case (h)
      0: return power0.phase;
      1: return power1.phase;
      default: return power2.phase;
    endcase
  endfunction

  function automatic longint unsigned power_cycle(int unsigned h);
    case (h)
      0: return power0.cycle;
      1: return power1.cycle;
      default: return power2.cycle;
    endcase
  endfunction

  function automatic bit power_ready_seen(int unsigned h);
    case (h)
      0: return power0.ready_seen;
      1: return power1.ready_seen;
      default: return power2.ready_seen;
    endcase
  endfunction

  // set up and checks

  function automatic void mem_setup();
    for (int h = 0; h < NUM_HUBS; h++) begin
      mem_clear_faults(h);
      mem_reset_view(h);
    end
  endfunction

  function automatic string state_name(logic [2:0] state);
    case (state)
      ST_NOT_RUN: return "NOT_RUN";
      ST_PASS: return "PASS";
      ST_ALLOCATED: return "ALLOCATED";
      ST_REPAIRED: return "REPAIRED";
      ST_UNREPAIRABLE: return "UNREPAIRABLE";
      default: return $sformatf("%b", state);
    endcase
  endfunction

  // the test's own intent against the model, so a fault list that misses its case is caught
  function automatic void expect_plan(int unsigned h, int unsigned m, logic [2:0] state,
                                      int row = -1);
    if (exp_state[h][m] !== state || (row >= 0 && exp_row[h][m] !== 16'(row))) begin
      fail($sformatf("hub %0d mem %0d: model predicts %s row %0h, the test planned %s row %0d", h,
                     m, state_name(exp_state[h][m]), exp_row[h][m], state_name(state), row));
    end
  endfunction

  function automatic void check_mem_errors(int unsigned h);
    if (mem_error_count[h] != 0) begin
      fail($sformatf("hub %0d: %0d memory side errors, first: %s", h, mem_error_count[h],
                     mem_first_error[h]));
      mem_error_count[h] = 0;
    end
  endfunction

  task automatic check_mem_registers(int unsigned h, string what);
    for (int m = 0; m < mem_count(h); m++) begin
      apb_check_read(h, REG_LIVE0 + m, $sformatf("LIVE[%0d] %s", m, what));
      apb_check_read(h, REG_RECORD0 + m, $sformatf("RECORD[%0d] %s", m, what));
    end
    apb_check_read(h, REG_IRQ_STATUS, {"IRQ_STATUS ", what});
    apb_check_read(h, REG_SEQ_STATUS, {"SEQ_STATUS ", what});
  endtask

  function automatic void check_latches(int unsigned h, string what);
    for (int m = 0; m < mem_count(h); m++) begin
      logic expect_en = exp_latch_en[h][m];
      if (expect_en !== 1'bx && latch_en[h][m] !== expect_en) begin
        fail($sformatf("hub %0d mem %0d %s: repair latch enable %b, expected %b", h, m, what,
                       latch_en[h][m], expect_en));
      end else if (expect_en === 1'b1 && exp_latch_row[h][m] !== 16'hxxxx &&
                   latch_row[h][m] !== exp_latch_row[h][m]) begin
        fail($sformatf("hub %0d mem %0d %s: repair latch row %0d, expected %0d", h, m, what,
                       latch_row[h][m], exp_latch_row[h][m]));
      end
    end
  endfunction

  // the run that the model predicted has raised memory ready
  task automatic serve_completed(int unsigned h, string what);
    longint unsigned cycles = power_boot_cycles(h);
    model_step(STEP_COMPLETED, h);
    check_mem_registers(h, what);
    model_step(STEP_LATCHES, h, 0, what);
    if (power_updates(h) != exp_updates[h]) begin
      fail($sformatf("hub %0d %s: %0d repair update pulses, expected %0d", h, what,
                     power_updates(h), exp_updates[h]));
    end
    if (!exp_bist[h] && power_selects(h) != 0) begin
      fail($sformatf("hub %0d %s: test bus selected in %0d cycles of a run without march", h,
                     what, power_selects(h)));
    end
    if (exp_bist[h]) begin
      $display("boot: hub %0d %s: %0d cycles from wake to memory ready (hub 1 rule applied: %0d)",
               h, what, cycles, boot_bound(h));
    end else if (exp_reload_ok[h]) begin
      $display("boot: hub %0d %s: reload in %0d cycles, chain of %0d bits", h, what, cycles,
               chain_length(h));
    end else begin
      $display("boot: hub %0d %s: run ended without a march after %0d cycles", h, what, cycles);
    end
    if (h == 1 && exp_bist[h] && !exp_reload[h] && reset_program(h) && cycles > HUB1_BOOT_LIMIT)
    begin
      fail($sformatf("hub 1 %s: %0d cycles from wake to memory ready, limit %0d", what, cycles,
                     HUB1_BOOT_LIMIT));
    end
    check_mem_errors(h);
  endtask

  // one boot from a rising wake request, predicted and checked
  task automatic serve_boot(int unsigned h, string what);
    bit ok;
    predict_boot_step(h);
    model_step(STEP_STARTED, h);
    serve_wake(h, 1'b1);
    serve_wait_ready(h, 3 * boot_bound(h) + 20_000, ok);
    if (!ok) begin
      fail($sformatf("hub %0d %s: no memory ready", h, what));
      check_mem_errors(h);
      return;
    end
    serve_completed(h, what);
  endtask

  // wake request dropped with memory ready
  task automatic serve_sleep(int unsigned h);
    serve_wake(h, 1'b0);
    serve_cycles(h, 2 * ABORT_CYCLES);
    model_step(STEP_OFF, h);
    apb_check_read(h, REG_SEQ_STATUS, "SEQ_STATUS after the wake request fell");
    check_mem_errors(h);
  endtask

  task automatic clear_irq(int unsigned h);
    apb_check_write(h, REG_IRQ_STATUS, 32'h0000_000f, "IRQ_STATUS clear");
  endtask

  task automatic boot_ctrl_write(int unsigned h, logic [31:0] value, string what);
    apb_check_write(h, REG_BOOT_CTRL, value, {"BOOT_CTRL ", what});
  endtask

  function automatic logic [31:0] record_word(logic [2:0] state, int unsigned row);
    return {16'(row), 13'd0, state};
  endfunction

  // power-off in a phase of a bist run: quiet within 64 cycles, unfinished instances NOT_RUN
  task automatic serve_stop(int unsigned h, int unsigned phase, int unsigned delay, bit by_power,
                            string what);
    bit ok;
    int unsigned updates_before;
    predict_boot_step(h);
    model_step(STEP_STARTED, h);
    serve_wake(h, 1'b1);
    serve_wait_phase(h, phase, 3 * boot_bound(h), ok);
    if (!ok) begin
      fail($sformatf("hub %0d %s: phase %0d never reached (at %0d)", h, what, phase,
                     power_phase(h)));
      return;
    end
    serve_cycles(h, delay);
    if (power_phase(h) != phase) fail($sformatf("hub %0d %s: phase left before the stop", h, what));
    updates_before = power_updates(h);
    if (by_power) serve_good(h, 1'b0);
    else serve_wake(h, 1'b0);
    serve_cycles(h, 4 * ABORT_CYCLES);
    model_step(STEP_STOPPED, h, phase);
    check_mem_registers(h, {what, " after the stop"});
    if (power_updates(h) != updates_before) begin
      fail($sformatf("hub %0d %s: %0d update pulses after the stop", h, what,
                     power_updates(h) - updates_before));
    end
    model_step(STEP_STOP_LATCHES, h, power_updates(h));
    model_step(STEP_LATCHES, h, 0, {what, " after the stop"});
    if (by_power) begin
      serve_wake(h, 1'b0);
      serve_good(h, 1'b1);
    end
    serve_cycles(h, 16);
    check_mem_errors(h);
  endtask

  // Both falls are driven from this one process, so that the second comes exactly one hub edge
  // after the first. Two requests to the serving process give no such bound.
  task automatic serve_falls(int unsigned h, bit good_first, string what);
    longint unsigned first_cycle;
    if (good_first) serve_good(h, 1'b0);
    else serve_wake(h, 1'b0);
    first_cycle = power_cycle(h);
    if (good_first) serve_wake(h, 1'b0);
    else serve_good(h, 1'b0);
    if (power_cycle(h) != first_cycle + 1)
      fail($sformatf("hub %0d %s: power inputs fell %0d cycles apart", h, what,
                     power_cycle(h) - first_cycle));
  endtask

  function automatic void check_falls_pins(int unsigned h, int unsigned updates_before,
                                           string what);
    if (pwr_good[h] !== 1'b0 || wake_req[h] !== 1'b0)
      fail($sformatf("hub %0d %s: i_pwr_good %b i_wake_req %b after the falls", h, what,
                     pwr_good[h], wake_req[h]));
    if (mem_ready[h] !== 1'b0 || wake_ack[h] !== 1'b0)
      fail($sformatf("hub %0d %s: o_mem_ready %b o_wake_ack %b after the falls", h, what,
                     mem_ready[h], wake_ack[h]));
    if (power_updates(h) != updates_before)
      fail($sformatf("hub %0d %s: %0d update pulses after the falls", h, what,
                     power_updates(h) - updates_before));
  endfunction

  // both power inputs fall in a phase of a bist run
  task automatic serve_falls_run(int unsigned h, int unsigned phase, int unsigned delay,
                                 bit good_first, string what);
    bit ok;
    int unsigned updates_before;
    predict_boot_step(h);
    model_step(STEP_STARTED, h);
    serve_wake(h, 1'b1);
    serve_wait_phase(h, phase, 3 * boot_bound(h), ok);
    if (!ok) begin
      fail($sformatf("hub %0d %s: phase %0d never reached (at %0d)", h, what, phase,
                     power_phase(h)));
      return;
    end
    serve_cycles(h, delay);
    if (power_phase(h) != phase)
      fail($sformatf("hub %0d %s: phase left before the falls", h, what));
    updates_before = power_updates(h);
    serve_falls(h, good_first, what);
    serve_cycles(h, 4 * ABORT_CYCLES);
    model_step(STEP_STOPPED, h);
    check_falls_pins(h, updates_before, what);
    check_mem_registers(h, {what, " after the falls"});
    model_step(STEP_STOP_LATCHES, h, power_updates(h));
    model_step(STEP_LATCHES, h, 0, {what, " after the falls"});
    serve_good(h, 1'b1);
    serve_cycles(h, 16);
    check_mem_errors(h);
  endtask

  // both power inputs fall with memory ready: live states, record and latches stay
  task automatic serve_falls_ready(int unsigned h, bit good_first, string what);
    int unsigned updates_before = power_updates(h);
    if (mem_ready[h] !== 1'b1 || wake_ack[h] !== 1'b1)
      fail($sformatf("hub %0d %s: o_mem_ready %b o_wake_ack %b before the falls", h, what,
                     mem_ready[h], wake_ack[h]));
    serve_falls(h, good_first, what);
    serve_cycles(h, 4 * ABORT_CYCLES);
    model_step(STEP_OFF, h);
    check_falls_pins(h, updates_before, what);
    check_mem_registers(h, {what, " after the falls"});
    model_step(STEP_LATCHES, h, 0, {what, " after the falls"});
    serve_good(h, 1'b1);
    serve_cycles(h, 16);
    check_mem_errors(h);
  endtask

  // fault sets

  // hub 1: one repairable fault of each kind, two rows, the spare row and a clean instance
  function automatic void faults_hub1_mixed();
    mem_add_stuck(1, 0, 17, 1, 3, 1'b0);
    mem_add_stuck(1, 1, 300, 0, 31, 1'b1);
    mem_add_transition(1, 1, 300, 2, 5, 1'b1);
    mem_add_transition(1, 2, 511, 3, 0, 1'b0);
    mem_add_coupling(1, 3, 1'b1, 42, 2, 2, 1'b1, 42, 2, 9, 1'b0);
    mem_add_coupling(1, 4, 1'b0, 100, 0, 0, 1'b0, 101, 0, 0, 1'b1);
    mem_add_stuck(1, 5, 5, 0, 0, 1'b0);
    mem_add_stuck(1, 5, 400, 3, 7, 1'b1);
    mem_add_stuck(1, 6, 7, 2, 4, 1'b1);
    mem_add_stuck(1, 6, mem_rows(1, 6), 2, 11, 1'b0);
  endfunction

  function automatic void plan_hub1_mixed();
    expect_plan(1, 0, ST_REPAIRED, 17);
    expect_plan(1, 1, ST_REPAIRED, 300);
    expect_plan(1, 2, ST_REPAIRED, 511);
    expect_plan(1, 3, ST_REPAIRED, 42);
    expect_plan(1, 4, ST_REPAIRED, 101);
    expect_plan(1, 5, ST_UNREPAIRABLE);
    expect_plan(1, 6, ST_UNREPAIRABLE);
    expect_plan(1, 7, ST_PASS);
  endfunction

  // hub 0: several faults in one row of instance 0, two rows in instance 1
  function automatic void faults_hub0_rows();
    mem_add_stuck(0, 0, 64, 0, 0, 1'b1);
    mem_add_stuck(0, 0, 64, 3, 31, 1'b0);
    mem_add_transition(0, 0, 64, 1, 12, 1'b0);
    mem_add_coupling(0, 0, 1'b1, 64, 2, 4, 1'b0, 64, 2, 5, 1'b0);
    mem_add_coupling(0, 0, 1'b0, 64, 1, 20, 1'b1, 64, 3, 20, 1'b0);
    mem_add_stuck(0, 1, 2, 0, 1, 1'b1);
    mem_add_coupling(0, 1, 1'b1, 40, 0, 3, 1'b1, 41, 0, 3, 1'b0);
  endfunction

  // hub 2: spare row faults with and without a repair, a coupling inside the spare row
  function automatic void faults_hub2_spare();
    mem_add_stuck(2, 0, 10, 1, 1, 1'b1);
    mem_add_stuck(2, 0, mem_rows(2, 0), 1, 30, 1'b1);
    mem_add_stuck(2, 1, mem_rows(2, 1), 0, 0, 1'b0);
    mem_add_transition(2, 2, 200, 0, 16, 1'b1);
    mem_add_coupling(2, 2, 1'b1, mem_rows(2, 2), 0, 1, 1'b1, mem_rows(2, 2), 3, 1, 1'b0);
    mem_add_coupling(2, 3, 1'b0, 20, 3, 8, 1'b1, 19, 3, 8, 1'b0);
  endfunction

  function automatic void plan_hub2_spare();
    expect_plan(2, 0, ST_UNREPAIRABLE);
    expect_plan(2, 1, ST_PASS);
    expect_plan(2, 2, ST_UNREPAIRABLE);
    expect_plan(2, 3, ST_REPAIRED, 19);
  endfunction

  // tests

  // three hubs of different sizes boot together, hub 1 with mixed faults
  task automatic test_mem_boot_three();
    mem_setup();
    faults_hub0_rows();
    faults_hub1_mixed();
    faults_hub2_spare();
    fork
      mem_boot(0, "three hubs");
      mem_boot(1, "three hubs, mixed faults");
      mem_boot(2, "three hubs");
    join
    expect_plan(0, 0, ST_REPAIRED, 64);
    expect_plan(0, 1, ST_UNREPAIRABLE);
    plan_hub1_mixed();
    plan_hub2_spare();
  endtask

  task automatic test_mem_boot_clean();
    mem_setup();
    mem_boot(1, "no fault");
    for (int m = 0; m < HUB1_MEMS; m++) expect_plan(1, m, ST_PASS);
  endtask

  // repairs in every instance but `spared`, one fault kind after another
  task automatic boot_hub1_repairs(int unsigned spared, string what);
    mem_setup();
    for (int m = 0; m < HUB1_MEMS; m++) begin
      int unsigned row = 37 * m + 3;
      if (m == spared) continue;
      case (m % 4)
        0: mem_add_stuck(1, m, row, m % 4, m, 1'b0);
        1: mem_add_stuck(1, m, row, m % 4, 31 - m, 1'b1);
        2: mem_add_transition(1, m, row, 1, m, m % 8 == 2);
        default: mem_add_coupling(1, m, 1'b1, row - 1, 0, 6, 1'b1, row, 0, 6, 1'b0);
      endcase
    end
    mem_boot(1, what);
    for (int m = 0; m < HUB1_MEMS; m++) begin
      if (m == spared) expect_plan(1, m, ST_PASS);
      else expect_plan(1, m, ST_REPAIRED, 37 * m + 3);
    end
  endtask

  task automatic test_mem_boot_all8();
    boot_hub1_repairs(HUB1_MEMS, "eight repairs");
  endtask

  task automatic test_mem_boot_seven();
    boot_hub1_repairs(5, "seven repairs");
  endtask

  task automatic test_mem_row_faults();
    mem_setup();
    faults_hub0_rows();
    mem_boot(0, "several faults in one row, two rows");
    expect_plan(0, 0, ST_REPAIRED, 64);
    expect_plan(0, 1, ST_UNREPAIRABLE);
  endtask

  task automatic test_mem_two_rows();
    mem_setup();
    mem_add_stuck(2, 0, 0, 0, 0, 1'b1);
    mem_add_stuck(2, 0, 255, 3, 31, 1'b1);
    mem_add_coupling(2, 1, 1'b0, 50, 2, 2, 1'b1, 51, 2, 2, 1'b1);
    mem_add_transition(2, 1, 90, 0, 0, 1'b1);
    mem_add_coupling(2, 2, 1'b1, 128, 0, 0, 1'b0, 127, 3, 31, 1'b0);
    mem_boot(2, "faults in two rows");
    expect_plan(2, 0, ST_UNREPAIRABLE);
    expect_plan(2, 1, ST_UNREPAIRABLE);
    expect_plan(2, 2, ST_REPAIRED, 127);
    expect_plan(2, 3, ST_PASS);
  endtask

  task automatic test_mem_spare_fault();
    mem_setup();
    faults_hub2_spare();
    mem_boot(2, "spare row faults");
    plan_hub2_spare();
  endtask

  // both backgrounds; a coupling inside a word that only the checkerboard finds
  task automatic test_mem_checker();
    mem_setup();
    boot_ctrl_write(0, 32'h0000_1430, "both backgrounds");
    mem_add_coupling(0, 0, 1'b0, 9, 1, 0, 1'b1, 9, 1, 1, 1'b1);
    mem_add_coupling(0, 1, 1'b0, 33, 2, 6, 1'b1, 33, 2, 7, 1'b1);
    mem_add_stuck(0, 1, 60, 0, 2, 1'b1);
    mem_boot(0, "both backgrounds");
    expect_plan(0, 0, ST_REPAIRED, 9);
    expect_plan(0, 1, ST_UNREPAIRABLE);
    mem_sleep(0);
    clear_irq(0);
    boot_ctrl_write(0, 32'h0000_1410, "solid background");
    mem_boot(0, "solid background");
    expect_plan(0, 0, ST_PASS);
    expect_plan(0, 1, ST_REPAIRED, 60);
  endtask

  task automatic test_mem_off_first();
    mem_setup();
    faults_hub2_spare();
    mem_stop_in_phase(2, PHASE_FIRST, 3000, 1'b0, "wake request off in the first pass");
    mem_boot(2, "boot after the first pass was stopped");
    plan_hub2_spare();
  endtask

  task automatic test_mem_off_chain();
    mem_setup();
    faults_hub0_rows();
    mem_stop_in_phase(0, PHASE_REPAIR, 6, 1'b1, "power good off in the repair chain");
    mem_boot(0, "boot after the chain was stopped");
    mem_sleep(0);
    mem_stop_in_phase(0, PHASE_REPAIR, 20, 1'b0, "wake request off in the repair chain");
    mem_boot(0, "boot after the chain was stopped again");
  endtask

  task automatic test_mem_off_rerun();
    mem_setup();
    faults_hub2_spare();
    mem_stop_in_phase(2, PHASE_RERUN, 2000, 1'b0, "wake request off in the re-run");
    mem_boot(2, "boot after the re-run was stopped");
    plan_hub2_spare();
    mem_sleep(2);
    mem_stop_in_phase(2, PHASE_RERUN, 100, 1'b1, "power good off in the re-run");
  endtask

  // expiry in the first pass: the same stop, unfinished instances UNREPAIRABLE with a timeout
  task automatic test_mem_watchdog();
    localparam int unsigned EXPONENT = 12;
    bit ok;
    longint unsigned wake_at;
    mem_setup();
    mem_add_stuck(2, 0, 100, 0, 3, 1'b1);
    mem_add_transition(2, 3, 5, 2, 9, 1'b0);
    boot_ctrl_write(2, 32'h0000_0010 | (EXPONENT << BOOT_WDOG_LSB), "short watchdog");
    predict_boot_step(2);
    model_step(STEP_STARTED, 2);
    power_wake(2, 1'b1);
    wake_at = power_wake_cycle(2);
    power_wait_ready(2, (1 << EXPONENT) + 2000, ok);
    if (!ok) begin
      fail("hub 2: no memory ready after the watchdog expiry");
      return;
    end
    $display("watchdog: hub 2 memory ready %0d cycles after wake, exponent %0d",
             power_boot_cycles(2), EXPONENT);
    if (power_boot_cycles(2) < (1 << EXPONENT))
      fail($sformatf("hub 2: memory ready after %0d cycles, before the watchdog of %0d",
                     power_boot_cycles(2), 1 << EXPONENT));
    if (power_last_select(2) > wake_at + (1 << EXPONENT) + ABORT_CYCLES + 16)
      fail($sformatf("hub 2: test bus selected %0d cycles after wake, past the expiry stop",
                     power_last_select(2) - wake_at));
    if (power_updates(2) != 1)
      fail($sformatf("hub 2: %0d update pulses in a run stopped in the first pass",
                     power_updates(2)));
    model_step(STEP_EXPIRED, 2);
    check_mem_registers(2, "after the watchdog expiry");
    check_mem_errors(2);
    mem_sleep(2);
    clear_irq(2);
    boot_ctrl_write(2, 32'h0000_1410, "reset watchdog");
    mem_boot(2, "boot after the watchdog expiry");
    expect_plan(2, 0, ST_REPAIRED, 100);
    expect_plan(2, 3, ST_REPAIRED, 5);
  endtask

  // DR5 commit part by the watchdog: a firmware run expires while a 4,096-bit commit shifts
  task automatic test_mem_watchdog_commit();
    localparam int unsigned HUB = 2;
    localparam int unsigned EXPONENT = 11;
    int unsigned seg = pick_segment(HUB, 4096, 0);
    int unsigned updates_before;
    longint unsigned expiry;
    bit ok;
    mem_setup();
    mem_boot(HUB, "boot before the commit");
    clear_irq(HUB);
    load_for(HUB, 0, 4096, "watchdog commit");
    sh_drain("watchdog commit loads");
    updates_before = seg_updates_hw(HUB, seg);
    commit_now(HUB, seg, 0, 1'b1, 4096, "watchdog commit");
    sh_drain("watchdog commit");
    wait_shifting(HUB, 100);
    if (!seg_active[HUB]) begin
      fail("watchdog commit: commit not shifting");
      return;
    end

    // firmware run with a watchdog far shorter than the run
    power_rerun_start(HUB);
    model_step(STEP_PREDICT, HUB, 0);
    boot_ctrl_write(HUB, 32'h0000_0010 | (EXPONENT << BOOT_WDOG_LSB) | (32'd1 << BOOT_START_BIT),
                    "start bit with a short watchdog");
    model_step(STEP_STARTED, HUB);
    expiry = seg_hub_cycle[HUB] + (1 << EXPONENT);
    while (seg_hub_cycle[HUB] < expiry - 32 && seg_active[HUB]) @(posedge clk_ref);
    if (!seg_active[HUB]) begin
      fail("watchdog commit: commit ended before the watchdog expiry");
      return;
    end
    seg_stop_pending[HUB] = 1'b1;
    seg_stop_cycle[HUB] = expiry;
    wait_commit(HUB, "watchdog commit", 2000);
    $display("watchdog commit: segment interface quiet %0d hub cycles after the expiry",
             seg_stop_latency[HUB]);
    if (seg_updates_hw(HUB, seg) != updates_before)
      fail("watchdog commit: segment updated by a commit stopped by the watchdog");

    // the run ends as an expired one and the bank reads ABORTED
    power_wait_ready(HUB, 4000, ok);
    if (!ok) begin
      fail("watchdog commit: no memory ready after the watchdog expiry");
      return;
    end
    model_step(STEP_EXPIRED, HUB);
    check_mem_registers(HUB, "after the watchdog expiry in a commit");
    read_chunk(HUB, 0, 0, "watchdog commit aborted bank");
    sh_drain("watchdog commit");
    full_shift(HUB, seg, 1, 1'b1, 100, "watchdog commit other bank");
    shift_wrap_up("watchdog commit");
  endtask

  // hub 1 boots with three repairs, then commits into its own segments and passes one to hub 2
  task automatic test_mem_boot_shift();
    mem_setup();
    mem_add_stuck(1, 0, 17, 1, 3, 1'b0);
    mem_add_transition(1, 2, 511, 3, 0, 1'b0);
    mem_add_coupling(1, 3, 1'b1, 42, 2, 2, 1'b1, 42, 2, 9, 1'b0);
    mem_boot(1, "repairs before the shifts");
    for (int m = 0; m < HUB1_MEMS; m++) begin
      case (m)
        0: expect_plan(1, m, ST_REPAIRED, 17);
        2: expect_plan(1, m, ST_REPAIRED, 511);
        3: expect_plan(1, m, ST_REPAIRED, 42);
        default: expect_plan(1, m, ST_PASS);
      endcase
    end
    if (failed) return;

    full_shift(1, pick_segment(1, 257, 3), 0, 1'b1, 257, "hub 1 shift after the boot");
    full_shift(1, pick_segment(1, 4096, 0), 1, 1'b0, 4096, "hub 1 long shift after the boot");
    full_shift(2, pick_segment(2, 33, 3), 0, 1'b1, 33, "hub 2 shift through hub 1");
    shift_wrap_up("boot and shift");
    check_mem_registers(1, "after the shifts");
  endtask

  // a record written by firmware, then the record of a run
  task automatic test_mem_reload();
    mem_setup();
    mem_add_stuck(0, 0, 33, 2, 17, 1'b0);
    apb_check_write(0, REG_RECORD0, record_word(ST_REPAIRED, 33), "RECORD[0]");
    apb_check_write(0, REG_RECORD0 + 1, record_word(ST_UNREPAIRABLE, 12), "RECORD[1]");
    boot_ctrl_write(0, 32'h0000_1411, "reload");
    mem_boot(0, "reload of a firmware record");
    check_irq(0);
    mem_sleep(0);
    clear_irq(0);
    mem_add_stuck(0, 1, 63, 3, 0, 1'b1);
    boot_ctrl_write(0, 32'h0000_1410, "bist");
    mem_boot(0, "bist before a reload");
    expect_plan(0, 0, ST_REPAIRED, 33);
    expect_plan(0, 1, ST_REPAIRED, 63);
    mem_sleep(0);
    clear_irq(0);
    boot_ctrl_write(0, 32'h0000_1411, "reload");
    mem_boot(0, "reload of the run's record");
  endtask

  // invalid entries fall back to bist with no update pulse of the reload
  task automatic test_mem_reload_invalid();
    logic [31:0] records[3][2] = '{
        '{record_word(ST_REPAIRED, 33), record_word(ST_REPAIRED, 100)},
        '{record_word(ST_ALLOCATED, 5), record_word(ST_PASS, 0)},
        '{record_word(ST_PASS, 0), record_word(3'd6, 0)}
    };
    mem_setup();
    mem_add_stuck(0, 1, 7, 0, 0, 1'b0);
    for (int k = 0; k < 3; k++) begin
      apb_check_write(0, REG_RECORD0, records[k][0], "RECORD[0] invalid set");
      apb_check_write(0, REG_RECORD0 + 1, records[k][1], "RECORD[1] invalid set");
      boot_ctrl_write(0, 32'h0000_1411, "reload");
      mem_boot(0, $sformatf("reload of invalid record %0d", k));
      if (!exp_fallback[0]) fail($sformatf("model: record %0d is valid", k));
      expect_plan(0, 1, ST_REPAIRED, 7);
      mem_sleep(0);
      clear_irq(0);
    end
  endtask

  // the chain check of a reload fails once: nothing copied, bist follows
  task automatic test_mem_reload_chain();
    mem_setup();
    faults_hub2_spare();
    mem_boot(2, "bist before a reload");
    mem_sleep(2);
    clear_irq(2);
    boot_ctrl_write(2, 32'h0000_1411, "reload");
    mem_arm_chain_flip(2);
    mem_boot(2, "reload with a chain check failure");
    if (!exp_fallback[2] || !exp_chain_fail[2]) fail("model: reload chain check not failed");
    plan_hub2_spare();
    check_irq(2);
  endtask

  // a stuck chain return fails the clearing load, so every instance is UNREPAIRABLE
  task automatic test_mem_chain_broken();
    mem_setup();
    faults_hub0_rows();
    chain_stuck[0] = CHAIN_STUCK1;
    mem_boot(0, "chain return stuck at 1");
    expect_plan(0, 0, ST_UNREPAIRABLE);
    expect_plan(0, 1, ST_UNREPAIRABLE);
    mem_sleep(0);
    clear_irq(0);
    chain_stuck[0] = CHAIN_CLEAN;
    mem_boot(0, "chain mended");
    expect_plan(0, 0, ST_REPAIRED, 64);
  endtask

  // the start bit runs bist while memory is ready, and only then
  task automatic test_mem_start_bit();
    bit ok;
    longint unsigned selects;
    mem_setup();
    faults_hub2_spare();
    boot_ctrl_write(2, 32'h0000_1412, "start bit while the domain is off");
    power_cycles(2, 2000);
    if (power_selects(2) != 0 || mem_ready[2] !== 1'b0)
      fail("hub 2: the start bit began a run while the domain was off");
    mem_boot(2, "first boot");
    clear_irq(2);
    mem_add_stuck(2, 3, 60, 1, 1, 1'b0);
    power_rerun_start(2);
    model_step(STEP_PREDICT, 2, 0);
    boot_ctrl_write(2, 32'h0000_1413, "start bit with reload mode");
    model_step(STEP_STARTED, 2);
    power_cycles(2, 200);
    if (mem_ready[2] !== 1'b0) fail("hub 2: memory ready still high 200 cycles after the start bit");
    if (wake_ack[2] !== 1'b1) fail("hub 2: wake acknowledge low during a firmware run");
    apb_check_write(2, REG_BOOT_CTRL, 32'h0000_1412, "BOOT_CTRL start bit during a run");
    power_wait_ready(2, 3 * boot_bound(2), ok);
    if (!ok) begin
      fail("hub 2: no memory ready after the start bit");
      return;
    end
    check_completed(2, "firmware run");
    expect_plan(2, 3, ST_UNREPAIRABLE);
    selects = power_selects(2);
    power_cycles(2, 1000);
    if (power_selects(2) != selects) fail("hub 2: a second run followed the start bit");
  endtask

  // writes refused while the sequencer runs, accepted while it is idle
  task automatic test_mem_record_write();
    bit ok;
    mem_setup();
    faults_hub2_spare();
    predict_boot_step(2);
    model_step(STEP_STARTED, 2);
    power_wake(2, 1'b1);
    power_wait_phase(2, PHASE_FIRST, 10_000, ok);
    power_cycles(2, 500);
    expect_write(2, REG_RECORD0, record_word(ST_REPAIRED, 9), "RECORD during a run ");
    expect_write(2, REG_MARCH_LEN, 32'h2, "MARCH_LEN during a run ");
    apb_check_write(2, REG_RECORD0 + 3, record_word(ST_PASS, 0), "RECORD[3] during a run");
    apb_check_write(2, REG_BOOT_CTRL, 32'h0000_1411, "BOOT_CTRL during a run");
    apb_check_write(2, REG_MARCH_ELEM0, 32'h0, "MARCH_ELEM0 during a run");
    apb_check_write(2, REG_IRQ_ENABLE, 32'h0000_000f, "IRQ_ENABLE during a run");
    expect_read(2, REG_SEQ_STATUS, "SEQ_STATUS during a run ");
    expect_read(2, REG_RECORD0, "RECORD during a run ");
    power_wait_ready(2, 3 * boot_bound(2), ok);
    if (!ok) begin
      fail("hub 2: no memory ready");
      return;
    end
    check_completed(2, "run with refused writes");
    plan_hub2_spare();
    check_irq(2);
    expect_write(2, REG_RECORD0 + 1, record_word(ST_REPAIRED, 44), "RECORD while idle ");
    apb_check_write(2, REG_RECORD0 + 2, 32'hffff_fffb, "RECORD[2] while idle");
    apb_check_read(2, REG_RECORD0 + 2, "RECORD[2] written while idle");
    expect_read(2, REG_RECORD0 + 1, "RECORD written while idle ");
    mem_sleep(2);
    apb_check_write(2, REG_RECORD0 + 3, record_word(ST_UNREPAIRABLE, 1), "RECORD[3] while off");
    apb_check_read(2, REG_RECORD0 + 3, "RECORD[3] written while off");
  endtask

  // a hub reset in the middle of the first pass, with an apb read in the first cycle after it
  task automatic test_mem_reset_bist();
    logic [31:0] data;
    bit err;
    bit ok;
    int unsigned waits;
    mem_setup();
    faults_hub0_rows();
    predict_boot_step(0);
    model_step(STEP_STARTED, 0);
    power_wake(0, 1'b1);
    power_wait_phase(0, PHASE_FIRST, 10_000, ok);
    power_cycles(0, 1500);
    reset_hub_begin(0);
    repeat (20) hub_edge(0);
    reset_hub_end(0);
    mem_reset_view(0);
    apb_xfer(0, 1'b0, 12'(REG_LIVE0 << 2), '0, data, err, waits, 1'b1);
    if (data[4:0] !== 5'd0 || err || waits != 1)
      fail($sformatf("hub 0: LIVE[0] in the first cycle after reset %08h err %0d waits %0d", data,
                     err, waits));
    power_rerun_start(0);
    predict_boot_step(0);
    model_step(STEP_STARTED, 0);
    power_wait_ready(0, 3 * boot_bound(0), ok);
    if (!ok) fail("hub 0: no memory ready after a reset in mid-run");
    else check_completed(0, "boot after a reset in mid-run");
    expect_plan(0, 0, ST_REPAIRED, 64);
    wait_links_after_reset(0, ok);
    for (int k = 0; k < NUM_HUBS; k++) expect_ping(k);
  endtask

  // wake held through a reset: apb in the first cycle, the first packets during the run
  task automatic test_mem_first_cycle();
    logic [31:0] data;
    bit err;
    bit ok;
    int unsigned waits;
    mem_setup();
    faults_hub2_spare();
    reset_hub_begin(2);
    repeat (NEIGHBOUR_RESET_CYCLES) hub_edge(2);
    power_wake(2, 1'b1);
    reset_hub_end(2);
    mem_reset_view(2);
    apb_xfer(2, 1'b0, 12'(REG_RECORD0 << 2), '0, data, err, waits, 1'b1);
    if (data !== 32'h0 || err || waits != 1)
      fail($sformatf("hub 2: RECORD[0] in the first cycle after reset %08h err %0d waits %0d",
                     data, err, waits));
    power_rerun_start(2);
    predict_boot_step(2);
    model_step(STEP_STARTED, 2);
    wait_links_after_reset(2, ok);
    if (mem_ready[2] !== 1'b0) fail("hub 2: run over before the links were up");
    expect_read(2, REG_SEQ_STATUS, "SEQ_STATUS first packet ");
    expect_write(2, REG_RECORD0, record_word(ST_PASS, 0), "RECORD first packet ");
    power_wait_ready(2, 3 * boot_bound(2), ok);
    if (!ok) fail("hub 2: no memory ready after reset with the wake request held");
    else check_completed(2, "boot with the wake request held through reset");
    plan_hub2_spare();
  endtask

  // resets of one hub with its domain awake, and a one-cycle reset inside a boot

  localparam int unsigned AWAKE_RESET_OFFSET = 300;
  localparam int unsigned AWAKE_RESENDS = 3;
  localparam int unsigned MID_BOOT_CYCLES = 500;

  // hub 1 gets a single stuck-at cell, so that each of its runs repairs one instance
  function automatic void faults_reset(int unsigned h);
    case (h)
      0: faults_hub0_rows();
      1: mem_add_stuck(1, 3, 77, 1, 4, 1'b1);
      default: faults_hub2_spare();
    endcase
  endfunction

  function automatic void plan_reset(int unsigned h);
    case (h)
      0: begin
        expect_plan(0, 0, ST_REPAIRED, 64);
        expect_plan(0, 1, ST_UNREPAIRABLE);
      end
      1: begin
        for (int m = 0; m < HUB1_MEMS; m++) if (m != 3) expect_plan(1, m, ST_PASS);
        expect_plan(1, 3, ST_REPAIRED, 77);
      end
      default: plan_hub2_spare();
    endcase
  endfunction

  // an instance whose record holds a repair after the boot
  function automatic int unsigned repaired_instance(int unsigned h);
    return (h == 0) ? 0 : 3;
  endfunction

  function automatic int unsigned starts_into(int unsigned h);
    case (h)
      0: return mon_cmd.n_start;
      1: return mon_dn0.n_start;
      default: return mon_dn1.n_start;
    endcase
  endfunction

  function automatic bit no_route_from(word_t got[$], word_t cmd[$], int unsigned dest,
                                       int unsigned hub);
    return got.size() == 1 && got[0][31:28] == cfg_hub_id[hub] &&
        got[0][27:24] == RSP_NO_ROUTE && got[0][19:12] == hdr_seq(cmd[0]) &&
        got[0][11:0] == dest - hub;
  endfunction

  // the pins just after a reset edge
  function automatic void check_reset_outputs(int unsigned h, string what);
    logic [1:0] wires;
    logic [63:0] chain_in;
    case (h)
      0: wires = {up0_tx, dn0_tx};
      1: wires = {up1_tx, dn1_tx};
      default: wires = {up2_tx, dn2_tx};
    endcase
    if (wires !== 2'b00) fail($sformatf("hub %0d %s: send wires %b after the reset edge", h, what,
                                        wires));
    if ({any_tb_sel[h], tb_we[h], rep_shift[h], rep_update[h], any_seg_sel[h], seg_capture[h],
         seg_shift[h], seg_update[h]} !== 8'h00)
      fail($sformatf("hub %0d %s: a select, enable, shift, capture or update not low after the reset edge",
                     h, what));
    if ({mem_ready[h], wake_ack[h], irq[h], pready[h]} !== 4'b0000)
      fail($sformatf("hub %0d %s: o_mem_ready %b o_wake_ack %b o_irq %b o_pready %b after the reset edge",
                     h, what, mem_ready[h], wake_ack[h], irq[h], pready[h]));
    if (h >= FIRST_LBIST_HUB) begin
      chain_in = (h == 1) ? 64'(chain_si1) : 64'(chain_si2);
      if ({lbist_test_mode[h], lbist_scan_en[h], lbist_clk_en[h], lbist_ctl_tdo[h],
           lbist_dat_tdo[h]} !== 5'b00000 || chain_in !== '0 || lbist_dat_busy[h] !== 1'b1)
        fail($sformatf("companion of hub %0d %s: an output not at its reset value after the reset edge",
                       h, what));
    end
  endfunction

  // hub h held low for exactly `edges` rising edges of its clock, an apb read in the first cycle
  // after, and the run that the wake request, still high, starts
  task automatic reset_for_edges(int unsigned h, int unsigned edges, string what);
    logic [11:0] addr = 12'((REG_RECORD0 + repaired_instance(h)) << 2);
    logic [31:0] data;
    logic [31:0] expect_data;
    logic [31:0] mask;
    bit err;
    bit expect_err;
    int unsigned waits;
    reset_hub_begin(h);
    repeat (edges - 1) hub_edge(h);
    fork
      begin
        hub_edge(h, 0.08);
        check_reset_outputs(h, what);
      end
    join_none
    reset_hub_end(h);

    // a neighbour can still be sending when so short a reset ends, so the hub's own error
    // counters and link interrupt are not predicted
    model_counters_unknown(h);
    mem_reset_view(h);
    expect_err = model_apb_read(h, addr, expect_data, mask);
    apb_xfer(h, 1'b0, addr, '0, data, err, waits, 1'b1);
    if (err !== expect_err || ((data ^ expect_data) & mask) != 0 || $isunknown(data & mask) ||
        waits != 1)
      fail($sformatf("hub %0d %s: RECORD[%0d] in the first cycle after reset %08h err %0d waits %0d, expected %08h",
                     h, what, repaired_instance(h), data, err, waits, expect_data));
    power_rerun_start(h);
    predict_boot_step(h);
    model_step(STEP_STARTED, h);
  endtask

  // reset of an awake hub while reads to it and through it are on the wires; the reads that the
  // reset cut or that met a link down are sent again once every link is up
  task automatic reset_awake(int unsigned h, int unsigned edges, string what);
    word_t cmd[NUM_HUBS][$];
    bit pending[NUM_HUBS];
    word_t got_words[$];
    word_t expect_words[$];
    int unsigned status;
    int unsigned starts = starts_into(h);
    int unsigned waited = 0;
    int unsigned answered = 0;
    int unsigned no_routes = 0;
    int unsigned resent = 0;
    bit got;
    bit ok;
    string reason;
    if (mem_ready[h] !== 1'b1 || wake_ack[h] !== 1'b1)
      fail($sformatf("hub %0d %s: o_mem_ready %b o_wake_ack %b before the reset", h, what,
                     mem_ready[h], wake_ack[h]));

    // farthest hub first, so that the first packet into hub h is for it or goes through it
    for (int k = LAST_HUB; k >= 0; k--) begin
      read_cmd(cmd[k], k, (k == h) ? REG_ID : REG_IRQ_ENABLE, 8'h70 + 8 * edges + k);
      pending[k] = 1'b1;
      send(cmd[k]);
    end
    while (starts_into(h) == starts && waited < 4000) begin
      @(posedge clk_ref);
      waited++;
    end
    if (waited >= 4000) fail($sformatf("hub %0d %s: no START toward the hub", h, what));
    ref_cycles(AWAKE_RESET_OFFSET);
    apb_check_read(h, REG_SEQ_STATUS, {"SEQ_STATUS before ", what});
    reset_for_edges(h, edges, what);

    for (int round = 0; round <= AWAKE_RESENDS; round++) begin
      bit any = 1'b0;
      for (int k = 0; k < NUM_HUBS; k++) any |= pending[k];
      if (round > 0 && !any) break;
      if (round > 0) begin
        for (int k = LAST_HUB; k >= 0; k--) begin
          if (pending[k]) begin
            send(cmd[k]);
            resent++;
          end
        end
      end

      // answers, NO_ROUTE from hub h or the hub before it while their link is down, or none
      forever begin
        bit matched = 1'b0;
        any = 1'b0;
        for (int k = 0; k < NUM_HUBS; k++) any |= pending[k];
        if (!any) break;
        pop_rsp(got_words, status, got, RSP_TIMEOUT);
        if (!got) break;
        if (status != ST_GOOD) begin
          if (round > 0)
            fail($sformatf("hub %0d %s: answer %s with status %0d after the links were up", h,
                           what, show(got_words), status));
          continue;
        end
        for (int k = 0; k < NUM_HUBS && !matched; k++) begin
          busy_model(cmd[k], 1'b0, expect_words);
          if (rsp_matches(expect_words, got_words, read_mask(cmd[k]), reason)) begin
            matched = 1'b1;
            if (round == 0) answered++;
            pending[k] = 1'b0;
          end else if (round == 0 && pending[k] && k >= h &&
                       (no_route_from(got_words, cmd[k], k, h) ||
                        (h > 0 && no_route_from(got_words, cmd[k], k, h - 1)))) begin
            matched = 1'b1;
            no_routes++;
          end
        end
        if (!matched)
          fail($sformatf("hub %0d %s: answer %s matches no read on the wires", h, what,
                         show(got_words)));
      end

      if (round == 0) begin
        for (int k = 0; k < h; k++) begin
          if (pending[k])
            fail($sformatf("hub %0d %s: read of hub %0d, which does not pass it, not answered", h,
                           what, k));
        end
        wait_links_after_reset(h, ok);
      end
    end
    for (int k = 0; k < NUM_HUBS; k++) begin
      if (pending[k])
        fail($sformatf("hub %0d %s: read %s never answered", h, what, show(cmd[k])));
    end
    note($sformatf("hub %0d %s: %0d of 3 reads answered across the reset, %0d NO_ROUTE, %0d sent again",
                   h, what, answered, no_routes, resent));
    for (int k = 0; k < NUM_HUBS; k++) expect_ping(k);
  endtask

  // one cycle per operation over the largest instance that stays to the end of each pass; an
  // instance that fails for good may leave a pass early, so it does not count
  function automatic longint unsigned finished_floor(int unsigned h);
    longint unsigned first = 0;
    longint unsigned rerun = 0;
    longint unsigned cycles;
    for (int m = 0; m < mem_count(h); m++) begin
      if (first_state[h][m] != ST_UNREPAIRABLE && mem_words(h, m) > first) first = mem_words(h, m);
      if (exp_state[h][m] == ST_REPAIRED && mem_words(h, m) > rerun) rerun = mem_words(h, m);
    end
    cycles = 2 * chain_length(h) + first * program_ops(h);
    if (exp_rerun[h]) cycles += 2 * chain_length(h) + rerun * program_ops(h);
    return cycles;
  endfunction

  // the run that the reset started: memory ready within the model's bounds, with the model's
  // records and status, and the wake acknowledge high with it
  task automatic reset_run_end(int unsigned h, string what);
    bit ok;
    longint unsigned cycles;
    power_wait_ready(h, 3 * boot_bound(h), ok);
    if (!ok) begin
      fail($sformatf("hub %0d: no memory ready after %s", h, what));
      return;
    end
    cycles = power_boot_cycles(h);
    if (cycles < finished_floor(h) || cycles > run_bound(h))
      fail($sformatf("hub %0d %s: memory ready %0d cycles after reset, model allows %0d to %0d", h,
                     what, cycles, finished_floor(h), run_bound(h)));
    check_completed(h, {"run after ", what});
    if (mem_ready[h] !== 1'b1 || wake_ack[h] !== 1'b1)
      fail($sformatf("hub %0d %s: o_mem_ready %b o_wake_ack %b after the run", h, what,
                     mem_ready[h], wake_ack[h]));
    plan_reset(h);
  endtask

  // hub 1 boots with two march elements to save run time; every run after its reset has March C-
  task automatic short_boot_program(int unsigned h);
    if (h == 1) apb_check_write(1, REG_MARCH_LEN, 32'd2, "MARCH_LEN for the boot before the resets");
  endtask

  // values that a hub reset clears, on every hub
  task automatic reset_setup_writes();
    for (int k = 0; k < NUM_HUBS; k++) begin
      expect_write(k, REG_IRQ_ENABLE, 32'h0000_001b, "IRQ_ENABLE ");
      expect_write(k, REG_MARCH_ELEM0 + 7, 32'h0000_0123, "MARCH_ELEM[7] ");
    end
  endtask

  task automatic reset_final_checks(int unsigned h, string what);
    for (int k = 0; k < NUM_HUBS; k++) begin
      check_seq_state(k, what);
      apb_check_read(k, REG_IRQ_ENABLE, {"IRQ_ENABLE ", what});
      apb_check_read(k, REG_MARCH_ELEM0 + 7, {"MARCH_ELEM[7] ", what});
      apb_check_read(k, REG_MARCH_LEN, {"MARCH_LEN ", what});
      apb_check_read(k, REG_BOOT_CTRL, {"BOOT_CTRL ", what});
    end
    check_mem_registers(h, what);
    check_irq(h);
  endtask

  // one-cycle reset of an acknowledged hub in mid-traffic
  task automatic test_mem_reset_awake(int unsigned h);
    mem_setup();
    faults_reset(h);
    short_boot_program(h);
    mem_boot(h, "boot before the reset");
    plan_reset(h);
    reset_setup_writes();
    reset_awake(h, 1, "one-cycle reset with the wake acknowledged");
    reset_run_end(h, "one-cycle reset with the wake acknowledged");
    reset_final_checks(h, "after the one-cycle reset");
  endtask

  // one-cycle reset inside the boot, then resets of two and three cycles once acknowledged
  task automatic test_mem_reset_short(int unsigned h);
    bit ok;
    mem_setup();
    faults_reset(h);
    short_boot_program(h);

    predict_boot_step(h);
    model_step(STEP_STARTED, h);
    power_wake(h, 1'b1);
    power_wait_phase(h, PHASE_FIRST, 3 * boot_bound(h), ok);
    if (!ok) begin
      fail($sformatf("hub %0d: first pass of the boot never reached", h));
      return;
    end
    power_cycles(h, MID_BOOT_CYCLES);
    if (wake_ack[h] !== 1'b0 || mem_ready[h] !== 1'b0)
      fail($sformatf("hub %0d: o_wake_ack %b o_mem_ready %b in the first pass", h, wake_ack[h],
                     mem_ready[h]));
    reset_for_edges(h, 1, "one-cycle reset inside the boot");
    reset_run_end(h, "one-cycle reset inside the boot");
    wait_links_after_reset(h, ok);
    for (int k = 0; k < NUM_HUBS; k++) expect_ping(k);

    for (int edges = 2; edges <= 3; edges++) begin
      string what = $sformatf("%0d-cycle reset with the wake acknowledged", edges);
      reset_setup_writes();
      reset_awake(h, edges, what);
      reset_run_end(h, what);
    end
    reset_final_checks(h, "after the short resets");
  endtask

  // both power inputs fall one hub cycle apart, in either order, in the first pass and with
  // memory ready
  task automatic test_mem_falls_apart(int unsigned h);
    mem_setup();
    faults_reset(h);
    short_boot_program(h);
    mem_falls_in_phase(h, PHASE_FIRST, pass_floor(h, 1'b0) / 4, 1'b0,
                       "wake request then power good in the first pass");
    mem_falls_in_phase(h, PHASE_FIRST, pass_floor(h, 1'b0) / 2, 1'b1,
                       "power good then wake request in the first pass");

    mem_boot(h, "boot after the falls in the first pass");
    plan_reset(h);
    mem_falls_ready(h, 1'b0, "wake request then power good with memory ready");
    clear_irq(h);
    mem_boot(h, "boot after the falls with memory ready");
    plan_reset(h);
    mem_falls_ready(h, 1'b1, "power good then wake request with memory ready");
    clear_irq(h);

    mem_boot(h, "boot after every pair of falls");
    plan_reset(h);
  endtask

  // DR1: repairs from an earlier run or from power-up must not hide the faults
  task automatic test_mem_repair_again();
    bit ok;
    mem_setup();
    mem_add_stuck(0, 0, 17, 2, 9, 1'b1);
    mem_add_transition(0, 1, 3, 0, 30, 1'b1);
    mem_boot(0, "first repair");
    expect_plan(0, 0, ST_REPAIRED, 17);
    expect_plan(0, 1, ST_REPAIRED, 3);
    clear_irq(0);

    // firmware run with the repair still in the latches
    power_rerun_start(0);
    model_step(STEP_PREDICT, 0, 0);
    boot_ctrl_write(0, 32'h0000_1412, "start bit");
    model_step(STEP_STARTED, 0);
    power_wait_ready(0, 3 * boot_bound(0), ok);
    if (!ok) begin
      fail("hub 0: no memory ready after the start bit");
      return;
    end
    check_completed(0, "second repair by the start bit");
    expect_plan(0, 0, ST_REPAIRED, 17);
    expect_plan(0, 1, ST_REPAIRED, 3);

    // a new wake with the spare already mapped onto the faulty rows
    mem_sleep(0);
    clear_irq(0);
    mem_set_latch(0, 0, 1'b1, 17);
    mem_set_latch(0, 1, 1'b1, 3);
    mem_boot(0, "third repair with the old repair active");
    expect_plan(0, 0, ST_REPAIRED, 17);
    expect_plan(0, 1, ST_REPAIRED, 3);

    // random latch contents as from power-up
    for (int k = 0; k < 3; k++) begin
      mem_sleep(0);
      clear_irq(0);
      mem_random_latches(0);
      mem_boot(0, $sformatf("repair from random latches %0d", k));
      expect_plan(0, 0, ST_REPAIRED, 17);
      expect_plan(0, 1, ST_REPAIRED, 3);
    end
  endtask

  // DR6: a stop in the re-run leaves the record of the last completed run for a reload
  task automatic test_mem_reload_after_off();
    mem_setup();
    mem_add_stuck(2, 0, 10, 0, 0, 1'b0);
    mem_add_transition(2, 2, 77, 1, 1, 1'b1);
    mem_boot(2, "bist");
    expect_plan(2, 0, ST_REPAIRED, 10);
    expect_plan(2, 2, ST_REPAIRED, 77);
    mem_sleep(2);
    clear_irq(2);
    mem_add_stuck(2, 1, 99, 1, 1, 1'b1);
    mem_stop_in_phase(2, PHASE_RERUN, 500, 1'b0, "wake request off in the re-run");
    boot_ctrl_write(2, 32'h0000_1411, "reload");
    mem_boot(2, "reload after a stopped run");
    expect_plan(2, 1, ST_PASS);
    if (power_boot_cycles(2) > 2 * chain_length(2) + 4 * ABORT_CYCLES)
      fail($sformatf("hub 2: reload took %0d cycles for a chain of %0d bits",
                     power_boot_cycles(2), chain_length(2)));
  endtask

  // the watchdog expires in the chain load of a reload, with REPAIRED and PASS states from the
  // last wake; nothing of that wake may count as final
  task automatic test_mem_reload_expiry();
    localparam int unsigned HUB = 2;
    int unsigned exponent = floor_log2(operation_end(HUB, 0) - 1);
    logic [2:0] record_state[MM_MEMS];
    logic [15:0] record_row[MM_MEMS];
    longint unsigned shift_end;
    longint unsigned copy_cycle;
    int unsigned updates;
    bit ok;

    // wake 1: bist repairs row 17 of instance 2
    mem_setup();
    mem_add_stuck(HUB, 2, 17, 1, 4, 1'b1);
    mem_boot(HUB, "bist before the reload");
    for (int m = 0; m < mem_count(HUB); m++) begin
      if (m == 2) expect_plan(HUB, m, ST_REPAIRED, 17);
      else expect_plan(HUB, m, ST_PASS);
      record_state[m] = reg_record_state[HUB][m];
      record_row[m] = reg_record_row[HUB][m];
    end
    mem_sleep(HUB);
    clear_irq(HUB);
    if (failed) return;

    // wake 2: reload with a watchdog shorter than its chain load
    if (exponent < 5) begin
      fail($sformatf("hub %0d: chain load of %0d shifts too short for a watchdog", HUB,
                     operation_end(HUB, 0)));
      return;
    end
    boot_ctrl_write(HUB, 32'h0000_0011 | (exponent << BOOT_WDOG_LSB), "reload, short watchdog");
    predict_boot_step(HUB);
    if (!exp_reload_ok[HUB]) fail("model: the reload does not complete without the watchdog");
    model_step(STEP_STARTED, HUB);
    power_wake(HUB, 1'b1);
    power_wait_ready(HUB, (1 << exponent) + 2000, ok);
    if (!ok) begin
      fail("reload expiry: no memory ready after the watchdog expiry");
      return;
    end
    $display("reload expiry: memory ready %0d cycles after wake, exponent %0d, %0d of %0d shifts",
             power_boot_cycles(HUB), exponent, shift_cycle[HUB].size(), operation_end(HUB, 0));
    if (power_boot_cycles(HUB) < (1 << exponent))
      fail($sformatf("reload expiry: memory ready after %0d cycles, before the watchdog of %0d",
                     power_boot_cycles(HUB), 1 << exponent));
    if (shift_cycle[HUB].size() >= operation_end(HUB, 0))
      fail("reload expiry: the chain load ended before the expiry");
    if (mem_ready[HUB] !== 1'b1 || wake_ack[HUB] !== 1'b1)
      fail($sformatf("reload expiry: o_mem_ready %b o_wake_ack %b", mem_ready[HUB],
                     wake_ack[HUB]));
    model_step(STEP_EXPIRED, HUB);
    for (int m = 0; m < mem_count(HUB); m++) begin
      if (live_state[HUB][m] !== ST_UNREPAIRABLE || live_timeout[HUB][m] !== 1'b1 ||
          live_mask[HUB][m][4:0] !== 5'h1f)
        fail($sformatf("model: mem %0d %s timeout %b after the expiry, planned UNREPAIRABLE %s", m,
                       state_name(live_state[HUB][m]), live_timeout[HUB][m], "with the timeout"));
      if (reg_record_state[HUB][m] !== record_state[m] || reg_record_row[HUB][m] !== record_row[m])
        fail($sformatf("model: record %0d changed by the expiry", m));
    end
    check_mem_registers(HUB, "after the expiry in a reload");
    power_cycles(HUB, 1000);
    if (power_updates(HUB) != 0)
      fail($sformatf("reload expiry: %0d repair update pulses in the wake", power_updates(HUB)));
    model_step(STEP_STOP_LATCHES, HUB, power_updates(HUB));
    model_step(STEP_LATCHES, HUB, 0, "after the expiry in a reload");
    apb_check_read(HUB, REG_SEQ_STATUS, "SEQ_STATUS 1000 cycles after the expiry");
    check_mem_errors(HUB);
    mem_sleep(HUB);
    clear_irq(HUB);

    // wake 3: the record left by wake 1 reloads and clears the timeout flags
    boot_ctrl_write(HUB, 32'h0000_1411, "reload");
    mem_boot(HUB, "reload after the expiry");
    expect_plan(HUB, 2, ST_REPAIRED, 17);
    if (failed) return;

    // an expiry between the last chain shift and the copy needs a power of two in that window
    shift_end = shift_cycle[HUB][$] - run_start_cycle[HUB];
    copy_cycle = power_boot_cycles(HUB);
    exponent = floor_log2(copy_cycle - 1);
    if ((64'd1 << exponent) <= shift_end) begin
      note($sformatf("reload expiry: no watchdog between the last shift (%0d) and the copy (%0d)",
                     shift_end, copy_cycle));
      return;
    end
    mem_sleep(HUB);
    clear_irq(HUB);
    boot_ctrl_write(HUB, 32'h0000_0011 | (exponent << BOOT_WDOG_LSB), "reload, watchdog at the copy");
    predict_boot_step(HUB);
    model_step(STEP_STARTED, HUB);
    power_wake(HUB, 1'b1);
    power_wait_ready(HUB, (1 << exponent) + 2000, ok);
    if (!ok) begin
      fail("reload expiry: no memory ready after an expiry at the copy");
      return;
    end
    updates = power_updates(HUB);
    model_step(STEP_EXPIRED, HUB);
    check_mem_registers(HUB, "after an expiry at the copy");
    power_cycles(HUB, 1000);
    if (power_updates(HUB) != updates)
      fail("reload expiry: repair update pulse after an expiry at the copy");
    check_mem_errors(HUB);
  endtask

  // random runs on every hub at once

  localparam int unsigned RANDOM_ROUNDS = 6;
  localparam int unsigned END_COMPLETE = 0;
  localparam int unsigned END_STOP = 1;
  localparam int unsigned END_EXPIRE = 2;

  // a fault of a random kind in a random row, the spare row now and then, several in one row
  function automatic void random_fault(int unsigned h, int unsigned m,
                                     inout int unsigned last_row);
    int unsigned rows = mem_rows(h, m);
    int unsigned row;
    int unsigned col = $urandom_range((1 << COL_BITS) - 1);
    int unsigned bit_index = $urandom_range(31);
    int unsigned kind = $urandom_range(3);
    if (last_row <= rows && $urandom_range(2) == 0) row = last_row;
    else if ($urandom_range(11) == 0) row = rows;
    else row = $urandom_range(rows - 1);
    last_row = row;
    case (kind)
      0: mem_add_stuck(h, m, row, col, bit_index, $urandom_range(1));
      1: mem_add_transition(h, m, row, col, bit_index, $urandom_range(1));
      default: begin
        int unsigned agg_row = row;
        int unsigned agg_col = $urandom_range((1 << COL_BITS) - 1);
        int unsigned agg_bit = $urandom_range(31);
        if (row < rows) begin
          if ($urandom_range(1) && row > 0) agg_row = row - 1;
          else if ($urandom_range(1) && row + 1 < rows) agg_row = row + 1;
        end
        if (agg_row == row && agg_col == col && agg_bit == bit_index) agg_bit = (agg_bit + 1) % 32;
        mem_add_coupling(h, m, kind == 2, agg_row, agg_col, agg_bit, $urandom_range(1), row, col,
                         bit_index, $urandom_range(1));
      end
    endcase
  endfunction

  function automatic void random_faults(int unsigned h);
    mem_clear_faults(h);
    for (int m = 0; m < mem_count(h); m++) begin
      int unsigned count;
      int unsigned last_row = '1;
      case ($urandom_range(19))
        0, 1, 2, 3, 4, 5, 6, 7: count = 0;
        8, 9, 10, 11, 12, 13, 14: count = 1;
        15, 16, 17: count = 2;
        default: count = 3;
      endcase
      for (int k = 0; k < count; k++) random_fault(h, m, last_row);
    end
  endfunction

  // cycles a pass takes at least, one per operation over the largest instance taking part
  function automatic longint unsigned pass_floor(int unsigned h, bit rerun);
    longint unsigned words = 0;
    for (int m = 0; m < mem_count(h); m++) begin
      if (rerun && !(first_state[h][m] == ST_ALLOCATED)) continue;
      if (mem_words(h, m) > words) words = mem_words(h, m);
    end
    return words * program_ops(h);
  endfunction

  function automatic longint unsigned run_floor(int unsigned h);
    longint unsigned cycles = exp_reload_op[h] ? 2 * chain_length(h) : 0;
    if (exp_bist[h]) begin
      cycles += 2 * chain_length(h) + pass_floor(h, 1'b0);
      if (exp_rerun[h]) cycles += 2 * chain_length(h) + pass_floor(h, 1'b1);
    end else if (exp_clear_fail[h]) begin
      cycles += 2 * chain_length(h);
    end
    return cycles;
  endfunction

  function automatic int unsigned floor_log2(longint unsigned value);
    int unsigned n = 0;
    while (value > 1) begin
      value >>= 1;
      n++;
    end
    return n;
  endfunction

  function automatic logic [31:0] random_record(int unsigned h, int unsigned m);
    int unsigned row = $urandom_range(mem_rows(h, m) - 1);
    logic [2:0] state;
    case ($urandom_range(9))
      0, 1, 2: state = ST_PASS;
      3, 4, 5: state = ST_REPAIRED;
      6, 7: state = ST_UNREPAIRABLE;
      default: state = 3'($urandom_range(7));
    endcase
    // a row past the instance, or upper bits beyond the row field
    if ($urandom_range(15) == 0) row = mem_rows(h, m) + $urandom_range(3);
    else if ($urandom_range(7) == 0) row |= 16'hfc00;
    return {16'(row), 13'($urandom), state};
  endfunction

  // register writes by apb or by packet; the model decides whether each is refused
  task automatic random_write(int unsigned h, int unsigned addr, logic [31:0] data, string what,
                              bit by_packet = 1'b1);
    if ($urandom_range(1) || !by_packet) apb_check_write(h, addr, data, what);
    else expect_write(h, addr, data, {what, " "});
  endtask

  task automatic random_read(int unsigned h, int unsigned addr, string what,
                             bit by_packet = 1'b1);
    if ($urandom_range(1) || !by_packet) apb_check_read(h, addr, what);
    else expect_read(h, addr, {what, " "});
  endtask

  task automatic random_accesses(int unsigned h, int unsigned count, string what,
                                 bit running = 1'b0, bit by_packet = 1'b1);
    for (int k = 0; k < count; k++) begin
      int unsigned m = $urandom_range(mem_count(h) - 1);
      case ($urandom_range(11))
        0, 1, 2: random_write(h, REG_RECORD0 + m, random_record(h, m), {"RECORD ", what}, by_packet);
        3: random_write(h, REG_MARCH_LEN, $urandom_range(6), {"MARCH_LEN ", what}, by_packet);
        4: random_write(h, REG_MARCH_ELEM0 + $urandom_range(7), $urandom, {"MARCH_ELEM ", what}, by_packet);
        5: random_write(h, REG_IRQ_ENABLE, $urandom_range(31), {"IRQ_ENABLE ", what}, by_packet);
        6: random_read(h, REG_LIVE0 + m, {"LIVE ", what}, by_packet);
        7: random_read(h, REG_RECORD0 + m, {"RECORD ", what}, by_packet);
        8: random_read(h, REG_SEQ_STATUS, {"SEQ_STATUS ", what}, by_packet);
        9: random_read(h, REG_IRQ_STATUS, {"IRQ_STATUS ", what}, by_packet);
        10: random_read(h, REG_BOOT_CTRL, {"BOOT_CTRL ", what}, by_packet);
        default: if (!running) check_irq(h);
      endcase
    end
  endtask

  // the writes above may leave a program whose first operation is not a write; restore a
  // prefix of March C- so that the march prediction holds, short on hub 1 to save run time
  task automatic random_program(int unsigned h, string what);
    int unsigned length = (h == 1) ? $urandom_range(2) + ($urandom_range(3) == 0) :
        ($urandom_range(1) ? 6 : $urandom_range(6));
    for (int e = 0; e < 6; e++) begin
      if (reg_march_elem[h][e] != MODEL_MARCH_C[e])
        apb_check_write(h, REG_MARCH_ELEM0 + e, 32'(MODEL_MARCH_C[e]), {"MARCH_ELEM ", what});
    end
    if (reg_march_len[h] != length) random_write(h, REG_MARCH_LEN, length, {"MARCH_LEN ", what});
  endtask

  // BOOT_CTRL for the coming run: mode, backgrounds and a watchdog that expires or cannot
  function automatic logic [31:0] random_boot_ctrl(int unsigned h, bit reload,
                                                   int unsigned exponent);
    logic [31:0] value = '0;
    value[BOOT_MODE_BIT] = reload;
    case ($urandom_range(9))
      0, 1, 2, 3, 4: value[BOOT_BG_SOLID_BIT] = 1'b1;
      5, 6: value[BOOT_BG_CHECKER_BIT] = 1'b1;
      7, 8: value[BOOT_BG_SOLID_BIT+:2] = 2'b11;
      default: ;
    endcase
    value[BOOT_WDOG_LSB+:BOOT_WDOG_W] = 5'(exponent);
    return value;
  endfunction

  // checks around a completed or expired run
  task automatic random_ready(int unsigned h, int unsigned ending, longint unsigned start,
                              string what);
    longint unsigned cycles = power_boot_cycles(h) + power_wake_cycle(h) - start;
    longint unsigned expiry = 64'd1 << exp_exponent[h];
    if (ending == END_EXPIRE) begin
      if (cycles < expiry || cycles > expiry + 4 + ABORT_CYCLES + 16)
        fail($sformatf("hub %0d %s: memory ready %0d cycles after the start, watchdog of %0d",
                       h, what, cycles, expiry));
      model_step(STEP_EXPIRED, h);
      check_mem_registers(h, {what, " after the expiry"});
      check_mem_errors(h);
    end else begin
      if (cycles > run_bound(h))
        fail($sformatf("hub %0d %s: memory ready %0d cycles after the start, bound %0d", h,
                       what, cycles, run_bound(h)));
      check_completed(h, what);
    end
    if (mem_ready[h] !== 1'b1 || wake_ack[h] !== 1'b1)
      fail($sformatf("hub %0d %s: o_mem_ready %b o_wake_ack %b after the run", h, what,
                     mem_ready[h], wake_ack[h]));
    check_irq(h);
  endtask

  // SEQ_STATUS inside the stop: the state and the running bit agree, memory not ready
  task automatic stopping_status(int unsigned h, string what);
    logic [31:0] data;
    bit err;
    apb_read(h, REG_SEQ_STATUS, data, err);
    if (err || data[2:0] == SEQ_READY || data[SEQ_STATUS_READY] ||
        data[SEQ_STATUS_RUNNING] != (data[2:0] != SEQ_IDLE))
      fail($sformatf("hub %0d %s: SEQ_STATUS %08h err %0d while stopping", h, what, data, err));
  endtask

  // one run from the wake or the start bit, ending as chosen; returns with memory ready or not
  task automatic random_run(int unsigned h, bit by_start, int unsigned round, output bit ready);
    string what = $sformatf("round %0d wake run", round);
    string kind = "bist";
    string plan = "complete";
    int unsigned ending;
    int unsigned exponent;
    bit mode = $urandom_range(2) == 0;
    bit reload = mode && !by_start;
    logic [31:0] boot;
    longint unsigned start;
    longint unsigned floor_cycles;
    bit ok;
    ready = 1'b0;
    if (by_start) what = $sformatf("round %0d start bit run", round);
    case ($urandom_range(9))
      0, 1, 2, 3: ending = END_COMPLETE;
      4, 5, 6, 7: ending = END_STOP;
      default: ending = END_EXPIRE;
    endcase

    // plan with the registers as they will be
    random_program(h, what);
    boot = random_boot_ctrl(h, mode, 20);
    if (!by_start) boot_ctrl_write(h, boot, what);
    else reg_boot_ctrl[h] = boot;
    if (ending == END_COMPLETE && $urandom_range(7) == 0) mem_arm_chain_flip(h);
    model_step(STEP_PREDICT, h, reload);
    floor_cycles = run_floor(h);
    // the expiry falls well inside the run, so that it cannot meet the completion
    if (ending == END_EXPIRE && floor_cycles < 132) ending = END_COMPLETE;
    if (ending == END_EXPIRE) begin
      exponent = 5 + $urandom_range(floor_log2(floor_cycles - 100) - 5);
    end else begin
      exponent = 20;
      while ((64'd1 << exponent) <= 4 * run_bound(h) + 20_000) exponent++;
      if ($urandom_range(3) == 0 && exponent < 31) exponent++;
    end
    boot[BOOT_WDOG_LSB+:BOOT_WDOG_W] = 5'(exponent);
    if (by_start) begin
      power_rerun_start(h);
      boot_ctrl_write(h, boot | (32'd1 << BOOT_START_BIT), what);
      start = power_cycle(h);
      run_start_cycle[h] = hub_cycle[h];
    end else begin
      boot_ctrl_write(h, boot, what);
    end
    // the prediction was made with another exponent
    exp_exponent[h] = exponent;
    exp_may_expire[h] = (64'd1 << exponent) <= 4 * run_bound(h) + 20_000;
    model_step(STEP_STARTED, h);
    if (!by_start) begin
      power_wake(h, 1'b1);
      start = power_wake_cycle(h);
    end
    if (reload) kind = "reload";
    if (ending == END_STOP) plan = "stop";
    if (ending == END_EXPIRE) plan = "expiry";
    note($sformatf("hub %0d %s: %s, BOOT_CTRL %08h, MARCH_LEN %0d, floor %0d cycles, %s", h,
                   what, kind, boot, reg_march_len[h], floor_cycles, plan));

    // refused writes and reads while the run surely goes on, once the hub has seen its start
    if (ending != END_STOP) power_cycles(h, 16);
    if (ending == END_EXPIRE && (64'd1 << exponent) < floor_cycles)
      floor_cycles = 64'd1 << exponent;
    // A packet can wait behind the other hubs' packets at the tester for several round trips,
    // so it is sent only while the run has far longer to go, and APB is used after that.
    while (ending != END_STOP && floor_cycles > 4000 &&
           power_cycle(h) - start + 3000 < floor_cycles && $urandom_range(3) != 0) begin
      bit by_packet = power_cycle(h) - start + RUN_PACKET_MARGIN < floor_cycles;
      random_accesses(h, 1, {what, " during the run"}, 1'b1, by_packet);
      if ($urandom_range(3) == 0)
        random_write(h, REG_BOOT_CTRL, boot | 32'h2, {"BOOT_CTRL ", what, " during the run"},
                     by_packet);
    end

    if (ending == END_STOP) begin
      int unsigned phases[$];
      int unsigned phase;
      longint unsigned window;
      bit by_power = $urandom_range(1);
      int unsigned updates_before;
      if (exp_reload_op[h] || exp_bist[h]) phases.push_back(PHASE_CLEAR);
      if (exp_bist[h] && pass_floor(h, 1'b0) > 600) phases.push_back(PHASE_FIRST);
      if (exp_bist[h] && (exp_rerun[h] || exp_chain_fail[h]) && !exp_clear_fail[h]) begin
        phases.push_back(PHASE_REPAIR);
        if (exp_rerun[h] && pass_floor(h, 1'b1) > 600) phases.push_back(PHASE_RERUN);
      end
      if (phases.size() == 0) begin
        fail($sformatf("hub %0d %s: no phase to stop in", h, what));
        return;
      end
      phase = phases[$urandom_range(phases.size() - 1)];
      if (phase == PHASE_CLEAR || phase == PHASE_REPAIR) window = 2 * chain_length(h) - 8;
      else window = pass_floor(h, phase == PHASE_RERUN) - 400;
      power_wait_phase(h, phase, 3 * run_bound(h) + 20_000, ok);
      if (!ok) begin
        fail($sformatf("hub %0d %s: phase %0d never reached (at %0d)", h, what, phase,
                       power_phase(h)));
        return;
      end
      power_cycles(h, $urandom_range(window));
      if (power_ready_seen(h)) begin
        fail($sformatf("hub %0d %s: memory ready before the planned stop in phase %0d", h, what,
                       phase));
        return;
      end
      updates_before = power_updates(h);
      if (by_power) power_good(h, 1'b0);
      else power_wake(h, 1'b0);
      if ($urandom_range(1)) stopping_status(h, what);
      power_cycles(h, 4 * ABORT_CYCLES);
      note($sformatf("hub %0d %s: off in phase %0d after %0d shifts, by power good %0d", h,
                     what, phase, shifts_before(h, stop_request_cycle[h]), by_power));
      model_step(STEP_STOPPED, h);
      check_mem_registers(h, {what, " after the stop"});
      model_step(STEP_STOP_LATCHES, h, power_updates(h));
      model_step(STEP_LATCHES, h, 0, {what, " after the stop"});
      if (mem_ready[h] !== 1'b0 || wake_ack[h] !== 1'b0)
        fail($sformatf("hub %0d %s: o_mem_ready %b o_wake_ack %b after the stop", h, what,
                       mem_ready[h], wake_ack[h]));
      random_accesses(h, $urandom_range(3), {what, " after the stop"});
      if (by_power) begin
        power_wake(h, 1'b0);
        power_cycles(h, $urandom_range(200));
        power_good(h, 1'b1);
      end
      check_mem_errors(h);
      return;
    end

    power_wait_ready(h, 3 * run_bound(h) + 20_000, ok);
    if (!ok) begin
      fail($sformatf("hub %0d %s: no memory ready", h, what));
      check_mem_errors(h);
      return;
    end
    random_ready(h, ending, start, what);
    ready = 1'b1;
  endtask

  task automatic random_hub(int unsigned h, int unsigned seed);
    bit ready = 1'b0;
    void'($urandom(seed * 8 + h));
    for (int round = 0; round < RANDOM_ROUNDS && !failed; round++) begin
      string what = $sformatf("round %0d", round);
      if (!ready) begin
        power_cycles(h, $urandom_range(2000));
        if (round == 0 || $urandom_range(1)) random_faults(h);
        if ($urandom_range(3) == 0) mem_random_latches(h);
        if ($urandom_range(1)) clear_irq(h);
        random_accesses(h, $urandom_range(6), {what, " while off"});
        random_run(h, 1'b0, round, ready);
      end else begin
        case ($urandom_range(9))
          0, 1, 2, 3: random_run(h, 1'b1, round, ready);
          4, 5, 6: begin
            random_accesses(h, $urandom_range(6), {what, " while ready"});
            mem_sleep(h);
            ready = 1'b0;
          end
          default: random_accesses(h, 2 + $urandom_range(6), {what, " while ready"});
        endcase
      end
    end
    if (ready) mem_sleep(h);
    for (int m = 0; m < mem_count(h); m++) begin
      apb_check_read(h, REG_RECORD0 + m, "RECORD at the end");
      apb_check_read(h, REG_LIVE0 + m, "LIVE at the end");
    end
    check_mem_errors(h);
  endtask

  // one branch per hub: processes forked in a loop share the locals of the task in the
  // open simulator and run one after the other
  task automatic test_mem_random(int unsigned seed);
    mem_setup();
    watchdog_limit += 4_000_000;
    fork
      random_hub(0, seed);
      random_hub(1, seed);
      random_hub(2, seed);
    join
  endtask

  // one process per test, so that each test becomes a C++ function of its own

  string mem_selected = "";
  bit mem_started = 1'b0;
  bit mem_finished = 1'b0;

  function automatic bit is_mem_test(string name);
    case (name)
      "mem_boot_three",
      "mem_boot_clean",
      "mem_boot_seven",
      "mem_boot_all8",
      "mem_boot_shift",
      "mem_row_faults",
      "mem_two_rows",
      "mem_spare_fault",
      "mem_checker",
      "mem_off_first",
      "mem_off_chain",
      "mem_off_rerun",
      "mem_watchdog",
      "mem_watchdog_commit",
      "mem_reload",
      "mem_reload_invalid",
      "mem_reload_chain",
      "mem_chain_broken",
      "mem_start_bit",
      "mem_record_write",
      "mem_reset_bist",
      "mem_first_cycle",
      "mem_reset_awake_hub0",
      "mem_reset_awake_hub1",
      "mem_reset_awake_hub2",
      "mem_reset_short_hub0",
      "mem_reset_short_hub1",
      "mem_reset_short_hub2",
      "mem_falls_apart_hub0",
      "mem_falls_apart_hub1",
      "mem_falls_apart_hub2",
      "mem_repair_again",
      "mem_reload_after_off",
      "mem_reload_expiry",
      "mem_random_1",
      "mem_random_2",
      "mem_random_3": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_mem_test(string name, output bit found);
    found = is_mem_test(name);
    if (!found) return;
    mem_selected = name;
    mem_started = 1'b1;
    while (!mem_finished) @(mem_finished);
    for (int h = 0; h < NUM_HUBS; h++) check_mem_errors(h);
  endtask

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_boot_three") begin
      test_mem_boot_three();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_boot_shift") begin
      test_mem_boot_shift();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_boot_clean") begin
      test_mem_boot_clean();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_boot_seven") begin
      test_mem_boot_seven();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_boot_all8") begin
      test_mem_boot_all8();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_row_faults") begin
      test_mem_row_faults();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_two_rows") begin
      test_mem_two_rows();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_spare_fault") begin
      test_mem_spare_fault();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_checker") begin
      test_mem_checker();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_off_first") begin
      test_mem_off_first();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_off_chain") begin
      test_mem_off_chain();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_off_rerun") begin
      test_mem_off_rerun();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_watchdog_commit") begin
      test_mem_watchdog_commit();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_watchdog") begin
      test_mem_watchdog();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_reload") begin
      test_mem_reload();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_reload_invalid") begin
      test_mem_reload_invalid();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_reload_chain") begin
      test_mem_reload_chain();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_chain_broken") begin
      test_mem_chain_broken();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_start_bit") begin
      test_mem_start_bit();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_record_write") begin
      test_mem_record_write();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_reset_bist") begin
      test_mem_reset_bist();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_first_cycle") begin
      test_mem_first_cycle();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_repair_again") begin
      test_mem_repair_again();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_reload_after_off") begin
      test_mem_reload_after_off();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected == "mem_reload_expiry") begin
      test_mem_reload_expiry();
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected.len() > 11 && mem_selected.substr(0, 10) == "mem_random_") begin
      test_mem_random(mem_selected.substr(11, mem_selected.len() - 1).atoi());
      mem_finished = 1'b1;
    end
  end
