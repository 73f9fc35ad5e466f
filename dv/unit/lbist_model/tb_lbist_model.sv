`timescale 1ns / 1ps

module tb_lbist_model;
  import sbr_domain_pkg::*;
  import sbr_lbist_model_pkg::*;

  localparam int unsigned NUM_CHAINS = 5;
  localparam int unsigned MAX_LENGTH = 16;
  localparam int unsigned LENGTHS[NUM_CHAINS] = '{16, 13, 9, 5, 1};

  logic clk = 1'b0;
  logic wake = 1'b1;
  logic test_mode = 1'b0;
  logic scan_en = 1'b0;
  logic clk_en = 1'b0;
  logic [NUM_CHAINS-1:0] chain_si = '0;
  logic [NUM_CHAINS-1:0] chain_so;

  always #1 clk = ~clk;

  sbr_domain #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_LENGTH(MAX_LENGTH)
  ) u_domain (
      .i_clk      (clk),
      .i_wake     (wake),
      .i_test_mode(test_mode),
      .i_scan_en  (scan_en),
      .i_clk_en   (clk_en),
      .i_chain_si (chain_si),
      .o_chain_so (chain_so)
  );

  // error reporting; the first error ends the test
  string test_name = "unit_lbist_model";
  bit reported = 0;
  bit passed = 0;
  int unsigned checks = 0;

  function automatic void fail(string msg);
    $display("%0t: %s", $time, msg);
    if (!reported) $display("FAIL %s: %s", test_name, msg);
    reported = 1;
    $fatal(1, "%s", msg);
  endfunction

  final begin
    if (!reported && !passed) $display("FAIL %s: stopped at %0t", test_name, $time);
  end

  sbr_domain_cfg cfg;
  lbm_domain reference;
  bit four_state;

  // one hub cycle: the reference takes the inputs that stand before the edge, and the
  // inputs of the next cycle change after it, as the companion's flops do
  task automatic drive(bit next_test_mode, bit next_scan_en, bit next_clk_en,
                       logic [NUM_CHAINS-1:0] next_si);
    @(posedge clk);
    reference.step(wake, test_mode, scan_en, clk_en, 64'(chain_si));
    test_mode <= next_test_mode;
    scan_en <= next_scan_en;
    clk_en <= next_clk_en;
    chain_si <= next_si;
    #0.5;
    compare_cells(reference, "");
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) drive(test_mode, scan_en, 1'b0, $urandom);
  endtask

  function automatic void compare_cells(lbm_domain expected, string where);
    for (int unsigned c = 0; c < NUM_CHAINS; c++)
    for (int unsigned q = 0; q < cfg.get_length(c); q++) begin
      logic seen = u_domain.get_cell(c, q);
      if (!expected.cell_unknown(c, q)) begin
        checks++;
        if (seen !== expected.get_cell(c, q))
          fail(
              $sformatf(
              "%s chain %0d cell %0d is %b, expected %b", where, c, q, seen, expected.get_cell(c, q)
              ));
      end
    end
  endfunction

  function automatic void check_counters(lbm_domain expected);
    if (u_domain.shift_count != expected.shift_count ||
        u_domain.capture_count != expected.capture_count ||
        u_domain.scan_en_changes_clocked != expected.scan_en_changes_clocked ||
        u_domain.clk_en_outside_test != expected.clk_en_outside_test ||
        u_domain.shifts_in_reset != expected.shifts_in_reset ||
        u_domain.held_reset != expected.held_reset)
      fail($sformatf(
           "counters %0d %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d %0d",
           u_domain.shift_count,
           u_domain.capture_count,
           u_domain.scan_en_changes_clocked,
           u_domain.clk_en_outside_test,
           u_domain.shifts_in_reset,
           u_domain.held_reset,
           expected.shift_count,
           expected.capture_count,
           expected.scan_en_changes_clocked,
           expected.clk_en_outside_test,
           expected.shifts_in_reset,
           expected.held_reset
           ));
  endfunction

  function automatic void reconfigure();
    u_domain.configure(cfg);
    reference.configure(cfg);
  endfunction

  // a full load of random data at one shift every `rate` cycles
  task automatic load(int unsigned rate);
    for (int unsigned k = 0; k < MAX_LENGTH; k++) begin
      drive(1'b1, 1'b1, 1'b1, $urandom);
      repeat (rate - 1) drive(1'b1, 1'b1, 1'b0, $urandom);
    end
  endtask

  // a capture window as the specification draws it
  task automatic window(int unsigned settle, int unsigned pulses, int unsigned interval);
    drive(1'b1, 1'b0, 1'b0, $urandom);
    repeat (settle) drive(1'b1, 1'b0, 1'b0, $urandom);
    for (int unsigned k = 0; k < pulses; k++) begin
      drive(1'b1, 1'b0, 1'b1, $urandom);
      if (k + 1 < pulses) repeat (interval - 1) drive(1'b1, 1'b0, 1'b0, $urandom);
    end
    repeat (settle) drive(1'b1, 1'b0, 1'b0, $urandom);
    drive(1'b1, 1'b1, 1'b0, $urandom);
  endtask

  // load a chosen pattern through the scan inputs, cell q of chain c from bits[c][q]
  task automatic load_pattern(logic [MAX_LENGTH-1:0] bits[NUM_CHAINS]);
    for (int unsigned k = 0; k < MAX_LENGTH; k++) begin
      logic [NUM_CHAINS-1:0] si;
      for (int unsigned c = 0; c < NUM_CHAINS; c++)
      si[c] = (k + cfg.get_length(c) >= MAX_LENGTH) ? bits[c][MAX_LENGTH-1-k] : 1'b0;
      drive(1'b1, 1'b1, 1'b1, si);
    end
  endtask

  function automatic void expect_cell(int unsigned chain, int unsigned position, logic value,
                                      string what);
    checks++;
    if (u_domain.get_cell(chain, position) !== value)
      fail($sformatf(
           "%s: chain %0d cell %0d is %b, expected %b",
           what,
           chain,
           position,
           u_domain.get_cell(
               chain, position
           ),
           value
           ));
    if (reference.cell_unknown(chain, position) || reference.get_cell(chain, position) !== value)
      fail($sformatf(
           "%s: reference gives chain %0d cell %0d as %b (unknown %b), expected %b",
           what,
           chain,
           position,
           reference.get_cell(
               chain, position
           ),
           reference.cell_unknown(
               chain, position
           ),
           value
           ));
  endfunction

  // random patterns, windows and rates against the reference
  task automatic test_random();
    cfg.draw_table(7);
    reconfigure();
    idle(3);
    for (int unsigned pattern = 0; pattern < 60; pattern++) begin
      int unsigned intervals[4] = '{1, 2, 4, 8};
      load(1 << $urandom_range(0, 2));
      window($urandom_range(0, 3), $urandom_range(1, 4), intervals[$urandom_range(0, 3)]);
      if (pattern == 0) begin
        for (int unsigned c = 0; c < NUM_CHAINS; c++)
        for (int unsigned q = 0; q < cfg.get_length(c); q++)
        if (reference.cell_unknown(c, q)) fail("reference left a cell unknown after a load");
      end
    end
    check_counters(reference);
  endtask

  // chain 0 cell 0 inverts itself, chain 1 cell 0 buffers it: a rise or a fall at the launch
  // pulse, seen by the capture pulse `interval` cycles later
  function automatic void hand_table();
    int unsigned source_chain[3] = '{0, 0, 0};
    int unsigned source_position[3] = '{0, 0, 0};
    cfg.set_function(0, 0, FUNC_INV, source_chain, source_position, 1);
    cfg.set_function(1, 0, FUNC_BUF, source_chain, source_position, 1);
    cfg.clear_slow_path();
    cfg.clear_faults();
  endfunction

  task automatic launch_capture(logic start, int unsigned interval, int unsigned settle = 1);
    logic [MAX_LENGTH-1:0] bits[NUM_CHAINS];
    for (int unsigned c = 0; c < NUM_CHAINS; c++) bits[c] = $urandom;
    bits[0][0] = start;
    bits[1][0] = start;
    load_pattern(bits);
    window(settle, 2, interval);
  endtask

  // the launch toggles chain 0 cell 0, and the capture pulse gives chain 1 cell 0 the value
  // that had settled: the new one after `interval` cycles or more, else the old
  task automatic path_case(logic start, int unsigned interval, logic expected, string what);
    launch_capture(start, interval);
    expect_cell(0, 0, start, {what, " (source)"});
    expect_cell(1, 0, expected, what);
  endtask

  task automatic test_paths();
    hand_table();
    reconfigure();
    idle(2);
    path_case(1'b0, 1, 1'b1, "one-cycle path, interval 1");
    cfg.set_slow_path(1, 0, 0);
    reconfigure();
    path_case(1'b0, 1, 1'b0, "two-cycle path, interval 1");
    path_case(1'b1, 1, 1'b1, "two-cycle path falling, interval 1");
    path_case(1'b0, 2, 1'b1, "two-cycle path, interval 2");
    path_case(1'b1, 4, 1'b0, "two-cycle path falling, interval 4");
    cfg.clear_slow_path();
    reconfigure();
    for (int unsigned settle = 0; settle < 3; settle++) begin
      launch_capture(1'b0, 1, settle);
      expect_cell(1, 0, 1'b1, $sformatf("one-cycle path after %0d settle cycles", settle));
    end
    check_counters(reference);
  endtask

  task automatic test_faults();
    hand_table();

    // slow to rise, one extra cycle: caught at interval 1, missed at 2
    cfg.set_fault(1, 0, FAULT_STR, 1);
    reconfigure();
    idle(2);
    path_case(1'b0, 1, 1'b0, "slow to rise, interval 1");
    path_case(1'b0, 2, 1'b1, "slow to rise, interval 2");
    path_case(1'b1, 1, 1'b0, "slow to rise, falling");

    // two extra cycles: still caught at interval 2
    cfg.set_fault(1, 0, FAULT_STR, 2);
    reconfigure();
    path_case(1'b0, 2, 1'b0, "slow to rise by two, interval 2");
    path_case(1'b0, 4, 1'b1, "slow to rise by two, interval 4");

    cfg.set_fault(1, 0, FAULT_STF, 1);
    reconfigure();
    path_case(1'b1, 1, 1'b1, "slow to fall, interval 1");
    path_case(1'b1, 2, 1'b0, "slow to fall, interval 2");
    path_case(1'b0, 1, 1'b1, "slow to fall, rising");

    // on the two-cycle path the delay adds to the path's own
    cfg.set_fault(1, 0, FAULT_STR, 1);
    cfg.set_slow_path(1, 0, 0);
    reconfigure();
    path_case(1'b0, 2, 1'b0, "slow to rise on the two-cycle path, interval 2");
    path_case(1'b0, 4, 1'b1, "slow to rise on the two-cycle path, interval 4");
    cfg.clear_slow_path();

    cfg.set_fault(1, 0, FAULT_SA0);
    reconfigure();
    path_case(1'b0, 2, 1'b0, "stuck at 0");
    cfg.set_fault(1, 0, FAULT_SA1);
    reconfigure();
    path_case(1'b1, 2, 1'b1, "stuck at 1");

    // an unknown source: unknown in the reference, X in four states, and the cells it feeds
    cfg.set_fault(1, 0, FAULT_X);
    reconfigure();
    launch_capture(1'b0, 1);
    if (!reference.cell_unknown(1, 0)) fail("reference knows the value of an unknown source");
    checks++;
    if (four_state && u_domain.get_cell(1, 0) !== 1'bx)
      fail($sformatf("unknown source captured %b in four states", u_domain.get_cell(1, 0)));
    if (!four_state && $isunknown(u_domain.get_cell(1, 0)))
      fail("unknown source captured X in two states");

    // faults touch only the functional capture: a shift passes the value through
    cfg.set_fault(0, 0, FAULT_SA1);
    reconfigure();
    begin
      logic [MAX_LENGTH-1:0] bits[NUM_CHAINS];
      for (int unsigned c = 0; c < NUM_CHAINS; c++) bits[c] = '0;
      load_pattern(bits);
      expect_cell(0, 0, 1'b0, "shift into a stuck-at cell");
    end

    // drawn table with faults of every kind on random cells
    cfg.draw_table(11);
    cfg.set_fault(0, 3, FAULT_SA0);
    cfg.set_fault(1, 5, FAULT_SA1);
    cfg.set_fault(2, 2, FAULT_STR, 1);
    cfg.set_fault(3, 4, FAULT_STF, 2);
    cfg.set_fault(0, 9, FAULT_X);
    cfg.set_slow_path(2, 2, 0);
    reconfigure();
    for (int unsigned pattern = 0; pattern < 40; pattern++) begin
      load(1);
      window($urandom_range(0, 2), $urandom_range(1, 4), 1 << $urandom_range(0, 2));
    end
    check_counters(reference);
  endtask

  task automatic test_reset();
    cfg.draw_table(5);
    reconfigure();
    idle(2);
    load(1);
    if (u_domain.held_reset) fail("held reset before any fall of test mode");

    // test mode falls: the cells are held at zero until the next wake
    drive(1'b0, 1'b0, 1'b0, '0);
    drive(1'b0, 1'b0, 1'b0, '0);
    if (!u_domain.held_reset) fail("no held reset after test mode fell");
    for (int unsigned c = 0; c < NUM_CHAINS; c++)
      for (int unsigned q = 0; q < cfg.get_length(c); q++) expect_cell(c, q, 1'b0, "held reset");

    // test mode again, and a shift in held reset is counted and shifts nothing in
    drive(1'b1, 1'b1, 1'b0, '0);
    for (int unsigned k = 0; k < 4; k++) drive(1'b1, 1'b1, 1'b1, '1);
    drive(1'b1, 1'b1, 1'b0, '0);
    if (u_domain.shifts_in_reset != 4)
      fail($sformatf("%0d shifts in held reset counted, expected 4", u_domain.shifts_in_reset));
    expect_cell(0, 0, 1'b0, "shift in held reset");

    // a clock enable outside test mode and a scan enable change under the clock are counted
    drive(1'b0, 1'b0, 1'b0, '0);
    drive(1'b0, 1'b0, 1'b1, '0);
    drive(1'b0, 1'b1, 1'b1, '0);
    drive(1'b0, 1'b0, 1'b0, '0);
    if (u_domain.clk_en_outside_test != 2 || u_domain.scan_en_changes_clocked == 0)
      fail($sformatf(
           "%0d clock enables outside test mode, %0d scan enable changes",
           u_domain.clk_en_outside_test,
           u_domain.scan_en_changes_clocked
           ));
    check_counters(reference);

    // the wake rises: the reset is released and a load works again
    wake <= 1'b0;
    idle(2);
    if (!u_domain.held_reset) fail("held reset released by a fall of wake");
    wake <= 1'b1;
    idle(2);
    if (u_domain.held_reset) fail("held reset kept after the wake rose");
    load(1);
    window(1, 2, 1);
    check_counters(reference);
    u_domain.clear_counters();
    reference.clear_counters();
    check_counters(reference);
  endtask

  // replay of the companion model's outputs into the domain module
  lbm_lbist companion;
  longint cycle = 0;
  bit monitor_misr = 0;
  logic [31:0] misr;
  int unsigned misr_shifts;
  logic [31:0] generator;

  task automatic replay(longint last);
    while (cycle < last) begin
      lbm_outputs_t out;
      @(posedge clk);
      if (monitor_misr && clk_en && scan_en) begin
        generator = lbm_gen_step(generator, 1'b0);
        if (chain_si !== lbm_phase_shift(generator) [NUM_CHAINS-1:0])
          fail($sformatf(
               "chain shift %0d takes %b, expected %b",
               misr_shifts,
               chain_si,
               lbm_phase_shift(
                   generator
               ) [NUM_CHAINS-1:0]
               ));
        if (misr_shifts >= companion.fields.length)
          misr = lbm_misr_step(misr, lbm_fold(64'(chain_so), companion.masked()));
        misr_shifts++;
      end
      cycle++;
      if (!companion.trace.exists(cycle)) fail($sformatf("no model output for cycle %0d", cycle));
      out = companion.trace[cycle];
      companion.trace.delete(cycle);
      wake <= out.awake;
      test_mode <= out.test_mode;
      scan_en <= out.scan_en;
      clk_en <= out.clk_en;
      chain_si <= out.chain_si[NUM_CHAINS-1:0];
      #0.5;
    end
  endtask

  function automatic void write_field(int unsigned field, logic [31:0] value);
    int unsigned result;
    result = companion.update(lbm_ctl_word(LBM_OP_WRITE, field, value), companion.now + 2);
    if (result != LBM_RESULT_OK) fail($sformatf("write of field %0d refused: %0d", field, result));
  endfunction

  function automatic void check_schedule(longint started);
    lbm_config_t f = companion.fields;
    int unsigned index = 0;
    longint c = 3;
    if (companion.shift_cycles.size() != (f.patterns + 1) * f.length)
      fail($sformatf(
           "%0d shifts, expected %0d", companion.shift_cycles.size(), (f.patterns + 1) * f.length));
    if (companion.pulse_cycles.size() != f.patterns * f.pulses)
      fail($sformatf(
           "%0d pulses, expected %0d", companion.pulse_cycles.size(), f.patterns * f.pulses));
    for (int unsigned p = 0; p <= f.patterns; p++) begin
      for (int unsigned k = 0; k < f.length; k++) begin
        if (companion.shift_cycles[index] != c + k * f.rate)
          fail($sformatf(
               "shift %0d in cycle v + %0d, expected v + %0d",
               index,
               companion.shift_cycles[index],
               c + k * f.rate
               ));
        index++;
      end
      if (p < f.patterns) begin
        longint a = c + (f.length - 1) * f.rate + 1;
        for (int unsigned k = 0; k < f.pulses; k++)
        if (companion.pulse_cycles[p*f.pulses+k] != a + 1 + f.settle + k * f.interval)
          fail($sformatf("pulse %0d of window %0d misplaced", k, p));
      end
      c = c + (f.length - 1) * f.rate + 2 * f.settle + (f.pulses - 1) * f.interval + 5;
    end
    if (companion.state != LBM_STATE_DONE) fail("run not done at v + T");
    if (companion.now - started != companion.run_cycles)
      fail($sformatf("done at v + %0d, T is %0d", companion.now - started, companion.run_cycles));
  endfunction

  // no cell takes the given cell as a source, so an unknown value there stays in its chain
  function automatic void isolate(int unsigned chain, int unsigned position);
    int unsigned target = cfg.index(chain, position);
    for (int unsigned c = 0; c < NUM_CHAINS; c++)
    for (int unsigned q = 0; q < cfg.get_length(c); q++) begin
      int unsigned y = cfg.index(c, q);
      int unsigned source_chain[3];
      int unsigned source_position[3];
      bit uses = 0;
      for (int unsigned k = 0; k < 3; k++) begin
        int unsigned x = cfg.source_of(y, k);
        if (k < cfg.sources[y] && x == target) begin
          uses = 1;
          x = y;
        end
        source_chain[k] = cfg.chain_of(x);
        source_position[k] = x - cfg.offset[source_chain[k]];
      end
      if (uses) cfg.set_function(c, q, cfg.func[y], source_chain, source_position, cfg.sources[y]);
    end
  endfunction

  // a logic BIST run planned by the model, replayed into the domain, the signature recomputed
  // from the domain's own chain outputs
  task automatic test_bist();
    longint started;
    cfg.draw_table(21);
    cfg.set_fault(1, 4, FAULT_STR, 1);
    cfg.set_fault(3, 0, FAULT_X);
    cfg.set_slow_path(0, 7, 0);
    isolate(3, 0);
    reconfigure();
    companion = new(NUM_CHAINS, cfg);
    companion.start_trace();
    companion.reset(2);
    write_field(LBM_FIELD_LENGTH, MAX_LENGTH);
    write_field(LBM_FIELD_PATTERNS, 6);
    write_field(LBM_FIELD_PULSES, 2);
    write_field(LBM_FIELD_SETTLE, 2);
    write_field(LBM_FIELD_RATE, 2);
    write_field(LBM_FIELD_SEED, 32'h1234_5679);
    write_field(LBM_FIELD_MASK_LO, 32'h0000_0008);
    started = companion.now + 1;
    companion.run_bist(started);
    check_schedule(started);
    if (companion.signature_unknown != 0)
      fail($sformatf(
           "signature unknown in bits %h with the unknown chain masked", companion.signature_unknown
           ));
    misr = '0;
    misr_shifts = 0;
    generator = companion.fields.seed;
    monitor_misr = 1;
    replay(companion.now);
    monitor_misr = 0;
    compare_cells(companion.domain, "after the run");
    checks++;
    if (misr !== companion.signature)
      fail($sformatf("signature from the chain outputs %h, model %h", misr, companion.signature));

    // the same run without the mask: the unknown chain makes the signature unknown
    write_field(LBM_FIELD_MASK_LO, 32'h0);
    started = companion.now + 2;
    companion.run_bist(started);
    if (companion.signature_unknown == 0) fail("signature known with the unknown chain unmasked");
    replay(companion.now);
    compare_cells(companion.domain, "after the unmasked run");

    // EXIT holds the domain in reset
    void'(companion.update(lbm_ctl_word(LBM_OP_EXIT, 0, 0), companion.now + 1));
    companion.advance(companion.now + 3);
    replay(companion.now);
    if (!u_domain.held_reset || !companion.domain.held_reset) fail("no held reset after EXIT");
    compare_cells(companion.domain, "after EXIT");
  endtask

  // compressed patterns planned by the model: the bank bits are recomputed from the domain's
  // chain outputs at the chain shifts
  task automatic test_scan();
    int unsigned length;
    int unsigned warmup;
    cfg.draw_table(33);
    cfg.set_fault(2, 1, FAULT_SA1);
    reconfigure();
    companion = new(NUM_CHAINS, cfg);
    companion.start_trace();
    companion.reset(2);
    write_field(LBM_FIELD_LENGTH, MAX_LENGTH);
    write_field(LBM_FIELD_WARMUP, 3);
    write_field(LBM_FIELD_SETTLE, 1);
    if (companion.update(lbm_ctl_word(LBM_OP_START_SCAN, 0, 0), companion.now + 1) != LBM_RESULT_OK)
      fail("START_SCAN refused");
    length = MAX_LENGTH + 3 + LBM_DEPTH;
    warmup = 3;
    for (int unsigned pattern = 0; pattern < 8; pattern++) begin
      logic [LBM_MAX_BITS-1:0] bits;
      logic [MAX_LENGTH+LBM_DEPTH-1:0] responses;
      longint update_cycle = companion.now + length + 3 + $urandom_range(0, 3);
      longint first_chain_shift = update_cycle - length + warmup + 2;
      lbm_domain loaded;
      logic [31:0] stepped[MAX_LENGTH+LBM_DEPTH];
      for (int unsigned w = 0; w < LBM_MAX_BITS / 32; w++) bits[w*32+:32] = $urandom;
      generator = '0;
      for (int unsigned k = 0; k < length; k++) begin
        generator = lbm_gen_step(generator, bits[k]);
        if (k >= warmup) stepped[k-warmup] = generator;
      end
      companion.data_commit(bits, length, 1'b1, update_cycle);
      loaded = companion.loaded;
      if (loaded == null) fail("no copy of the chains after the commit's shifts");

      // the compacted output of every chain shift, from the domain module
      replay(first_chain_shift);
      for (int unsigned j = 0; j < MAX_LENGTH + LBM_DEPTH; j++) begin
        if (!clk_en || !scan_en) fail($sformatf("no chain shift %0d in cycle %0d", j, cycle));
        if (chain_si !== lbm_phase_shift(stepped[j]) [NUM_CHAINS-1:0])
          fail($sformatf(
               "chain shift %0d of pattern %0d takes %b, expected %b",
               j,
               pattern,
               chain_si,
               lbm_phase_shift(
                   stepped[j]
               ) [NUM_CHAINS-1:0]
               ));
        responses[j] = lbm_compact(64'(chain_so), companion.masked());
        replay(cycle + 1);
      end
      compare_cells(loaded, "after the commit's shifts");
      for (int unsigned j = 0; j < MAX_LENGTH; j++) begin
        int unsigned k = warmup + LBM_DEPTH + j;
        if (pattern > 0 && companion.bank_unknown[k])
          fail($sformatf("bank bit %0d unknown in pattern %0d", k, pattern));
        if (!companion.bank_unknown[k] && companion.bank[k] !== responses[j])
          fail($sformatf(
               "bank bit %0d of pattern %0d: model %b, chain outputs %b",
               k,
               pattern,
               companion.bank[k],
               responses[j]
               ));
        checks++;
      end
      replay(companion.now);
      compare_cells(companion.domain, "after the window");
      if (companion.length_error) fail("length error on a full-length commit");
    end
    if (companion.pattern_count != 8)
      fail($sformatf("pattern count %0d after 8 patterns", companion.pattern_count));
  endtask

  // control register: the model against values worked out by hand from the specification
  function automatic void expect_capture(longint at, int unsigned state, int unsigned result,
                                         bit length_error, logic [31:0] value, string what);
    logic [39:0] expected = {length_error, 4'(result), 3'(state), value};
    logic [39:0] seen = companion.capture(at);
    checks++;
    if (seen !== expected) fail($sformatf("%s: capture %h, expected %h", what, seen, expected));
  endfunction

  function automatic void expect_op(int unsigned op, int unsigned field, logic [31:0] value,
                                    int unsigned result, string what);
    int unsigned seen = companion.update(lbm_ctl_word(op, field, value), companion.now + 1);
    checks++;
    if (seen != result) fail($sformatf("%s: result %0d, expected %0d", what, seen, result));
  endfunction

  task automatic test_control();
    longint v;
    companion = new(NUM_CHAINS, cfg);
    companion.reset(2);
    if (!companion.dat_busy) fail("data segment not busy in reset");
    companion.advance(companion.now + 1);
    if (!companion.dat_busy) fail("data segment not busy in IDLE");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_NONE, 0, 1, "seed after reset");

    expect_op(LBM_OP_NOP, LBM_FIELD_PATTERNS, 0, LBM_RESULT_NONE, "NOP");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_NONE, 0, 1, "patterns");
    expect_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 0, LBM_RESULT_RANGE, "zero patterns");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_RANGE, 0, 1, "patterns kept");
    expect_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 65536, LBM_RESULT_RANGE, "65,536 patterns");
    expect_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 65535, LBM_RESULT_OK, "65,535 patterns");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_OK, 0, 65535, "patterns");
    expect_op(LBM_OP_WRITE, LBM_FIELD_SEED, 0, LBM_RESULT_RANGE, "zero seed");
    expect_op(LBM_OP_WRITE, LBM_FIELD_INTERVAL, 3, LBM_RESULT_RANGE, "interval 3");
    expect_op(LBM_OP_WRITE, LBM_FIELD_INTERVAL, 8, LBM_RESULT_OK, "interval 8");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_OK, 0, 8, "interval");
    expect_op(LBM_OP_WRITE, LBM_FIELD_RATE, 0, LBM_RESULT_RANGE, "rate 0");
    expect_op(LBM_OP_WRITE, LBM_FIELD_PULSES, 5, LBM_RESULT_RANGE, "5 pulses");
    expect_op(LBM_OP_WRITE, LBM_FIELD_SETTLE, 8, LBM_RESULT_RANGE, "settle 8");
    expect_op(LBM_OP_WRITE, LBM_FIELD_WARMUP, 256, LBM_RESULT_RANGE, "warm-up 256");
    expect_op(LBM_OP_WRITE, LBM_FIELD_LENGTH, 4097, LBM_RESULT_RANGE, "length 4,097");
    expect_op(LBM_OP_WRITE, LBM_FIELD_MASK_LO, 32'h20, LBM_RESULT_RANGE, "mask of chain 5");
    expect_op(LBM_OP_WRITE, LBM_FIELD_MASK_LO, 32'h10, LBM_RESULT_OK, "mask of chain 4");
    expect_op(LBM_OP_WRITE, LBM_FIELD_MASK_HI, 32'h0, LBM_RESULT_RANGE, "absent mask field");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_RANGE, 0, 0, "absent field");
    expect_op(LBM_OP_WRITE, LBM_FIELD_SIGNATURE, 1, LBM_RESULT_RANGE, "read-only field");
    expect_op(LBM_OP_WRITE, 13, 1, LBM_RESULT_RANGE, "field 13");
    expect_op(6, LBM_FIELD_MASK_LO, 0, LBM_RESULT_BAD_OP, "op 6");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_BAD_OP, 0, 32'h10, "mask");
    expect_op(7, LBM_FIELD_SEED, 0, LBM_RESULT_BAD_OP, "op 7");
    expect_op(LBM_OP_STOP, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "STOP in IDLE");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_OK, 0, 1, "after STOP");

    // compressed mode limits, refusals in SCAN, STOP, abort and refusals without power
    expect_op(LBM_OP_WRITE, LBM_FIELD_LENGTH, 4096, LBM_RESULT_OK, "length 4,096");
    expect_op(LBM_OP_START_SCAN, LBM_FIELD_LENGTH, 0, LBM_RESULT_LENGTH, "START_SCAN, 4,132 bits");
    expect_op(LBM_OP_WRITE, LBM_FIELD_LENGTH, 4060, LBM_RESULT_OK, "length 4,060");
    expect_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, 0, LBM_RESULT_OK, "START_SCAN, 4,096 bits");
    expect_capture(companion.now + 1, LBM_STATE_SCAN, LBM_RESULT_OK, 0, {
                   24'h0, 1'b0, 4'(LBM_RESULT_OK), 3'(LBM_STATE_SCAN)}, "status in SCAN");
    expect_op(LBM_OP_WRITE, LBM_FIELD_SEED, 5, LBM_RESULT_BUSY, "WRITE in SCAN");
    expect_op(LBM_OP_START_BIST, LBM_FIELD_SEED, 0, LBM_RESULT_BUSY, "START_BIST in SCAN");
    begin
      logic [LBM_MAX_BITS-1:0] bits = '0;
      longint at = companion.now + 20;
      companion.data_commit(bits, 19, 1'b1, at);
    end
    expect_op(LBM_OP_NOP, LBM_FIELD_STATUS, 0, LBM_RESULT_BUSY, "NOP naming STATUS");
    expect_capture(companion.now + 1, LBM_STATE_SCAN, LBM_RESULT_BUSY, 1, {
                   3'b0, 13'd19, 8'h0, 1'b1, 4'(LBM_RESULT_BUSY), 3'(LBM_STATE_SCAN)},
                   "status after a short commit");
    expect_op(LBM_OP_STOP, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "STOP in SCAN");
    expect_capture(companion.now + 1, LBM_STATE_STOPPED, LBM_RESULT_OK, 1, 1, "STOPPED");
    if (!companion.test_mode || companion.scan_en || companion.clk_en)
      fail("STOPPED outputs not test mode alone");
    companion.set_awake(0, companion.now + 2);
    expect_capture(companion.now + 4, LBM_STATE_ABORTED, LBM_RESULT_OK, 1, 1, "ABORTED");
    if (companion.test_mode) fail("test mode kept after the power fell");
    expect_op(LBM_OP_WRITE, LBM_FIELD_SEED, 5, LBM_RESULT_NO_POWER, "WRITE without power");
    expect_op(LBM_OP_START_BIST, LBM_FIELD_SEED, 0, LBM_RESULT_NO_POWER, "start without power");
    expect_op(LBM_OP_EXIT, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "EXIT");
    expect_capture(companion.now + 1, LBM_STATE_IDLE, LBM_RESULT_OK, 0, 1, "IDLE after EXIT");
    companion.set_awake(1, companion.now + 1);

    // the states of a short run: L 4, P 2, N 2, I 1, S 1, R 1, so T = 30
    expect_op(LBM_OP_WRITE, LBM_FIELD_LENGTH, 4, LBM_RESULT_OK, "length 4");
    expect_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 2, LBM_RESULT_OK, "2 patterns");
    expect_op(LBM_OP_WRITE, LBM_FIELD_INTERVAL, 1, LBM_RESULT_OK, "interval 1");
    v = companion.now + 1;
    expect_op(LBM_OP_START_BIST, LBM_FIELD_PATTERN_COUNT, 0, LBM_RESULT_OK, "START_BIST");
    if (companion.run_cycles != 30) fail($sformatf("T is %0d, expected 30", companion.run_cycles));
    expect_capture(v + 6, LBM_STATE_BIST, LBM_RESULT_OK, 0, 0, "last shift of group 0");
    expect_capture(v + 7, LBM_STATE_WINDOW, LBM_RESULT_OK, 0, 0, "first cycle of window 0");
    expect_capture(v + 11, LBM_STATE_WINDOW, LBM_RESULT_OK, 0, 0, "window 0 before r");
    expect_capture(v + 12, LBM_STATE_WINDOW, LBM_RESULT_OK, 0, 0, "cycle r of window 0");
    expect_capture(v + 13, LBM_STATE_BIST, LBM_RESULT_OK, 0, 1, "after window 0");
    expect_capture(v + 29, LBM_STATE_BIST, LBM_RESULT_OK, 0, 2, "last cycle of the run");
    expect_capture(v + 30, LBM_STATE_DONE, LBM_RESULT_OK, 0, 2, "first cycle of DONE");
    expect_op(LBM_OP_STOP, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "STOP in DONE");
    expect_capture(companion.now + 1, LBM_STATE_DONE, LBM_RESULT_OK, 0, 1, "DONE kept");
  endtask

  // pins of one cycle from the trace
  function automatic void expect_pins(longint at, bit test, bit scan, bit clock, bit busy,
                                      logic [31:0] generator_before, string what);
    lbm_outputs_t out;
    logic [63:0] si = test ? lbm_phase_shift(generator_before) : 64'h0;
    si[63:NUM_CHAINS] = '0;
    if (!companion.trace.exists(at)) fail($sformatf("%s: no trace of cycle %0d", what, at));
    out = companion.trace[at];
    checks++;
    if (out.test_mode != test || out.scan_en != scan || out.clk_en != clock ||
        out.dat_busy != busy || out.chain_si != si)
      fail($sformatf(
           "%s, cycle %0d: test %b scan %b clk %b busy %b si %h, expected %b %b %b %b %h",
           what,
           at,
           out.test_mode,
           out.scan_en,
           out.clk_en,
           out.dat_busy,
           out.chain_si,
           test,
           scan,
           clock,
           busy,
           si
           ));
  endfunction

  function automatic logic [31:0] steps_from(logic [31:0] g, int unsigned count);
    for (int unsigned n = 0; n < count; n++) g = lbm_gen_step(g, 1'b0);
    return g;
  endfunction

  // STOP, EXIT and power aborts by hand: L 4, P 2, N 2, I 1, S 1, R 1, so the shifts of
  // group 0 are in cycles v + 3 to v + 6 and their steps are requested in v + 1 to v + 4
  task automatic test_halt();
    longint v;
    longint a;
    logic [31:0] seed = 32'h0bad_cafe;
    companion = new(NUM_CHAINS, cfg);
    companion.start_trace();
    companion.reset(2);
    if (!companion.dat_busy || companion.test_mode) fail("outputs in reset");
    expect_pins(3, 0, 0, 0, 1, 0, "reset");

    // an update in the first cycle after reset holds NOP on SEED
    if (companion.update(lbm_ctl_word(LBM_OP_NOP, LBM_FIELD_SEED, 0), 3) != LBM_RESULT_NONE)
      fail("update in the first cycle after reset");
    expect_capture(companion.now, LBM_STATE_IDLE, LBM_RESULT_NONE, 0, 1, "SEED after reset");
    expect_op(LBM_OP_WRITE, LBM_FIELD_LENGTH, 4, LBM_RESULT_OK, "length 4");
    expect_op(LBM_OP_WRITE, LBM_FIELD_PATTERNS, 2, LBM_RESULT_OK, "2 patterns");
    expect_op(LBM_OP_WRITE, LBM_FIELD_SEED, seed, LBM_RESULT_OK, "seed");

    // STOP in v + 4: the shift of v + 4 reaches the domain, the step requested there is lost
    v = companion.now + 1;
    expect_op(LBM_OP_START_BIST, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "START_BIST");
    void'(companion.update(lbm_ctl_word(LBM_OP_STOP, LBM_FIELD_SIGNATURE, 0), v + 4));
    companion.advance(v + 8);
    expect_pins(v + 3, 1, 1, 1, 1, steps_from(seed, 1), "STOP, first shift");
    expect_pins(v + 4, 1, 1, 1, 1, steps_from(seed, 2), "STOP, shift in the op's cycle");
    for (longint t = v + 5; t <= v + 8; t++)
      expect_pins(t, 1, 0, 0, 1, steps_from(seed, 3), "STOPPED");
    expect_capture(v + 8, LBM_STATE_STOPPED, LBM_RESULT_OK, 0, 0, "STOPPED");

    // EXIT in v + 3, then START_SCAN shows the generator on the chain inputs
    v = companion.now + 1;
    expect_op(LBM_OP_START_BIST, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "START_BIST");
    void'(companion.update(lbm_ctl_word(LBM_OP_EXIT, LBM_FIELD_SEED, 0), v + 3));
    companion.advance(v + 6);
    expect_pins(v + 3, 1, 1, 1, 1, steps_from(seed, 1), "EXIT, shift in the op's cycle");
    for (longint t = v + 4; t <= v + 6; t++) expect_pins(t, 0, 0, 0, 1, 0, "after EXIT");
    v = companion.now + 1;
    expect_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, 0, LBM_RESULT_OK, "START_SCAN after EXIT");
    companion.advance(v + 3);
    expect_pins(v + 1, 1, 1, 0, 0, steps_from(seed, 2), "SCAN after EXIT");
    void'(companion.update(lbm_ctl_word(LBM_OP_EXIT, LBM_FIELD_SEED, 0), companion.now));

    // a power input falls in cycle v + 2, so the abort acts in cycle a = v + 4
    v = companion.now + 1;
    expect_op(LBM_OP_START_BIST, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "START_BIST");
    a = companion.power_input(0, v + 2);
    if (a != v + 4) fail($sformatf("abort in cycle %0d, expected %0d", a, v + 4));
    expect_op(LBM_OP_NOP, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "NOP before the abort");
    expect_capture(a, LBM_STATE_BIST, LBM_RESULT_OK, 0, seed, "state in cycle a");
    if (companion.update(
            lbm_ctl_word(LBM_OP_START_SCAN, LBM_FIELD_SIGNATURE, 0), a
        ) != LBM_RESULT_BUSY)
      fail("START_SCAN in cycle a not BUSY");
    expect_capture(a + 1, LBM_STATE_ABORTED, LBM_RESULT_BUSY, 0, 0, "ABORTED from a + 1");
    companion.advance(a + 6);
    expect_pins(a, 1, 1, 1, 1, steps_from(seed, 2), "shift in the abort cycle");
    for (longint t = a + 1; t <= a + 6; t++) expect_pins(t, 0, 0, 0, 1, 0, "after the abort");
    expect_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, 0, LBM_RESULT_NO_POWER, "start without power");
    void'(companion.power_input(1, companion.now));
    companion.advance(companion.now + 4);
    v = companion.now + 1;
    expect_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, 0, LBM_RESULT_OK, "START_SCAN after the abort");
    companion.advance(v + 2);
    expect_pins(v + 2, 1, 1, 0, 0, steps_from(seed, 3), "SCAN after the abort");

    // a data shift in the abort cycle is neither stepped nor counted: capture in cycle c,
    // shifts from c + 1, fall in c + 4, so the shifts of c + 1 to c + 5 are taken and not c + 6
    begin
      logic [LBM_MAX_BITS-1:0] bits = '0;
      logic [31:0] g = '0;
      longint c = companion.now + 4;
      bits[9:0] = 10'b10_1101_0011;
      a = companion.power_input(0, c + 4);
      companion.data_commit(bits, 10, 1'b1, c + 11);
      for (int unsigned k = 0; k < 4; k++) g = lbm_gen_step(g, bits[k]);
      expect_pins(a, 1, 1, 0, 0, g, "abort cycle in mid-commit");
      g = lbm_gen_step(g, bits[4]);
      expect_capture(companion.now, LBM_STATE_ABORTED, LBM_RESULT_OK, 0, {
                     3'b0, 13'd5, 8'h0, 1'b0, 4'(LBM_RESULT_OK), 3'(LBM_STATE_ABORTED)},
                     "status after an abort in mid-commit");
      expect_pins(a + 1, 0, 0, 0, 1, 0, "after the abort in mid-commit");
      void'(companion.power_input(1, companion.now));
      companion.advance(companion.now + 4);
      v = companion.now + 1;
      expect_op(LBM_OP_START_SCAN, LBM_FIELD_SIGNATURE, 0, LBM_RESULT_OK, "START_SCAN");
      companion.advance(v + 2);
      expect_pins(v + 2, 1, 1, 0, 0, g, "generator after the abort in mid-commit");
    end

    // EXIT in the abort cycle wins
    a = companion.power_input(0, companion.now);
    void'(companion.update(lbm_ctl_word(LBM_OP_EXIT, LBM_FIELD_SIGNATURE, 0), a));
    expect_capture(a + 1, LBM_STATE_IDLE, LBM_RESULT_OK, 0, 0, "EXIT with the abort");
    if (companion.test_mode) fail("test mode after EXIT");

    // a fall outside test mode changes nothing
    void'(companion.power_input(1, companion.now));
    companion.advance(companion.now + 4);
    a = companion.power_input(0, companion.now);
    companion.advance(a + 2);
    expect_capture(companion.now, LBM_STATE_IDLE, LBM_RESULT_OK, 0, 0, "fall in IDLE");

    // the domain is not awake in cycle a: a WRITE there is refused, one in a - 1 is taken
    void'(companion.power_input(1, companion.now));
    companion.advance(companion.now + 4);
    expect_op(LBM_OP_START_BIST, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "START_BIST");
    expect_op(LBM_OP_STOP, LBM_FIELD_SEED, 0, LBM_RESULT_OK, "STOP");
    a = companion.power_input(0, companion.now);
    if (companion.update(lbm_ctl_word(LBM_OP_WRITE, LBM_FIELD_SEED, 7), a - 1) != LBM_RESULT_OK)
      fail("WRITE in cycle a - 1 refused");
    if (companion.update(lbm_ctl_word(LBM_OP_WRITE, LBM_FIELD_SEED, 9), a) != LBM_RESULT_NO_POWER)
      fail("WRITE in cycle a not refused");
    expect_capture(a + 1, LBM_STATE_ABORTED, LBM_RESULT_NO_POWER, 0, 7, "ABORTED from STOPPED");
  endtask

  initial begin
    automatic logic probe = 1'bx;
    four_state = $isunknown(probe);
    void'($value$plusargs("test=%s", test_name));
    cfg = new(NUM_CHAINS);
    for (int unsigned c = 0; c < NUM_CHAINS; c++) cfg.set_length(c, LENGTHS[c]);
    reference = new(cfg);
    u_domain.configure(cfg);
    case (test_name)
      "unit_lbist_model_random": test_random();
      "unit_lbist_model_paths": test_paths();
      "unit_lbist_model_faults": test_faults();
      "unit_lbist_model_reset": test_reset();
      "unit_lbist_model_bist": test_bist();
      "unit_lbist_model_scan": test_scan();
      "unit_lbist_model_control": test_control();
      "unit_lbist_model_halt": test_halt();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    passed = 1;
    $display("%0d checks", checks);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
