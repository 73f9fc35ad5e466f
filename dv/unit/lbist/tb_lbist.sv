`timescale 1ns / 1ps

module tb_lbist
  import sbr_domain_pkg::*;
  import sbr_lbist_model_pkg::*;
  import tb_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32,
    parameter int unsigned MAX_LENGTH = 64
);

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned ABORT_CYCLES = 64;
  localparam int unsigned SYNC_MARGIN = 4;
  localparam int unsigned MAX_MESSAGES = 30;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n = 1'b0;
  logic pwr_good = 1'b0;
  logic wake_req = 1'b0;
  logic ctl_sel = 1'b0;
  logic dat_sel = 1'b0;
  logic seg_capture = 1'b0;
  logic seg_shift = 1'b0;
  logic seg_update = 1'b0;
  logic seg_tdi = 1'b0;
  logic ctl_tdo;
  logic dat_tdo;
  logic dat_busy;
  logic test_mode;
  logic scan_en;
  logic clk_en;
  logic [NUM_CHAINS-1:0] chain_si;
  logic [NUM_CHAINS-1:0] chain_so;
  logic awake_in;

  assign awake_in = pwr_good && wake_req;

  sbr_lbist #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_lbist (
      .i_clk        (clk),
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

  sbr_domain #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_LENGTH(MAX_LENGTH)
  ) u_domain (
      .i_clk      (clk),
      .i_wake     (awake_in),
      .i_test_mode(test_mode),
      .i_scan_en  (scan_en),
      .i_clk_en   (clk_en),
      .i_chain_si (chain_si),
      .o_chain_so (chain_so)
  );

  // reporting
  string test_name = "unit_lbist";
  bit trace = 1'b0;
  int unsigned errors = 0;
  string first_error = "";

  function automatic void error(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (errors <= MAX_MESSAGES) $display("%0t cycle %0d: ERROR %s", $time, cycle, msg);
  endfunction

  function automatic void note(string msg);
    $display("%0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  // cycle t runs from edge t - 1 to edge t
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(longint count);
    repeat (count) step();
  endtask

  // after this, the driver is in cycle t or later
  task automatic wait_until(longint t);
    while (cycle < t) step();
  endtask

  // after the pin monitor of the current cycle has run
  task automatic after_monitor();
    @(negedge clk);
    #1;
  endtask

  // reset edges and the synchronized wake, as the companion sees them
  bit reset_edge = 1'b0;
  bit [1:0] out_of_reset = '0;
  bit [1:0] awake_sync = '0;
  longint awake_changed = -100;
  longint power_fell = -1;
  longint power_told = -1;
  always @(posedge clk) begin
    reset_edge   <= !rst_n;
    out_of_reset <= {out_of_reset[0], rst_n};
    awake_sync   <= {awake_sync[0], awake_in};
  end

  function automatic bit awake_now();
    return awake_sync[1];
  endfunction

  // prediction
  ctl_expect ctl;
  sbr_domain_cfg domain_cfg;
  lbm_lbist model;

  cycle_t plan[longint];
  cycle_t steady = CYCLE_IDLE;
  bit checking = 1'b0;

  // the cycle of the last STOP, EXIT or abort, and the cycle a power fall aborts in
  longint halt_cycle = -1;
  longint abort_due = -1;

  function automatic cycle_t expect_at(longint t);
    if (plan.exists(t)) return plan[t];
    return steady;
  endfunction

  function automatic void plan_cut(longint v);
    longint t;
    while (plan.last(t) && t > v) plan.delete(t);
    while (plan.first(t) && t < v - 4) plan.delete(t);
  endfunction

  function automatic longint window_end(longint a);
    return a + 2 * ctl.field_value[LBM_FIELD_SETTLE] +
        (ctl.field_value[LBM_FIELD_PULSES] - 1) * ctl.field_value[LBM_FIELD_INTERVAL] + 2;
  endfunction

  function automatic void plan_window(longint a);
    longint r = window_end(a);
    for (longint t = a; t <= r; t++) begin
      cycle_t e = expect_at(t);
      e.state = LBM_STATE_WINDOW;
      e.test_mode = 1'b1;
      e.scan_en = t == r;
      e.clk_en = 1'b0;
      e.busy = 1'b1;
      e.window_end = t == r;
      plan[t] = e;
    end
    for (int unsigned k = 0; k < ctl.field_value[LBM_FIELD_PULSES]; k++) begin
      plan[a+1+ctl.field_value[LBM_FIELD_SETTLE]+k*ctl.field_value[LBM_FIELD_INTERVAL]].clk_en = 1'b1;
    end
  endfunction

  // logic bist run from the formulas of the specification
  longint run_start;
  longint run_done;
  longint run_shifts [$];
  longint run_windows[$];

  function automatic void plan_bist(longint v);
    longint patterns = ctl.field_value[LBM_FIELD_PATTERNS];
    longint length = ctl.field_value[LBM_FIELD_LENGTH];
    longint rate = ctl.field_value[LBM_FIELD_RATE];
    longint settle = ctl.field_value[LBM_FIELD_SETTLE];
    longint pulses = ctl.field_value[LBM_FIELD_PULSES];
    longint interval = ctl.field_value[LBM_FIELD_INTERVAL];
    cycle_t run = held_cycle(LBM_STATE_BIST);
    longint c = v + 3;
    longint from = v + 1;
    longint e;
    plan_cut(v);
    run_start = v;
    run_shifts.delete();
    run_windows.delete();
    for (longint p = 0; p <= patterns; p++) begin
      for (longint t = from; t <= c + (length - 1) * rate; t++) plan[t] = run;
      for (longint k = 0; k < length; k++) begin
        plan[c+k*rate].clk_en = 1'b1;
        run_shifts.push_back(c + k * rate);
      end
      if (p < patterns) begin
        run_windows.push_back(c + (length - 1) * rate + 1);
        plan_window(c + (length - 1) * rate + 1);
        from = window_end(c + (length - 1) * rate + 1) + 1;
        c = c + (length - 1) * rate + 2 * settle + (pulses - 1) * interval + 5;
      end
    end
    e = c + (length - 1) * rate;
    begin
      logic [31:0] g = ctl.field_value[LBM_FIELD_SEED];
      gen_next.delete();
      gen_schedule(v + 1, g);
      foreach (run_shifts[m]) begin
        g = lbm_gen_step(g, 1'b0);
        gen_schedule(run_shifts[m] - 1, g);
      end
      gen_reg_known = 1'b1;
    end
    run.scan_en = 1'b0;
    plan[e+1] = run;
    steady = held_cycle(LBM_STATE_DONE);
    run_done = e + 2;
    if (run_done - v != (patterns + 1) * (length - 1) * rate +
        patterns * (2 * settle + (pulses - 1) * interval + 5) + 5)
      error("test: run plan differs from T");
  endfunction

  // after a halt in cycle v the generator keeps the steps requested before v, each two cycles
  // ahead of its chain shift
  function automatic logic [31:0] gen_at_stop(longint v);
    logic [31:0] g = ctl.field_value[LBM_FIELD_SEED];
    foreach (run_shifts[m]) if (run_shifts[m] <= v + 1) g = lbm_gen_step(g, 1'b0);
    return g;
  endfunction

  // scoreboard of the generator, the chain inputs and the compaction, fed by the domain's pins
  logic [31:0] gen = '0;
  bit gen_known = 1'b1;

  // the generator register cycle by cycle: a change made at edge t stands from cycle t + 1
  logic [31:0] gen_next[longint];
  logic [31:0] gen_reg = '0;
  logic [31:0] gen_before = '0;
  bit gen_reg_known = 1'b1;
  bit gen_before_known = 1'b1;

  function automatic void gen_schedule(longint t, logic [31:0] value);
    gen_next[t] = value;
  endfunction

  // no step requested in the cycle of a halt or later is taken
  function automatic void gen_freeze(longint v);
    longint t;
    while (gen_next.last(t) && t > v) gen_next.delete(t);
  endfunction
  bit bist_mode = 1'b0;
  longint chain_shifts = 0;
  logic [31:0] gen_for_shift[longint];
  bit chain_shift_due[longint];
  logic [63:0] loads[$];
  int unsigned scan_count = 0;
  logic [NUM_CHAINS-1:0] so_last = '0;
  logic [NUM_CHAINS-1:0] so_before = '0;
  logic [63:0] masked_last = '0;

  function automatic logic [NUM_CHAINS-1:0] phase_shift(logic [31:0] g);
    logic [63:0] all = lbm_phase_shift(g);
    return all[NUM_CHAINS-1:0];
  endfunction

  function automatic logic [63:0] widen(logic [NUM_CHAINS-1:0] bits);
    logic [63:0] wide = '0;
    wide[NUM_CHAINS-1:0] = bits;
    return wide;
  endfunction

  function automatic logic [63:0] masked_now();
    return lbm_masked(NUM_CHAINS, ctl.field_value[LBM_FIELD_MASK_LO],
                      ctl.field_value[LBM_FIELD_MASK_HI]);
  endfunction

  // the domain's cells after a load, against the chain inputs of the load's shifts
  function automatic void check_loads();
    int unsigned size = loads.size();
    int unsigned wrong = 0;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      for (int unsigned q = 0; q < domain_cfg.get_length(c) && q < size; q++) begin
        if (u_domain.get_cell(c, q) !== (loads[size-1-q][c] & !u_domain.held_reset)) begin
          if (wrong == 0)
            error($sformatf(
                  "chain %0d cell %0d loaded %b, chain input of shift %0d was %b",
                  c,
                  q,
                  u_domain.get_cell(
                      c, q
                  ),
                  size - 1 - q,
                  loads[size-1-q][c]
                  ));
          wrong++;
        end
      end
    end
    if (wrong > 1) error($sformatf("%0d loaded cells wrong in all", wrong));
  endfunction

  task automatic scoreboard(cycle_t e);
    bit shift_seen = test_mode === 1'b1 && clk_en === 1'b1 && scan_en === 1'b1;
    bit pulse_seen = test_mode === 1'b1 && clk_en === 1'b1 && scan_en === 1'b0;
    logic [63:0] masked = masked_now();
    logic expected_tdo;

    if (shift_seen) begin
      logic [31:0] g;
      bit g_known = 1'b1;
      if (bist_mode) begin
        gen = lbm_gen_step(gen, 1'b0);
        g = gen;
        g_known = gen_known;
      end else if (!chain_shift_due.exists(cycle)) begin
        g_known = 1'b0;
        error("chain shift with no data shift two cycles before it");
      end else begin
        chain_shift_due.delete(cycle);
        g_known = gen_for_shift.exists(cycle);
        if (g_known) begin
          g = gen_for_shift[cycle];
          gen_for_shift.delete(cycle);
        end
      end
      if (g_known && chain_si !== phase_shift(g))
        error($sformatf(
              "chain shift %0d: chain inputs %h, phase shifter gives %h",
              chain_shifts,
              chain_si,
              phase_shift(
                  g
              )
              ));
      if (bist_mode && chain_shifts >= ctl.field_value[LBM_FIELD_LENGTH]) begin
        ctl.signature = lbm_misr_step(ctl.signature, lbm_fold(widen(chain_so), masked));
        ctl.signature_settled = cycle + 3;
      end
      loads.push_back(widen(chain_si));
      checked_shifts++;
      chain_shifts++;
    end
    if (pulse_seen) begin
      if (loads.size() != 0) check_loads();
      loads.delete();
    end

    // the data segment's bit follows the chain outputs by two edges
    if (out_of_reset == 2'b11) begin
      expected_tdo = ^(widen(so_before) & ~masked_last);
      if (!$isunknown(expected_tdo) && dat_tdo !== expected_tdo)
        error($sformatf(
              "o_dat_tdo %b, compacted outputs of two cycles before %b", dat_tdo, expected_tdo));
    end
  endtask

  function automatic void keep_history();
    so_before = so_last;
    so_last = chain_so;
    masked_last = masked_now();
  endfunction

  // pins in every cycle
  int unsigned pin_errors = 0;
  bit window_ended = 1'b0;

  function automatic void pin_error(string msg);
    pin_errors++;
    if (pin_errors <= 10) error(msg);
  endfunction

  always @(negedge clk) begin
    cycle_t e;
    if (reset_edge) begin
      if (ctl_tdo !== 1'b0 || dat_tdo !== 1'b0 || dat_busy !== 1'b1 || test_mode !== 1'b0 ||
          scan_en !== 1'b0 || clk_en !== 1'b0 || chain_si !== '0)
        pin_error($sformatf(
                  "outputs in reset: ctl_tdo %b dat_tdo %b busy %b test %b scan %b clk %b si %h",
                  ctl_tdo,
                  dat_tdo,
                  dat_busy,
                  test_mode,
                  scan_en,
                  clk_en,
                  chain_si
                  ));
    end else if (checking) begin
      e = expect_at(cycle);
      // a window counts from the cycle after its last one
      if (window_ended) ctl.pattern_count++;
      window_ended = e.window_end;
      if (test_mode !== e.test_mode || scan_en !== e.scan_en || clk_en !== e.clk_en ||
          dat_busy !== e.busy)
        pin_error($sformatf(
                  "pins test %b scan %b clk %b busy %b, expected %b %b %b %b in state %s",
                  test_mode,
                  scan_en,
                  clk_en,
                  dat_busy,
                  e.test_mode,
                  e.scan_en,
                  e.clk_en,
                  e.busy,
                  state_name(
                      e.state
                  )
                  ));
      if (test_mode !== 1'b1 && (scan_en !== 1'b0 || clk_en !== 1'b0 || chain_si !== '0))
        pin_error($sformatf("outside test mode: scan %b clk %b si %h", scan_en, clk_en, chain_si));
      if (gen_next.exists(cycle)) begin
        gen_reg = gen_next[cycle];
        gen_next.delete(cycle);
      end
      if (e.test_mode && gen_before_known) begin
        logic [NUM_CHAINS-1:0] expected_si;
        expected_si = phase_shift(gen_before);
        if (chain_si !== expected_si)
          pin_error($sformatf(
                    "chain inputs %h, phase shifter of the generator of the cycle before %h",
                    chain_si,
                    expected_si
                    ));
      end
      gen_before = gen_reg;
      gen_before_known = gen_reg_known;
      scoreboard(e);

      // a power fall acts in cycle a as an op does in its update cycle
      if (cycle == abort_due && e.test_mode) abort(cycle);
    end
    model_pins();
    model_cycle();
    if (trace) note($sformatf("si %h generator %h known %b", chain_si, gen_reg, gen_reg_known));
    if (trace)
      note($sformatf(
           "rst %b test %b scan %b clk %b busy %b tdo %b, expected %s %b %b %b %b",
           rst_n,
           test_mode,
           scan_en,
           clk_en,
           dat_busy,
           dat_tdo,
           state_name(
               expect_at(cycle).state
           ),
           expect_at(
               cycle
           ).test_mode,
           expect_at(
               cycle
           ).scan_en,
           expect_at(
               cycle
           ).clk_en,
           expect_at(
               cycle
           ).busy
           ));
    keep_history();
  end

  // the scan enable never changes in a cycle with the clock enabled
  logic scan_en_before = 1'b0;
  always @(negedge clk) begin
    if (checking && clk_en === 1'b1 && scan_en !== scan_en_before)
      error($sformatf("o_scan_en changed to %b in a cycle with o_clk_en high", scan_en));
    scan_en_before = scan_en;
  end

  // segment interface, one step per cycle as the hub's commit engine drives it; one driver
  // process serves every commit, so that the simulator builds its body once
  // a data commit carries random bits drawn by the driver, a control commit its word
  typedef struct {
    bit data;
    bit capture;
    int unsigned length;
    logic [CTL_BITS-1:0] word;
    longint select_cycle;
    bit early;
    bit keep;
    int expect_result;
  } request_t;

  request_t requests[$];
  int unsigned commits_issued = 0;
  int unsigned commits_done = 0;
  bank_t commit_captured;
  int unsigned commits_cut = 0;
  longint capture_cycle;
  longint update_cycle;

  // a step of the hub, which drives nothing from the first reset edge on; the reset
  // changes half a step earlier, so the hub sees it in the same cycle as the companion. A kept
  // commit is driven on through the reset, as a hub outside that reset would.
  bit commit_keep = 1'b0;

  // a reset of one edge cuts a commit under way at that edge, while the next commit may take
  // its first step there; such a step reuses the edge instead of waiting for another
  bit commit_stepped = 1'b0;
  bit step_here = 1'b0;
  longint cut_cycle = -1;

  task automatic hub_step(output bit cut);
    if (!step_here) step();
    step_here = 1'b0;
    cut = reset_edge && !commit_keep && (!rst_n || commit_stepped);
    if (cut) begin
      ctl_sel = 1'b0;
      dat_sel = 1'b0;
      seg_capture = 1'b0;
      seg_shift = 1'b0;
      seg_update = 1'b0;
      seg_tdi = 1'b0;
      cut_cycle = cycle;
    end else begin
      commit_stepped = 1'b1;
    end
  endtask

  // an early select rises with the first step, as in the first cycle after a reset
  bank_t commit_bits;

  initial begin : driver
    request_t r;
    bit cut;
    forever begin
      wait (requests.size() != 0);
      r = requests.pop_front();
      commit_keep = r.keep;
      commit_stepped = 1'b0;
      commit_captured = '0;
      if (r.data) commit_bits = random_bank();
      else commit_bits = {'0, r.word};
      if (r.data)
        model_data_plan(r.capture, r.length, (r.select_cycle > 0) ? r.select_cycle : cycle + 1,
                        r.early);

      cut = 1'b0;
      if (r.select_cycle > 0) begin
        step_here = cycle == r.select_cycle && cycle == cut_cycle;
        if (cycle >= r.select_cycle && !step_here)
          error($sformatf("test: select cycle %0d already past", r.select_cycle));
        while (cycle < r.select_cycle - 1) step();
      end
      if (!r.early) begin
        hub_step(cut);
        if (!cut) begin
          if (r.data) dat_sel = 1'b1;
          else ctl_sel = 1'b1;
          after_monitor();
          if (r.data) data_select_taken();
        end
      end
      if (r.capture && !cut) begin
        hub_step(cut);
        if (!cut) begin
          if (r.data) dat_sel = 1'b1;
          else ctl_sel = 1'b1;
          seg_capture   = 1'b1;
          capture_cycle = cycle;
          after_monitor();
          if (r.data) data_capture_taken();
          else ctl_capture_taken();
        end
      end
      for (int unsigned k = 0; k < r.length && !cut; k++) begin
        hub_step(cut);
        if (!cut) begin
          if (r.data) dat_sel = 1'b1;
          else ctl_sel = 1'b1;
          seg_capture = 1'b0;
          seg_shift = 1'b1;
          seg_tdi = commit_bits[k];
          @(negedge clk);
          commit_captured[k] = r.data ? dat_tdo : ctl_tdo;
          if (r.data) begin
            #1;
            data_shift_taken(k, commit_bits[k]);
          end
        end
      end
      if (!cut) begin
        hub_step(cut);
        if (!cut) begin
          if (r.data) dat_sel = 1'b1;
          else ctl_sel = 1'b1;
          seg_capture = 1'b0;
          seg_shift = 1'b0;
          seg_tdi = 1'b0;
          seg_update = 1'b1;
          update_cycle = cycle;
          after_monitor();
          if (r.data) data_update_taken(r.length, r.capture, commit_bits);
          else ctl_update_taken(r.word);
        end
      end
      if (!cut) begin
        hub_step(cut);
        seg_update = 1'b0;
        ctl_sel = 1'b0;
        dat_sel = 1'b0;
      end
      if (cut) commits_cut++;
      else if (!r.data) ctl_commit_done(r);
      else begin
        data_captured = commit_captured;
        model_data_done(r.length);
      end
      commits_done++;
    end
  end

  function automatic int unsigned commit_push(
      bit data, bit capture, int unsigned length, logic [CTL_BITS-1:0] word,
      longint select_cycle = -1, bit early = 1'b0, int expect_result = -1, bit keep = 1'b0);
    request_t r;
    r.data = data;
    r.capture = capture;
    r.length = length;
    r.word = word;
    r.select_cycle = select_cycle;
    r.early = early;
    r.keep = keep;
    r.expect_result = expect_result;
    requests.push_back(r);
    commits_issued++;
    return commits_issued - 1;
  endfunction

  task automatic commit_wait(int unsigned ticket);
    wait (commits_done > ticket);
  endtask


  // control segment
  logic [CTL_BITS-1:0] ctl_expected;
  logic [CTL_BITS-1:0] ctl_compared;
  int unsigned ctl_last_result;

  function automatic void ctl_capture_taken();
    int unsigned state = expect_at(capture_cycle).state;
    ctl_expected = ctl.word(state);
    ctl_compared = '1;
    if (ctl.read_field == LBM_FIELD_SIGNATURE && capture_cycle < ctl.signature_settled)
      ctl_compared[31:0] = '0;
    for (int unsigned b = 0; b < 32; b++) if ($isunknown(ctl_expected[b])) ctl_compared[b] = 1'b0;
    model_capture(ctl_expected, ctl_compared);
  endfunction

  function automatic string describe_word(logic [CTL_BITS-1:0] word);
    return $sformatf(
        "state %s result %s length error %b value %h",
        state_name(
            word[34:32]
        ),
        result_name(
            word[38:35]
        ),
        word[39],
        word[31:0]
    );
  endfunction

  // a STOP, EXIT or abort acting in cycle v: no chain shift after v, no generator step
  // requested in v or later, and no data shift of cycle v
  function automatic void halt(longint v);
    longint t;
    if (bist_mode && expect_at(v).state inside {LBM_STATE_BIST, LBM_STATE_WINDOW})
      gen = gen_at_stop(v);
    gen_freeze(v);
    plan_cut(v);
    while (gen_for_shift.last(t) && t > v) gen_for_shift.delete(t);
    while (chain_shift_due.last(t) && t > v) chain_shift_due.delete(t);
    if (commit_counting) ctl.shift_count = 13'(scan_count);
    halt_cycle = v;
  endfunction

  function automatic void abort(longint a);
    note($sformatf("abort in %s", state_name(expect_at(a).state)));
    plan[a] = expect_at(a);
    halt(a);
    steady = held_cycle(LBM_STATE_ABORTED);
  endfunction

  // a test may place one update near a change of the power inputs, in a cycle whose
  // synchronized value it knows, such as cycle a of an abort
  longint update_near_power = -1;

  function automatic void ctl_update_taken(logic [CTL_BITS-1:0] word);
    int unsigned op = word[38:36];
    int unsigned field = word[35:32];
    int unsigned state = expect_at(update_cycle).state;
    bit running;
    // an update at a reset edge is lost to the reset
    if (!rst_n) return;
    if (op inside {LBM_OP_WRITE, LBM_OP_START_BIST, LBM_OP_START_SCAN} &&
        update_cycle - awake_changed < SYNC_MARGIN && update_cycle != update_near_power)
      error("test: update too close to a change of the power inputs");
    running = state inside {LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_SCAN};
    plan[update_cycle] = expect_at(update_cycle);
    ctl_last_result = ctl.apply(op, field, word[31:0], state, awake_now());
    model_update_op(word, ctl_last_result);
    if (ctl_last_result != LBM_RESULT_OK) return;
    case (op)
      LBM_OP_START_BIST: begin
        plan_bist(update_cycle);
        bist_mode = 1'b1;
        gen = ctl.field_value[LBM_FIELD_SEED];
        gen_known = 1'b1;
        chain_shifts = 0;
        loads.delete();
      end
      LBM_OP_START_SCAN: begin
        plan_cut(update_cycle);
        steady = held_cycle(LBM_STATE_SCAN);
        bist_mode = 1'b0;
        gen_for_shift.delete();
        chain_shift_due.delete();
        scan_count = 0;
        loads.delete();
      end
      LBM_OP_STOP: begin
        // an abort in the same cycle wins over STOP
        if (running && halt_cycle != update_cycle) begin
          halt(update_cycle);
          steady = held_cycle(LBM_STATE_STOPPED);
        end
      end
      LBM_OP_EXIT: begin
        if (running || halt_cycle == update_cycle) halt(update_cycle);
        plan_cut(update_cycle);
        steady = held_cycle(LBM_STATE_IDLE);
      end
      default: ;
    endcase
  endfunction

  // one control commit of 40 bits; the driver checks the captured word against the
  // prediction, and the predicted result against the one the test states
  logic [CTL_BITS-1:0] ctl_captured;

  function automatic void ctl_commit_done(request_t r);
    ctl_captured = commit_captured[CTL_BITS-1:0];
    if (r.capture) checked_captures++;
    if (r.capture && ((ctl_captured ^ model_word) & model_compared) != '0)
      error($sformatf(
            "model: control capture in cycle %0d: seen %s, model %s",
            capture_cycle,
            describe_word(
                ctl_captured
            ),
            describe_word(
                model_word
            )
            ));
    if (r.capture && ((ctl_captured ^ ctl_expected) & ctl_compared) != '0)
      error($sformatf(
            "control capture in cycle %0d: seen %s, expected %s",
            capture_cycle,
            describe_word(
                ctl_captured
            ),
            describe_word(
                ctl_expected
            )
            ));
    if (r.expect_result >= 0 && ctl_last_result != r.expect_result)
      error($sformatf(
            "test: %s field %0d predicted %s, the test expects %s",
            op_name(
                r.word[38:36]
            ),
            r.word[35:32],
            result_name(
                ctl_last_result
            ),
            result_name(
                r.expect_result
            )
            ));
  endfunction

  function automatic int unsigned ctl_push(int unsigned op, int unsigned field, logic [31:0] value,
                                           bit capture, longint select_cycle, int expect_result);
    return commit_push(1'b0, capture, CTL_BITS, ctl_word(op, field, value), select_cycle, 1'b0,
                       expect_result);
  endfunction

  task automatic ctl_commit(int unsigned op, int unsigned field, logic [31:0] value,
                            bit capture = 1'b1, longint select_cycle = -1);
    commit_wait(ctl_push(op, field, value, capture, select_cycle, -1));
  endtask

  // an op whose predicted result the test states, so the next capture shows it
  task automatic ctl_op(int unsigned op, int unsigned field, logic [31:0] value,
                        int unsigned expected_result = LBM_RESULT_OK);
    commit_wait(ctl_push(op, field, value, 1'b1, -1, expected_result));
  endtask

  task automatic write_field(int unsigned field, logic [31:0] value,
                             int unsigned expected_result = LBM_RESULT_OK);
    commit_wait(ctl_push(LBM_OP_WRITE, field, value, 1'b1, -1, expected_result));
  endtask

  task automatic status();
    commit_wait(ctl_push(LBM_OP_NOP, ctl.read_field, '0, 1'b1, -1, -1));
  endtask

  // data segment
  bank_t data_captured;

  // a commit without capture starts its count at its first shift
  bit commit_counting = 1'b0;

  function automatic void data_select_taken();
    commit_counting = 1'b0;
  endfunction

  function automatic void data_capture_taken();
    if (!rst_n || expect_at(capture_cycle).busy) return;
    gen = '0;
    gen_known = 1'b1;
    gen_schedule(capture_cycle + 1, '0);
    gen_reg_known = 1'b1;
    scan_count = 0;
    commit_counting = 1'b1;
  endfunction

  function automatic void data_shift_taken(int unsigned k, bit tdi);
    cycle_t e;
    if (!rst_n || expect_at(cycle).busy || cycle == halt_cycle) return;
    if (!commit_counting) scan_count = 0;
    commit_counting = 1'b1;
    gen = lbm_gen_step(gen, tdi);
    gen_schedule(cycle + 1, gen);
    scan_count++;
    if (scan_count > ctl.warmup()) begin
      if (gen_known) gen_for_shift[cycle+2] = gen;
      chain_shift_due[cycle+2] = 1'b1;
      e = expect_at(cycle + 2);
      e.clk_en = 1'b1;
      plan[cycle+2] = e;
    end
  endfunction

  function automatic void data_update_taken(int unsigned length, bit capture, bank_t bits);
    cycle_t e;
    if (!rst_n || expect_at(update_cycle).busy || update_cycle == halt_cycle) return;
    ctl.shift_count = 13'(scan_count);
    commit_counting = 1'b0;
    if (scan_count != ctl.warmup() + ctl.length() + DEPTH) ctl.length_error = 1'b1;
    e = expect_at(update_cycle + 1);
    e.busy = 1'b1;
    plan[update_cycle+1] = e;
    plan_window(update_cycle + 2);
  endfunction

  task automatic data_commit(int unsigned length, bit capture = 1'b1, longint select_cycle = -1);
    commit_wait(commit_push(1'b1, capture, length, '0, select_cycle));
  endtask

  // the hub decides a commit with the busy bit it samples in that cycle, and a busy
  // answer means the commit does not start
  int unsigned refusals = 0;

  task automatic hub_data_commit(input int unsigned length, input bit capture, input longint decide,
                                 output bit refused);
    wait_until(decide);
    @(negedge clk);
    refused = dat_busy === 1'b1;
    if (refused != expect_at(decide).busy)
      error($sformatf(
            "busy sampled %b at the decision, expected %b", dat_busy, expect_at(decide).busy));
    if (refused) begin
      refusals++;
      return;
    end
    data_commit(length, capture, decide + 1);
  endtask

  // a pattern sent again at every cycle until the hub takes it
  task automatic scan_pattern(int unsigned length, bit capture = 1'b1);
    bit refused = 1'b1;
    longint decide = cycle + 1;
    while (refused) begin
      hub_data_commit(length, capture, decide, refused);
      decide = cycle + 1;
    end
  endtask

  function automatic bank_t random_bank();
    bank_t bits;
    for (int unsigned w = 0; w < COMMIT_BITS / 32; w++) bits[w*32+:32] = $urandom;
    return bits;
  endfunction

  // configuration as fields written one by one
  task automatic configure(logic [31:0] seed, int unsigned patterns, int unsigned length,
                           int unsigned pulses, int unsigned interval, int unsigned settle,
                           int unsigned rate, int unsigned warmup = 32);
    field_write_t writes[$];
    writes = '{
        '{LBM_FIELD_SEED, seed},
        '{LBM_FIELD_PATTERNS, patterns},
        '{LBM_FIELD_LENGTH, length},
        '{LBM_FIELD_PULSES, pulses},
        '{LBM_FIELD_INTERVAL, interval},
        '{LBM_FIELD_SETTLE, settle},
        '{LBM_FIELD_RATE, rate},
        '{LBM_FIELD_WARMUP, warmup}
    };
    foreach (writes[i]) write_field(writes[i].field, writes[i].value);
  endtask

  // the reference model: it follows the pins cycle by cycle, and a data commit, planned before
  // its select rises, moves it ahead to the end of the commit's window
  int unsigned checked_captures = 0;
  int unsigned checked_model_captures = 0;
  int unsigned checked_model_cycles = 0;
  int unsigned checked_bank_bits = 0;
  int unsigned checked_cells = 0;
  int unsigned checked_shifts = 0;
  bit model_plan_off = 1'b0;
  // a data commit kept from the model leaves its pins unchecked until the next reset
  bit model_blind = 1'b0;
  longint model_loaded_cycle = -1;
  lbm_domain model_loaded;
  longint model_update = -1;
  logic [CTL_BITS-1:0] model_word;
  logic [CTL_BITS-1:0] model_compared;

  task automatic model_start();
    model = new(NUM_CHAINS, domain_cfg);
    model.awake = awake_in;
    model.start_trace();
    model_blind = 1'b0;
  endtask

  function automatic void model_pins();
    lbm_outputs_t out;
    longint t;
    logic [NUM_CHAINS-1:0] si;
    if (model == null) return;
    if (model.now < cycle) model.advance(cycle);
    while (model.trace.first(t) && t < cycle) model.trace.delete(t);
    if (model_blind || !model.trace.exists(cycle)) return;
    out = model.trace[cycle];
    si  = out.chain_si[NUM_CHAINS-1:0];
    checked_model_cycles++;
    if (test_mode !== out.test_mode || scan_en !== out.scan_en || clk_en !== out.clk_en ||
        dat_busy !== out.dat_busy || chain_si !== si)
      pin_error($sformatf(
                "model: pins test %b scan %b clk %b busy %b si %h, model %b %b %b %b %h",
                test_mode,
                scan_en,
                clk_en,
                dat_busy,
                chain_si,
                out.test_mode,
                out.scan_en,
                out.clk_en,
                out.dat_busy,
                si
                ));
    if (out_of_reset == 2'b11 && !out.dat_tdo_unknown && dat_tdo !== out.dat_tdo)
      pin_error($sformatf("model: o_dat_tdo %b, model %b", dat_tdo, out.dat_tdo));
  endfunction

  function automatic bit model_ready(longint t);
    return model != null && t >= model.now;
  endfunction

  function automatic void model_configure_domain();
    if (model != null) model.domain.configure(domain_cfg);
  endfunction

  function automatic void model_cycle();
    if (model == null) return;
    if (!rst_n && cycle >= model.now) model.reset(cycle);
    if (cycle == model_loaded_cycle && model_loaded != null)
      model_compare_domain(model_loaded, "load");
  endfunction

  function automatic void model_compare_domain(lbm_domain expected, string what);
    int unsigned wrong = 0;
    logic seen;
    logic predicted;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      for (int unsigned q = 0; q < domain_cfg.get_length(c); q++) begin
        if (expected.cell_unknown(c, q)) continue;
        seen = u_domain.get_cell(c, q);
        predicted = expected.get_cell(c, q);
        checked_cells++;
        if (seen !== predicted) begin
          if (wrong == 0)
            error($sformatf(
                  "model: %s, chain %0d cell %0d is %b, model %b", what, c, q, seen, predicted));
          wrong++;
        end
      end
    end
    if (wrong > 1) error($sformatf("model: %s, %0d cells differ in all", what, wrong));
  endfunction

  function automatic void model_capture(logic [CTL_BITS-1:0] expected,
                                        logic [CTL_BITS-1:0] compared);
    logic [CTL_BITS-1:0] word;
    model_compared = '0;
    if (!model_ready(capture_cycle)) return;
    word = model.capture(capture_cycle);
    checked_model_captures++;
    if (model.read_field == LBM_FIELD_SIGNATURE) compared[31:0] &= ~model.signature_unknown;
    model_word = word;
    model_compared = compared;
    if (((word ^ expected) & compared) != '0)
      error($sformatf(
            "model: capture in cycle %0d, model %s, testbench %s",
            capture_cycle,
            describe_word(
                word
            ),
            describe_word(
                expected
            )
            ));
  endfunction

  function automatic void model_update_op(logic [CTL_BITS-1:0] word, int unsigned result);
    int unsigned answer;
    if (!model_ready(update_cycle)) return;
    answer = model.update(word, update_cycle);
    if (answer != result)
      error($sformatf(
            "model: %s gives %s, testbench %s",
            op_name(
                word[38:36]
            ),
            result_name(
                answer
            ),
            result_name(
                result
            )
            ));
  endfunction

  // an early commit has no select step of its own
  function automatic void model_data_plan(bit capture, int unsigned length, longint select_cycle,
                                          bit early);
    longint update = select_cycle + !early + capture + length;
    model_update = -1;
    if (model_plan_off) model_blind = 1'b1;
    if (model_plan_off || !model_ready(select_cycle)) return;
    model.data_commit(commit_bits, length, capture, update);
    model_update = update;
  endfunction

  // responses bit by bit, and the chain loads at the start of the window
  function automatic void model_data_done(int unsigned length);
    int unsigned wrong = 0;
    if (model_update < 0) return;
    if (update_cycle != model_update) error("test: data commit off its planned cycles");
    for (int unsigned k = 0; k < length; k++) begin
      if (!model.bank_unknown[k]) checked_bank_bits++;
      if (!model.bank_unknown[k] && data_captured[k] !== model.bank[k]) begin
        if (wrong == 0)
          error($sformatf(
                "model: bank bit %0d of %0d is %b, model %b",
                k,
                length,
                data_captured[k],
                model.bank[k]
                ));
        wrong++;
      end
    end
    if (wrong > 1) error($sformatf("model: %0d bank bits differ in all", wrong));
    model_loaded_cycle = model_update + 2;
    model_loaded = model.loaded;
  endfunction

  // signature and cells against the model at the current cycle
  function automatic void model_check_signature();
    logic [31:0] known;
    if (model == null) return;
    if (model.now > cycle) begin
      error("test: model ahead of the check");
      return;
    end
    model.advance(cycle);
    known = ~model.signature_unknown;
    note($sformatf(
         "signature %h, model %h with unknown bits %h",
         ctl.signature,
         model.signature,
         model.signature_unknown
         ));
    if (((model.signature ^ ctl.signature) & known) != '0)
      error($sformatf(
            "model: signature %h (unknown bits %h), testbench %h",
            model.signature,
            model.signature_unknown,
            ctl.signature
            ));
    model_compare_domain(model.domain, "cells");
  endfunction

  function automatic void model_check_run(logic [31:0] signature);
    if (signature !== ctl.signature) return;
    model_check_signature();
  endfunction

  function automatic void model_check_commit();
    if (model == null || model.now > cycle) return;
    model.advance(cycle);
    model_compare_domain(model.domain, "after the window");
  endfunction

  // i_rst_n changes half a step after a rising edge, or with +reset_at_edge by a nonblocking
  // assignment at the edge, as a reset synchronizer flop drives it. The companion samples the
  // old value at that edge in both cases.
  bit reset_at_edge = 1'b0;

  task automatic drive_reset(bit value);
    @(posedge clk);
    if (reset_at_edge) begin
      rst_n <= value;
      #0.5;
    end else begin
      #0.5;
      rst_n = value;
    end
  endtask

  // reset and power: i_rst_n low at `edges` rising edges, the first of them ending cycle
  // reset_from; a commit may start in the first cycle after the reset
  longint reset_from = -1;

  task automatic reset_companion(int unsigned edges = 4, bit first_commit = 1'b0,
                                 bit first_capture = 1'b1, logic [CTL_BITS-1:0] first_word = '0,
                                 int unsigned first_length = CTL_BITS, bit first_data = 1'b0);
    int unsigned ticket;
    if (edges == 0) error("test: reset of no edge");
    if (model != null) wait_until(model.now);
    drive_reset(1'b0);
    reset_from = cycle;
    if (edges > 1) wait_cycles(edges - 1);
    after_monitor();
    ctl.reset();
    plan.delete();
    steady = CYCLE_IDLE;
    window_ended = 1'b0;
    halt_cycle = -1;
    gen = '0;
    gen_known = 1'b1;
    gen_next.delete();
    gen_reg = '0;
    gen_before = '0;
    gen_reg_known = 1'b1;
    gen_before_known = 1'b1;
    bist_mode = 1'b0;
    gen_for_shift.delete();
    chain_shift_due.delete();
    loads.delete();
    chain_shifts = 0;
    scan_count = 0;
    commit_counting = 1'b0;

    // the model never saw the cells that a commit kept from it shifted, and after a reset of one
    // edge they still reach o_dat_tdo before the domain's held reset clears them
    if (model_blind && model != null) model.domain.set_all_unknown();
    model_blind = 1'b0;
    if (first_commit)
      ticket = commit_push(first_data, first_capture, first_length, first_word, cycle + 1, 1'b1);
    drive_reset(1'b1);
    checking = 1'b1;
    if (first_commit) commit_wait(ticket);
  endtask

  // a change of the power inputs in cycle `at`, or in the next cycle the model allows; a fall
  // in test mode aborts two cycles later, in cycle a
  task automatic set_power(bit good, bit wake, bit settle = 1'b1, longint at = -1);
    bit was_awake = awake_in;
    if (at >= 0) begin
      if (power_told != at) power_tell(good && wake, at);
      wait_until(at - 1);
    end else if (model != null) begin
      wait_until(model.now + 1);
    end
    @(posedge clk);
    #3;
    if (at >= 0 && cycle != at)
      error($sformatf("test: power change in cycle %0d, not %0d", cycle, at));
    pwr_good = good;
    wake_req = wake;
    if ((good && wake) != was_awake) begin
      awake_changed = cycle;
      if (model != null && power_told != cycle) void'(model.power_input(good && wake, cycle));
      if (!(good && wake)) begin
        power_fell = cycle;
        abort_due  = cycle + 2;
      end
    end
    if (settle) wait_cycles(SYNC_MARGIN + 1);
  endtask

  // the model learns of a power change ahead of it, for a data commit planned across it
  function automatic void power_tell(bit awake, longint at);
    if (model != null && awake != awake_in) void'(model.power_input(awake, at));
    power_told = at;
  endfunction

  // domain: chain 0 as long as the chain length field, the others mixed
  task automatic setup_domain(int unsigned length, int unsigned seed);
    int unsigned lengths[NUM_CHAINS];
    void'($urandom(seed));
    domain_cfg = new(NUM_CHAINS);
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      lengths[c] = (c == 0) ? length : 1 + $urandom_range(length - 1);
      if (lengths[c] > MAX_LENGTH) lengths[c] = MAX_LENGTH;
      domain_cfg.set_length(c, lengths[c]);
    end
    domain_cfg.draw_table(seed);
    u_domain.configure(domain_cfg);
  endtask

  // an unknown source whose value feeds no other cell, so only its own chain carries it
  task automatic isolate_cell(int unsigned chain, int unsigned position);
    int unsigned target = domain_cfg.index(chain, position);
    int unsigned self_chain[3];
    int unsigned self_cell[3];
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      for (int unsigned q = 0; q < domain_cfg.get_length(c); q++) begin
        int unsigned y = domain_cfg.index(c, q);
        for (int unsigned k = 0; k < domain_cfg.sources[y]; k++) begin
          if (domain_cfg.source_of(y, k) == target && y != target) begin
            self_chain = '{c, c, c};
            self_cell  = '{q, q, q};
            domain_cfg.set_function(c, q, FUNC_BUF, self_chain, self_cell, 1);
          end
        end
      end
    end
    domain_cfg.clear_slow_path();
    domain_cfg.set_fault(chain, position, FAULT_X);
  endtask

  `include "tests_ctl.svh"
  `include "tests_bist.svh"
  `include "tests_scan.svh"
  `include "tests_stop.svh"

  // one process per test, so that the simulator compiles each apart
  bit started = 1'b0;
  bit finished = 1'b0;

  initial begin
    wait (started);
    if (test_name == "unit_lbist_reset_values") begin
      test_reset_values();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_fields") begin
      test_fields();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_ops") begin
      test_ops();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_bist_signature") begin
      test_bist_signature();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_bist_rates") begin
      test_bist_rates();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_window") begin
      test_window();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_mask") begin
      test_mask();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_scan") begin
      test_scan();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_scan_length") begin
      test_scan_length();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_scan_busy") begin
      test_scan_busy();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_scan_lb3") begin
      test_scan_lb3();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_stop") begin
      test_stop();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_power") begin
      test_power();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_reset_run") begin
      test_reset_run();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_reset_first") begin
      test_reset_first();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_reset_data") begin
      test_reset_data();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_random") begin
      test_random();
      finished = 1'b1;
    end
  end

  `include "tests_cover.svh"

  // each process draws its random stream from the processes declared before it, so a test
  // added later goes last and leaves the streams of the tests above as they were
  initial begin
    wait (started);
    if (test_name == "unit_lbist_reset_short") begin
      test_reset_short();
      finished = 1'b1;
    end
  end

  initial begin
    wait (started);
    if (test_name == "unit_lbist_reset_refused") begin
      test_reset_refused();
      finished = 1'b1;
    end
  end

  `include "tests_power.svh"

  initial begin
    int unsigned seed;
    string names[$] = '{
        "unit_lbist_reset_values",
        "unit_lbist_fields",
        "unit_lbist_ops",
        "unit_lbist_bist_signature",
        "unit_lbist_bist_rates",
        "unit_lbist_window",
        "unit_lbist_mask",
        "unit_lbist_scan",
        "unit_lbist_scan_length",
        "unit_lbist_scan_busy",
        "unit_lbist_scan_lb3",
        "unit_lbist_stop",
        "unit_lbist_power",
        "unit_lbist_reset_run",
        "unit_lbist_reset_first",
        "unit_lbist_reset_data",
        "unit_lbist_reset_short",
        "unit_lbist_reset_refused",
        "unit_lbist_random"
    };
    names = {names, cover_names, power_names};
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_lbist_reset_values";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    trace = $test$plusargs("trace");
    reset_at_edge = $test$plusargs("reset_at_edge");
    if (reset_at_edge) note("reset driven at the rising edge");
    ctl = new(NUM_CHAINS);
    domain_cfg = new(NUM_CHAINS);
    if (names.find_first_index(n) with (n == test_name).size() == 0) begin
      $display("FAIL %s: no such test", test_name);
      $error("no such test");
      $finish;
    end
    started = 1'b1;
    wait (finished);
    note($sformatf(
         "checked %0d control captures (%0d against the model), %0d cycles of pins against the model, %0d chain shifts, %0d bank bits and %0d cells against the model",
         checked_captures,
         checked_model_captures,
         checked_model_cycles,
         checked_shifts,
         checked_bank_bits,
         checked_cells
         ));

    if (errors != 0) begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $error("%0d errors", errors);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  end

endmodule
