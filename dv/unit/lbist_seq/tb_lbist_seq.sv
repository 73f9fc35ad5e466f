module tb_lbist_seq;
  import sbr_lbist_pkg::*;

  localparam int TAIL = 12;
  localparam int OP_GAP = 45;
  localparam int NEVER = 32'h7fff_ffff;

  typedef enum int {
    HALT_NONE,
    HALT_STOP,
    HALT_EXIT,
    HALT_POWER
  } halt_e;

  typedef struct {
    int patterns;
    int length;
    int pulses;
    int interval;
    int settle;
    int rate;
    int warmup;
  } run_cfg_t;

  typedef struct {
    bit capture;
    int bits;
    int gap;
    bit poke;
    bit noise;
  } commit_t;

  typedef struct packed {
    bit start_bist;
    bit start_scan;
    bit stop;
    bit exit_op;
    bit sleep;
    bit dat_sel;
    bit capture;
    bit shift;
    bit update;
    bit tdi;
  } stim_t;

  typedef struct {
    bit     regs;
    bit     test_mode;
    bit     scan_en;
    bit     clk_en;
    bit     busy;
    state_e state;
    bit     take;
    bit     comb_known;
    bit     step;
    bit     inject;
    bit     load;
    bit     clear;
    int     pattern_count;
    int     shift_count;
    int     length_error;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // sequencer
  cfg_t                    cfg;
  stim_t                   drive;
  state_e                  state;
  logic                    test_mode;
  logic                    scan_en;
  logic                    clk_en;
  logic                    dat_busy;
  logic                    gen_enable;
  logic                    gen_load;
  logic                    gen_clear;
  logic                    gen_step;
  logic                    gen_inject;
  logic                    misr_clear;
  logic                    misr_take;
  logic   [PATTERNS_W-1:0] pattern_count;
  logic   [   COUNT_W-1:0] shift_count;
  logic                    length_error;

  sbr_lbist_seq u_seq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_awake        (!drive.sleep),
      .i_cfg          (cfg),
      .i_start_bist   (drive.start_bist),
      .i_start_scan   (drive.start_scan),
      .i_stop         (drive.stop),
      .i_exit         (drive.exit_op),
      .i_dat_sel      (drive.dat_sel),
      .i_capture      (drive.capture),
      .i_shift        (drive.shift),
      .i_update       (drive.update),
      .i_tdi          (drive.tdi),
      .o_state        (state),
      .o_test_mode    (test_mode),
      .o_scan_en      (scan_en),
      .o_clk_en       (clk_en),
      .o_dat_busy     (dat_busy),
      .o_gen_enable   (gen_enable),
      .o_gen_load     (gen_load),
      .o_gen_clear    (gen_clear),
      .o_gen_step     (gen_step),
      .o_gen_inject   (gen_inject),
      .o_misr_clear   (misr_clear),
      .o_misr_take    (misr_take),
      .o_pattern_count(pattern_count),
      .o_shift_count  (shift_count),
      .o_length_error (length_error)
  );

  string test_name;
  int errors = 0;
  int checked = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL %s at cycle %0d: %s", test_name, cycle, message);
    if (errors >= 10) $finish;
  endtask

  // stimulus and expectations by cycle
  stim_t   stim[int];
  expect_t plan[int];

  always @(negedge clk) drive <= stim.exists(cycle) ? stim[cycle] : '0;

  task automatic compare_bit(input string name, input logic seen, input bit expected);
    if (seen !== expected) fail($sformatf("%s is %b, expected %b", name, seen, expected));
  endtask

  task automatic compare(input expect_t e);
    checked++;
    compare_bit("gen_load", gen_load, e.load);
    compare_bit("misr_clear", misr_clear, e.load);
    // in a halt cycle the generator takes no step, and its other controls are not specified
    if (e.comb_known) begin
      compare_bit("gen_clear", gen_clear, e.clear);
      compare_bit("gen_inject", gen_inject, e.inject);
      compare_bit("gen_step", gen_step, e.step);
    end else begin
      compare_bit("gen_step in the halt cycle", gen_step, 1'b0);
    end
    if (!e.regs) return;
    compare_bit("test_mode", test_mode, e.test_mode);
    compare_bit("scan_en", scan_en, e.scan_en);
    compare_bit("clk_en", clk_en, e.clk_en);
    compare_bit("dat_busy", dat_busy, e.busy);
    compare_bit("misr_take", misr_take, e.take);
    if (state !== e.state)
      fail($sformatf("state is %s, expected %s", state.name(), e.state.name()));
    if (e.pattern_count >= 0 && int'(pattern_count) != e.pattern_count) begin
      fail($sformatf("pattern count is %0d, expected %0d", pattern_count, e.pattern_count));
    end
    if (e.shift_count >= 0 && int'(shift_count) != e.shift_count) begin
      fail($sformatf("shift count is %0d, expected %0d", shift_count, e.shift_count));
    end
    if (e.length_error >= 0 && int'(length_error) != e.length_error) begin
      fail($sformatf("length error is %b, expected %0d", length_error, e.length_error));
    end
  endtask

  logic gen_enable_d = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (plan.exists(cycle)) compare(plan[cycle]);
      if (gen_enable_d !== test_mode) fail("generator enable does not lead test mode by one cycle");
    end
    gen_enable_d <= rst_n && gen_enable;
  end

  function automatic cfg_t to_cfg(input run_cfg_t c);
    cfg_t result;
    result.seed         = 32'h1234_5679;
    result.patterns     = PATTERNS_W'(c.patterns);
    result.length       = LENGTH_W'(c.length);
    result.pulses_m1    = PULSES_W'(c.pulses - 1);
    result.interval_log = LOG_STEP_W'($clog2(c.interval));
    result.settle       = SETTLE_W'(c.settle);
    result.rate_log     = LOG_STEP_W'($clog2(c.rate));
    result.warmup       = WARMUP_W'(c.warmup);
    return result;
  endfunction

  function automatic expect_t quiet(input state_e s, input bit test);
    expect_t e;
    e.regs          = 1'b1;
    e.test_mode     = test;
    e.scan_en       = 1'b0;
    e.clk_en        = 1'b0;
    e.busy          = 1'b1;
    e.state         = s;
    e.take          = 1'b0;
    e.comb_known    = 1'b1;
    e.step          = 1'b0;
    e.inject        = 1'b0;
    e.load          = 1'b0;
    e.clear         = 1'b0;
    e.pattern_count = -1;
    e.shift_count   = -1;
    e.length_error  = -1;
    return e;
  endfunction

  function automatic state_e halted_state(input halt_e kind);
    case (kind)
      HALT_STOP: return STATE_STOPPED;
      HALT_EXIT: return STATE_IDLE;
      default:   return STATE_ABORTED;
    endcase
  endfunction

  task automatic wait_cycle(input int target);
    while (cycle < target) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic set_halt(input int h, input halt_e kind, input int last);
    if (h == NEVER) return;
    case (kind)
      HALT_STOP: stim[h].stop = 1'b1;
      HALT_EXIT: stim[h].exit_op = 1'b1;
      HALT_POWER: for (int t = h; t <= last; t++) stim[t].sleep = 1'b1;
      default: ;
    endcase
  endtask

  // a halted scenario leaves no stimulus for the next one
  task automatic drop_stimulus_after(input int last);
    int late[$];
    foreach (stim[t]) if (t > last) late.push_back(t);
    foreach (late[i]) stim.delete(late[i]);
  endtask

  // logic BIST run from START_BIST in cycle v
  task automatic run_bist(input run_cfg_t c, input int halt_offset, input halt_e kind);
    int v;
    int period;
    int e;
    int done;
    int h;
    int last;
    int total;
    int window_start[$];
    int window_end[$];
    int shift_group[int];
    bit pulse_at[int];
    bit stopped_in_run;

    cfg = to_cfg(c);
    v = cycle + 2;
    period = (c.length - 1) * c.rate + 2 * c.settle + (c.pulses - 1) * c.interval + 5;
    for (int p = 0; p <= c.patterns; p++) begin
      int start = v + 3 + p * period;
      for (int k = 0; k < c.length; k++) shift_group[start+k*c.rate] = p;
      if (p < c.patterns) begin
        int a = start + (c.length - 1) * c.rate + 1;
        window_start.push_back(a);
        window_end.push_back(a + 2 * c.settle + (c.pulses - 1) * c.interval + 2);
        for (int k = 0; k < c.pulses; k++) pulse_at[a+1+c.settle+k*c.interval] = 1'b1;
      end
    end
    e = v + 3 + c.patterns * period + (c.length - 1) * c.rate;
    done = e + 2;
    total = (c.patterns + 1) * (c.length - 1) * c.rate
        + c.patterns * (2 * c.settle + (c.pulses - 1) * c.interval + 5) + 5;
    if (done - v != total) fail($sformatf("run time %0d differs from T = %0d", done - v, total));

    h = kind == HALT_NONE ? NEVER : v + halt_offset;
    if (h > done + TAIL / 2) h = NEVER;
    last = (h < done ? h : done) + TAIL;
    stopped_in_run = h < done;
    stim[v].start_bist = 1'b1;
    set_halt(h, kind, last);

    for (int t = v; t <= last; t++) begin
      expect_t x;
      int windows_before = 0;
      bit in_window = 1'b0;
      bit halted = t > h && (kind != HALT_STOP || stopped_in_run);
      for (int i = 0; i < window_start.size(); i++) begin
        if (window_end[i] < t && window_end[i] <= h) windows_before++;
        if (t >= window_start[i] && t <= window_end[i]) in_window = 1'b1;
      end

      if (halted) begin
        x = quiet(halted_state(kind), kind == HALT_STOP);
        x.take = t == h + 1 && shift_group.exists(h) && shift_group[h] > 0;
      end else begin
        x = quiet(t >= done ? STATE_DONE : in_window ? STATE_WINDOW : STATE_BIST, 1'b1);
        x.scan_en = t <= e && !in_window;
        for (int i = 0; i < window_end.size(); i++) if (t == window_end[i]) x.scan_en = 1'b1;
        x.clk_en = shift_group.exists(t) || pulse_at.exists(t);
        x.take   = shift_group.exists(t - 1) && shift_group[t-1] > 0;
        x.step   = shift_group.exists(t + 2) && t < h;
      end
      if (t == h) x.comb_known = 1'b0;
      x.pattern_count = windows_before;
      x.length_error  = 0;
      if (t == v) begin
        x.regs = 1'b0;
        x.load = 1'b1;
      end
      plan[t] = x;
    end
    wait_cycle(last + 1);
    if (kind == HALT_POWER) wait_cycle(cycle + 2);
  endtask

  // compressed scan from START_SCAN in cycle v, one pattern per commit
  task automatic run_scan(input run_cfg_t c, input commit_t commits[$], input int halt_offset,
                          input halt_e kind);
    int v;
    int h;
    int cur;
    int last;
    int pattern_bits;
    int shift_at[int];
    bit bit_at[int];
    int chain_at[int];
    bit capture_at[int];
    bit update_at[int];
    bit pulse_at[int];
    int window_start[$];
    int window_end[$];
    int count;
    int error;
    bit fresh;

    cfg = to_cfg(c);
    pattern_bits = c.warmup + c.length + 4;
    v = cycle + 2;
    stim[v].start_scan = 1'b1;
    cur = v + 1;
    foreach (commits[i]) begin
      int first;
      int u;
      int a;
      int r;
      int start = cur + commits[i].gap;
      if (commits[i].noise) begin
        // a control-segment commit in the gap, seen by the data segment with its select low
        for (int t = cur; t < start; t++) stim[t].shift = 1'b1;
      end
      for (int t = start; t <= start + commits[i].capture + commits[i].bits; t++) begin
        stim[t].dat_sel = 1'b1;
      end
      if (commits[i].capture) begin
        stim[start].capture = 1'b1;
        capture_at[start]   = 1'b1;
      end
      first = start + commits[i].capture;
      for (int k = 0; k < commits[i].bits; k++) begin
        bit b = 1'($urandom);
        stim[first+k].shift = 1'b1;
        stim[first+k].tdi = b;
        shift_at[first+k] = k;
        bit_at[first+k] = b;
        if (k >= c.warmup) chain_at[first+k+2] = k;
      end
      u = first + commits[i].bits;
      stim[u].update = 1'b1;
      update_at[u] = commits[i].bits != pattern_bits;
      a = u + 2;
      r = a + 2 * c.settle + (c.pulses - 1) * c.interval + 2;
      window_start.push_back(a);
      window_end.push_back(r);
      for (int k = 0; k < c.pulses; k++) pulse_at[a+1+c.settle+k*c.interval] = 1'b1;
      if (commits[i].poke) begin
        // the hub never does this, and the sequencer must ignore it
        stim[u+1] = '{dat_sel: 1'b1, shift: 1'b1, tdi: 1'b1, default: 1'b0};
        stim[a+1] = '{dat_sel: 1'b1, capture: 1'b1, default: 1'b0};
        stim[r]   = '{dat_sel: 1'b1, update: 1'b1, default: 1'b0};
      end
      cur = r + 1;
    end

    h = kind == HALT_NONE ? NEVER : v + halt_offset;
    // an op comes through the control segment, so never while the data segment is selected
    if (kind == HALT_STOP || kind == HALT_EXIT) while (stim.exists(h) && stim[h].dat_sel) h++;
    if (h > cur + TAIL / 2) h = NEVER;
    last = (h < cur ? h : cur) + TAIL;
    set_halt(h, kind, last);
    drop_stimulus_after(last);

    count = 0;
    error = 0;
    fresh = 1'b1;
    for (int t = v; t <= last; t++) begin
      expect_t x;
      int windows_before = 0;
      bit in_window = 1'b0;
      bit busy = 1'b0;
      for (int i = 0; i < window_start.size(); i++) begin
        if (window_end[i] < t && window_end[i] <= h) windows_before++;
        if (t >= window_start[i] && t <= window_end[i]) in_window = 1'b1;
        if (t >= window_start[i] - 1 && t <= window_end[i]) busy = 1'b1;
      end

      if (t > h) begin
        x = quiet(halted_state(kind), kind == HALT_STOP);
      end else begin
        x = quiet(in_window ? STATE_WINDOW : STATE_SCAN, 1'b1);
        x.busy = busy || in_window;
        x.scan_en = !in_window;
        for (int i = 0; i < window_end.size(); i++) if (t == window_end[i]) x.scan_en = 1'b1;
        x.clk_en = chain_at.exists(t) || pulse_at.exists(t);
        x.step   = shift_at.exists(t) && t < h;
        x.inject = x.step && bit_at[t];
        x.clear  = capture_at.exists(t) && t < h;
      end
      if (t == h) x.comb_known = 1'b0;
      x.pattern_count = windows_before;
      x.shift_count   = count;
      x.length_error  = error;
      if (t == v) x.regs = 1'b0;
      plan[t] = x;

      // counts seen from the next cycle; the data segment is closed from the halt on
      if (t < h && t > v) begin
        if (capture_at.exists(t)) begin
          count = 0;
          fresh = 1'b0;
        end else if (shift_at.exists(t)) begin
          count = (fresh ? 0 : count) + 1;
          fresh = 1'b0;
        end else if (update_at.exists(t)) begin
          if (update_at[t]) error = 1;
          fresh = 1'b1;
        end
      end
      if (t == h && kind == HALT_EXIT) error = 0;
    end
    wait_cycle(last + 1);
    if (kind == HALT_POWER) wait_cycle(cycle + 2);
  endtask

  // ops that leave a finished run
  task automatic op(input halt_e kind, input state_e expected, input bit test);
    int v = cycle + 2;
    set_halt(v, kind, v);
    for (int t = v + 1; t <= v + 3; t++) plan[t] = quiet(expected, test);
    wait_cycle(v + 4);
  endtask

  task automatic wait_between_ops();
    wait_cycle(cycle + OP_GAP);
  endtask

  function automatic run_cfg_t make_cfg(input int patterns, input int length, input int pulses,
                                        input int interval, input int settle, input int rate,
                                        input int warmup);
    run_cfg_t c;
    c.patterns = patterns;
    c.length   = length;
    c.pulses   = pulses;
    c.interval = interval;
    c.settle   = settle;
    c.rate     = rate;
    c.warmup   = warmup;
    return c;
  endfunction

  function automatic run_cfg_t random_cfg();
    return make_cfg(
        $urandom_range(
            1, 4
        ),
        $urandom_range(
            1, 24
        ),
        $urandom_range(
            1, 4
        ),
        1 << $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 7
        ),
        1 << $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 20)
    );
  endfunction

  function automatic commit_t make_commit(input bit capture, input int bits, input int gap,
                                          input bit poke, input bit noise);
    commit_t result;
    result.capture = capture;
    result.bits    = bits;
    result.gap     = gap;
    result.poke    = poke;
    result.noise   = noise;
    return result;
  endfunction

  function automatic int run_length(input run_cfg_t c);
    return (c.patterns + 1) * (c.length - 1) * c.rate
        + c.patterns * (2 * c.settle + (c.pulses - 1) * c.interval + 5) + 5;
  endfunction

  // reset in the middle of a run
  task automatic reset_mid_run(input run_cfg_t c);
    int v;
    cfg = to_cfg(c);
    v = cycle + 2;
    stim[v].start_bist = 1'b1;
    wait_cycle(v + 3 + c.length);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (test_mode || scan_en || clk_en || !dat_busy || state != STATE_IDLE || misr_take
        || pattern_count != '0 || length_error) begin
      fail("outputs in reset: busy not high or another output not low");
    end
    @(negedge clk);
    rst_n = 1'b1;
    if (!dat_busy) fail("busy not high as reset ends");
    @(negedge clk);
    if (!dat_busy || state != STATE_IDLE || test_mode) fail("state after reset");
  endtask

  task automatic directed();
    run_cfg_t c;
    commit_t commits[$];
    int bits;

    // defaults, then the corners of every field
    c = make_cfg(1, 32, 2, 1, 1, 1, 32);
    run_bist(c, 0, HALT_NONE);
    wait_between_ops();
    run_bist(make_cfg(3, 1, 1, 1, 0, 1, 0), 0, HALT_NONE);
    wait_between_ops();
    run_bist(make_cfg(2, 5, 4, 8, 7, 8, 0), 0, HALT_NONE);
    wait_between_ops();
    run_bist(make_cfg(4, 3, 4, 1, 0, 2, 0), 0, HALT_NONE);
    wait_between_ops();
    run_bist(make_cfg(2, 7, 3, 2, 3, 4, 0), 0, HALT_NONE);
    wait_between_ops();
    run_bist(make_cfg(2, 4096, 1, 1, 0, 1, 0), 0, HALT_NONE);
    wait_between_ops();

    // a start from DONE and from STOPPED
    c = make_cfg(2, 6, 2, 2, 2, 2, 0);
    run_bist(c, 0, HALT_NONE);
    wait_between_ops();
    run_bist(c, 20, HALT_STOP);
    wait_between_ops();
    op(HALT_STOP, STATE_STOPPED, 1'b1);
    wait_between_ops();
    run_bist(c, 0, HALT_NONE);
    wait_between_ops();

    // stop on the last group shift, in the window, on a pulse and in r
    c = make_cfg(2, 6, 3, 2, 2, 1, 0);
    run_bist(c, 3 + 5, HALT_STOP);
    wait_between_ops();
    run_bist(c, 3 + 5 + 1 + 1, HALT_STOP);
    wait_between_ops();
    run_bist(c, 3 + 5 + 1 + 3, HALT_STOP);
    wait_between_ops();
    run_bist(c, 3 + 5 + 1 + 2 * 2 + 2 * 2 + 2, HALT_STOP);
    wait_between_ops();
    run_bist(c, 3 + 5 + 1 + 2 * 2 + 2 * 2 + 2 + 8, HALT_STOP);
    wait_between_ops();
    op(HALT_EXIT, STATE_IDLE, 1'b0);
    wait_between_ops();

    // exit and power during a run and in DONE
    run_bist(c, 25, HALT_EXIT);
    wait_between_ops();
    run_bist(c, 17, HALT_POWER);
    wait_between_ops();
    run_bist(c, run_length(c) + 4, HALT_POWER);
    wait_between_ops();
    run_bist(c, run_length(c) + 4, HALT_EXIT);
    wait_between_ops();

    // a power fall outside test mode changes nothing
    for (int t = cycle + 2; t < cycle + 8; t++) stim[t].sleep = 1'b1;
    for (int t = cycle + 2; t < cycle + 10; t++) plan[t] = quiet(STATE_IDLE, 1'b0);
    wait_cycle(cycle + 10);

    // compressed scan: exact commits, short and long ones, one without capture
    c = make_cfg(1, 10, 2, 2, 1, 1, 3);
    bits = c.warmup + c.length + 4;
    commits = '{
        make_commit(1'b1, bits, 5, 1'b0, 1'b0),
        make_commit(1'b1, bits, 0, 1'b0, 1'b0),
        make_commit(1'b1, bits - 1, 7, 1'b1, 1'b1),
        make_commit(1'b1, bits, 2, 1'b0, 1'b0),
        make_commit(1'b0, bits, 3, 1'b0, 1'b0),
        make_commit(1'b1, bits + 3, 1, 1'b0, 1'b0),
        make_commit(1'b1, 2, 1, 1'b0, 1'b0)
    };
    run_scan(c, commits, 0, HALT_NONE);
    op(HALT_STOP, STATE_STOPPED, 1'b1);
    wait_between_ops();

    c = make_cfg(1, 1, 4, 8, 7, 1, 0);
    bits = c.warmup + c.length + 4;
    commits = '{make_commit(1'b1, bits, 0, 1'b0, 1'b0), make_commit(1'b0, bits, 0, 1'b1, 1'b0)};
    run_scan(c, commits, 0, HALT_NONE);
    op(HALT_STOP, STATE_STOPPED, 1'b1);
    wait_between_ops();
    run_scan(c, commits, 9, HALT_STOP);
    wait_between_ops();
    run_scan(c, commits, 3 + bits, HALT_EXIT);
    wait_between_ops();
    run_scan(c, commits, 3, HALT_POWER);
    wait_between_ops();

    // long commit at the length limit
    c = make_cfg(1, 4096 - 255 - 4, 1, 1, 0, 1, 255);
    bits = c.warmup + c.length + 4;
    commits = '{make_commit(1'b1, bits, 0, 1'b0, 1'b0), make_commit(1'b1, bits, 0, 1'b0, 1'b0)};
    run_scan(c, commits, 0, HALT_NONE);
    op(HALT_EXIT, STATE_IDLE, 1'b0);
    wait_between_ops();

    reset_mid_run(make_cfg(2, 8, 2, 1, 1, 1, 0));
    wait_between_ops();
  endtask

  task automatic random_runs(input int runs);
    for (int n = 0; n < runs; n++) begin
      run_cfg_t c = random_cfg();
      halt_e kind = halt_e'($urandom_range(0, 3));
      int offset;
      if ($urandom_range(0, 1) == 0) begin
        offset = $urandom_range(1, run_length(c) + 3);
        run_bist(c, offset, $urandom_range(0, 2) == 0 ? HALT_NONE : kind);
      end else begin
        commit_t commits[$];
        int bits = c.warmup + c.length + 4;
        int span = 0;
        for (int i = $urandom_range(1, 5); i > 0; i--) begin
          int length = $urandom_range(0, 3) == 0 ? $urandom_range(1, bits + 4) : bits;
          commits.push_back(make_commit(
                            1'($urandom),
                            length,
                            $urandom_range(
                                0, 6
                            ),
                            $urandom_range(
                                0, 5
                            ) == 0,
                            $urandom_range(
                                0, 4) == 0
                            ));
          span += length + 40;
        end
        offset = $urandom_range(1, span);
        run_scan(c, commits, offset, $urandom_range(0, 2) == 0 ? HALT_NONE : kind);
        if (state == STATE_SCAN) op(HALT_STOP, STATE_STOPPED, 1'b1);
      end
      wait_between_ops();
      if ($urandom_range(0, 3) == 0) begin
        op(HALT_EXIT, STATE_IDLE, 1'b0);
        wait_between_ops();
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_lbist_seq_directed";
    void'($urandom(seed));
    cfg = to_cfg(make_cfg(1, 32, 2, 1, 1, 1, 32));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (test_name == "unit_lbist_seq_directed") directed();
    else if (test_name == "unit_lbist_seq_random") random_runs(200);
    else fail("unknown test");

    if (checked == 0) fail("nothing checked");
    if (errors == 0) $display("PASS %s (%0d cycles checked)", test_name, checked);
    $finish;
  end

endmodule
