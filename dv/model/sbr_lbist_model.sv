package sbr_lbist_model_pkg;
  import sbr_domain_pkg::*;

  localparam logic [31:0] LBM_POLY = 32'h0040_0007;
  localparam logic [31:0] LBM_INJECT = 32'h0101_0101;
  localparam int unsigned LBM_DEPTH = 4;
  localparam int unsigned LBM_MAX_BITS = 4096;
  localparam int unsigned LBM_MAX_CHAINS = 64;

  // phase shifter taps, typed from the table of the specification
  localparam logic [4:0] LBM_TAPS[LBM_MAX_CHAINS][3] = '{
      '{5'd4, 5'd19, 5'd20},
      '{5'd3, 5'd21, 5'd26},
      '{5'd12, 5'd25, 5'd29},
      '{5'd19, 5'd23, 5'd24},
      '{5'd6, 5'd18, 5'd31},
      '{5'd19, 5'd25, 5'd29},
      '{5'd0, 5'd9, 5'd12},
      '{5'd9, 5'd19, 5'd26},
      '{5'd21, 5'd22, 5'd24},
      '{5'd4, 5'd16, 5'd20},
      '{5'd1, 5'd5, 5'd20},
      '{5'd13, 5'd25, 5'd26},
      '{5'd9, 5'd12, 5'd21},
      '{5'd5, 5'd27, 5'd29},
      '{5'd3, 5'd22, 5'd29},
      '{5'd12, 5'd21, 5'd22},
      '{5'd0, 5'd2, 5'd24},
      '{5'd17, 5'd20, 5'd29},
      '{5'd1, 5'd3, 5'd8},
      '{5'd0, 5'd1, 5'd25},
      '{5'd3, 5'd26, 5'd27},
      '{5'd2, 5'd24, 5'd28},
      '{5'd9, 5'd28, 5'd31},
      '{5'd0, 5'd17, 5'd24},
      '{5'd7, 5'd14, 5'd20},
      '{5'd2, 5'd25, 5'd30},
      '{5'd16, 5'd19, 5'd25},
      '{5'd2, 5'd4, 5'd18},
      '{5'd10, 5'd15, 5'd22},
      '{5'd20, 5'd23, 5'd25},
      '{5'd2, 5'd18, 5'd22},
      '{5'd15, 5'd17, 5'd23},
      '{5'd19, 5'd21, 5'd23},
      '{5'd1, 5'd15, 5'd24},
      '{5'd1, 5'd9, 5'd13},
      '{5'd3, 5'd7, 5'd24},
      '{5'd0, 5'd2, 5'd16},
      '{5'd14, 5'd19, 5'd30},
      '{5'd4, 5'd18, 5'd21},
      '{5'd15, 5'd22, 5'd28},
      '{5'd1, 5'd27, 5'd28},
      '{5'd5, 5'd20, 5'd29},
      '{5'd8, 5'd25, 5'd29},
      '{5'd10, 5'd12, 5'd15},
      '{5'd5, 5'd12, 5'd29},
      '{5'd8, 5'd9, 5'd28},
      '{5'd12, 5'd17, 5'd25},
      '{5'd4, 5'd14, 5'd17},
      '{5'd2, 5'd12, 5'd21},
      '{5'd11, 5'd14, 5'd25},
      '{5'd11, 5'd14, 5'd19},
      '{5'd9, 5'd17, 5'd21},
      '{5'd1, 5'd14, 5'd24},
      '{5'd0, 5'd9, 5'd11},
      '{5'd12, 5'd22, 5'd23},
      '{5'd24, 5'd27, 5'd30},
      '{5'd0, 5'd16, 5'd19},
      '{5'd9, 5'd20, 5'd23},
      '{5'd8, 5'd19, 5'd20},
      '{5'd20, 5'd25, 5'd29},
      '{5'd14, 5'd24, 5'd26},
      '{5'd0, 5'd19, 5'd27},
      '{5'd24, 5'd27, 5'd29},
      '{5'd4, 5'd9, 5'd10}
  };

  localparam int unsigned LBM_OP_NOP = 0;
  localparam int unsigned LBM_OP_WRITE = 1;
  localparam int unsigned LBM_OP_START_BIST = 2;
  localparam int unsigned LBM_OP_START_SCAN = 3;
  localparam int unsigned LBM_OP_STOP = 4;
  localparam int unsigned LBM_OP_EXIT = 5;

  localparam int unsigned LBM_FIELD_SEED = 0;
  localparam int unsigned LBM_FIELD_PATTERNS = 1;
  localparam int unsigned LBM_FIELD_LENGTH = 2;
  localparam int unsigned LBM_FIELD_PULSES = 3;
  localparam int unsigned LBM_FIELD_INTERVAL = 4;
  localparam int unsigned LBM_FIELD_SETTLE = 5;
  localparam int unsigned LBM_FIELD_RATE = 6;
  localparam int unsigned LBM_FIELD_WARMUP = 7;
  localparam int unsigned LBM_FIELD_MASK_LO = 8;
  localparam int unsigned LBM_FIELD_MASK_HI = 9;
  localparam int unsigned LBM_FIELD_SIGNATURE = 10;
  localparam int unsigned LBM_FIELD_PATTERN_COUNT = 11;
  localparam int unsigned LBM_FIELD_STATUS = 12;

  localparam int unsigned LBM_STATE_IDLE = 0;
  localparam int unsigned LBM_STATE_BIST = 1;
  localparam int unsigned LBM_STATE_WINDOW = 2;
  localparam int unsigned LBM_STATE_SCAN = 3;
  localparam int unsigned LBM_STATE_DONE = 4;
  localparam int unsigned LBM_STATE_STOPPED = 5;
  localparam int unsigned LBM_STATE_ABORTED = 6;

  localparam int unsigned LBM_RESULT_NONE = 0;
  localparam int unsigned LBM_RESULT_OK = 1;
  localparam int unsigned LBM_RESULT_BUSY = 2;
  localparam int unsigned LBM_RESULT_NO_POWER = 3;
  localparam int unsigned LBM_RESULT_RANGE = 4;
  localparam int unsigned LBM_RESULT_LENGTH = 5;
  localparam int unsigned LBM_RESULT_BAD_OP = 6;

  typedef struct {
    logic [31:0] seed;
    int unsigned patterns;
    int unsigned length;
    int unsigned pulses;
    int unsigned interval;
    int unsigned settle;
    int unsigned rate;
    int unsigned warmup;
    logic [31:0] mask_lo;
    logic [31:0] mask_hi;
  } lbm_config_t;

  function automatic lbm_config_t lbm_config_reset();
    lbm_config_t cfg;
    cfg.seed = 1;
    cfg.patterns = 1;
    cfg.length = 32;
    cfg.pulses = 2;
    cfg.interval = 1;
    cfg.settle = 1;
    cfg.rate = 1;
    cfg.warmup = 32;
    cfg.mask_lo = '0;
    cfg.mask_hi = '0;
    return cfg;
  endfunction


  function automatic logic [31:0] lbm_gen_step(logic [31:0] g, bit b);
    return (g << 1) ^ (g[31] ? LBM_POLY : 32'h0) ^ (b ? LBM_INJECT : 32'h0);
  endfunction

  function automatic logic [31:0] lbm_misr_step(logic [31:0] m, logic [31:0] d);
    return (m << 1) ^ (m[31] ? LBM_POLY : 32'h0) ^ d;
  endfunction

  // an unknown bit of M or D makes its successors unknown
  function automatic logic [31:0] lbm_misr_unknown(logic [31:0] m_unknown, logic [31:0] d_unknown);
    return (m_unknown << 1) | (m_unknown[31] ? LBM_POLY : 32'h0) | d_unknown;
  endfunction

  function automatic logic [63:0] lbm_phase_shift(logic [31:0] g);
    logic [63:0] si;
    for (int unsigned i = 0; i < LBM_MAX_CHAINS; i++)
    si[i] = g[LBM_TAPS[i][0]] ^ g[LBM_TAPS[i][1]] ^ g[LBM_TAPS[i][2]];
    return si;
  endfunction

  function automatic logic [63:0] lbm_masked(int unsigned num_chains, logic [31:0] mask_lo,
                                             logic [31:0] mask_hi);
    logic [63:0] masked = {mask_hi, mask_lo};
    for (int unsigned i = num_chains; i < LBM_MAX_CHAINS; i++) masked[i] = 1'b1;
    return masked;
  endfunction

  function automatic logic [31:0] lbm_fold(logic [63:0] outputs, logic [63:0] masked);
    logic [63:0] kept = outputs & ~masked;
    return kept[31:0] ^ kept[63:32];
  endfunction

  function automatic bit lbm_compact(logic [63:0] outputs, logic [63:0] masked);
    return ^(outputs & ~masked);
  endfunction

  function automatic logic [39:0] lbm_ctl_word(int unsigned op, int unsigned field,
                                               logic [31:0] value);
    return {1'b0, 3'(op), 4'(field), value};
  endfunction

  typedef struct packed {
    bit awake;
    bit test_mode;
    bit scan_en;
    bit clk_en;
    bit dat_busy;
    bit dat_tdo;
    bit dat_tdo_unknown;
    logic [63:0] chain_si;
  } lbm_outputs_t;

  function automatic longint lbm_bist_time(lbm_config_t cfg);
    longint shifts = longint'(cfg.length - 1) * cfg.rate;
    longint window = 2 * cfg.settle + longint'(cfg.pulses - 1) * cfg.interval + 5;
    return (cfg.patterns + 1) * shifts + cfg.patterns * window + 5;
  endfunction

  // the domain, cycle by cycle; unknown values are tracked beside the values, because the
  // open simulator has two states only
  class lbm_domain;
    localparam int unsigned SLOTS = 8;

    int unsigned num_chains;
    int unsigned length[LBM_MAX_CHAINS];
    int unsigned offset[LBM_MAX_CHAINS];
    int unsigned num_cells;
    func_e func[];
    int unsigned sources[];
    int unsigned source[];
    int unsigned delay[];
    fault_e fault[];
    int unsigned extra[];

    // states after the last few edges that changed a cell, newest at head
    bit slot_value[SLOTS][];
    bit slot_unknown[SLOTS][];
    longint slot_edge[SLOTS];
    int unsigned head;
    longint edge_number;

    bit held_reset;
    int unsigned shift_count;
    int unsigned capture_count;
    int unsigned scan_en_changes_clocked;
    int unsigned clk_en_outside_test;
    int unsigned shifts_in_reset;
    bit last_test_mode;
    bit last_wake;
    bit last_scan_en;

    function new(sbr_domain_cfg cfg);
      configure(cfg);
      edge_number = 0;
      head = 0;
      for (int unsigned h = 0; h < SLOTS; h++) slot_edge[h] = -1;
      slot_edge[0] = 0;
      set_all_unknown();
      held_reset = 0;
      last_test_mode = 0;
      last_wake = 0;
      last_scan_en = 0;
      clear_counters();
    endfunction

    function void configure(sbr_domain_cfg cfg);
      bit keep = (num_cells == cfg.num_cells);
      num_chains = cfg.num_chains;
      num_cells  = cfg.num_cells;
      for (int unsigned c = 0; c < LBM_MAX_CHAINS; c++) begin
        length[c] = (c < num_chains) ? cfg.get_length(c) : 0;
        offset[c] = cfg.offset[c];
      end
      func = new[num_cells];
      sources = new[num_cells];
      source = new[num_cells * DOMAIN_MAX_SOURCES];
      delay = new[num_cells * DOMAIN_MAX_SOURCES];
      fault = new[num_cells];
      extra = new[num_cells];
      for (int unsigned y = 0; y < num_cells; y++) begin
        func[y] = cfg.func[y];
        sources[y] = cfg.sources[y];
        fault[y] = cfg.fault[y];
        extra[y] = cfg.extra[y];
        for (int unsigned k = 0; k < DOMAIN_MAX_SOURCES; k++) begin
          source[y*DOMAIN_MAX_SOURCES+k] = cfg.source_of(y, k);
          delay[y*DOMAIN_MAX_SOURCES+k]  = 1;
        end
      end
      if (cfg.has_slow_path)
        delay[(offset[cfg.slow_chain]+cfg.slow_cell)*DOMAIN_MAX_SOURCES+cfg.slow_source] = 2;
      if (!keep)
        for (int unsigned h = 0; h < SLOTS; h++) begin
          slot_value[h]   = new[num_cells];
          slot_unknown[h] = new[num_cells];
          for (int unsigned y = 0; y < num_cells; y++) slot_unknown[h][y] = 1;
        end
    endfunction

    function void set_all_unknown();
      for (int unsigned y = 0; y < num_cells; y++) begin
        slot_value[head][y]   = 0;
        slot_unknown[head][y] = 1;
      end
    endfunction

    function void clear_counters();
      shift_count = 0;
      capture_count = 0;
      scan_en_changes_clocked = 0;
      clk_en_outside_test = 0;
      shifts_in_reset = 0;
    endfunction

    function lbm_domain copy();
      copy = new(null_cfg());
      copy.num_chains = num_chains;
      copy.length = length;
      copy.offset = offset;
      copy.num_cells = num_cells;
      copy.func = func;
      copy.sources = sources;
      copy.source = source;
      copy.delay = delay;
      copy.fault = fault;
      copy.extra = extra;
      for (int unsigned h = 0; h < SLOTS; h++) begin
        copy.slot_value[h]   = slot_value[h];
        copy.slot_unknown[h] = slot_unknown[h];
      end
      copy.slot_edge = slot_edge;
      copy.head = head;
      copy.edge_number = edge_number;
      copy.held_reset = held_reset;
      copy.shift_count = shift_count;
      copy.capture_count = capture_count;
      copy.scan_en_changes_clocked = scan_en_changes_clocked;
      copy.clk_en_outside_test = clk_en_outside_test;
      copy.shifts_in_reset = shifts_in_reset;
      copy.last_test_mode = last_test_mode;
      copy.last_wake = last_wake;
      copy.last_scan_en = last_scan_en;
    endfunction

    static function sbr_domain_cfg null_cfg();
      null_cfg = new(1);
    endfunction

    function int unsigned flat(int unsigned chain, int unsigned position);
      if (chain >= num_chains || position >= length[chain])
        $fatal(1, "model domain: cell %0d of chain %0d does not exist", position, chain);
      return offset[chain] + position;
    endfunction

    function bit get_cell(int unsigned chain, int unsigned position);
      return slot_value[head][flat(chain, position)];
    endfunction

    function bit cell_unknown(int unsigned chain, int unsigned position);
      return slot_unknown[head][flat(chain, position)];
    endfunction

    function bit get_so(int unsigned chain);
      return (chain < num_chains) ? get_cell(chain, length[chain] - 1) : 1'b0;
    endfunction

    function bit so_unknown(int unsigned chain);
      return (chain < num_chains) ? cell_unknown(chain, length[chain] - 1) : 1'b0;
    endfunction

    // slot holding the state after edge `when`
    function int unsigned slot_at(longint when);
      int unsigned h = head;
      for (int unsigned n = 0; n < SLOTS; n++) begin
        if (slot_edge[h] <= when) return h;
        h = (h + SLOTS - 1) % SLOTS;
      end
      return (head + 1) % SLOTS;
    endfunction

    // functional value of cell y at edge `when`, and whether it is unknown
    function void functional(int unsigned y, longint when, output bit value, output bit unknown);
      bit v[DOMAIN_MAX_SOURCES];
      bit u[DOMAIN_MAX_SOURCES];
      bit any_unknown = 0;
      bit any_known_0 = 0;
      bit any_known_1 = 0;
      bit x = 0;
      bit a = 1;
      bit o = 0;
      for (int unsigned k = 0; k < sources[y]; k++) begin
        int unsigned h = slot_at(when - delay[y*DOMAIN_MAX_SOURCES+k]);
        int unsigned s = source[y*DOMAIN_MAX_SOURCES+k];
        v[k] = slot_value[h][s];
        u[k] = slot_unknown[h][s];
        any_unknown |= u[k];
        any_known_0 |= !u[k] && !v[k];
        any_known_1 |= !u[k] && v[k];
        x ^= v[k];
        a &= v[k];
        o |= v[k];
      end
      case (func[y])
        FUNC_BUF: begin
          value   = v[0];
          unknown = u[0];
        end
        FUNC_INV: begin
          value   = !v[0];
          unknown = u[0];
        end
        FUNC_AND: begin
          value   = a;
          unknown = any_unknown && !any_known_0;
        end
        FUNC_OR: begin
          value   = o;
          unknown = any_unknown && !any_known_1;
        end
        default: begin
          value   = x;
          unknown = any_unknown;
        end
      endcase
    endfunction

    function void captured(int unsigned y, longint when, output bit value, output bit unknown);
      bit v;
      bit u;
      case (fault[y])
        FAULT_SA0: begin
          value   = 0;
          unknown = 0;
        end
        FAULT_SA1: begin
          value   = 1;
          unknown = 0;
        end
        FAULT_X: begin
          value   = 0;
          unknown = 1;
        end
        FAULT_STR, FAULT_STF: begin
          bit rise = (fault[y] == FAULT_STR);
          bit decided = 0;
          bit any_unknown = 0;
          for (int unsigned i = 0; i <= extra[y]; i++) begin
            functional(y, when - i, v, u);
            any_unknown |= u;
            if (!u && v != rise) decided = 1;
          end
          // slow to rise: 1 only if every value was 1; slow to fall: 0 only if every value was 0
          value   = decided ? !rise : rise;
          unknown = !decided && any_unknown;
        end
        default: functional(y, when, value, unknown);
      endcase
    endfunction

    function void step(bit wake, bit test_mode, bit scan_en, bit clk_en, logic [63:0] chain_si,
                       logic [63:0] chain_si_unknown = '0);
      longint t = edge_number + 1;
      bit held_before = held_reset;
      int unsigned from = head;
      int unsigned to = (head + 1) % SLOTS;
      bit change = 0;

      if (clk_en) begin
        if (scan_en) shift_count++;
        else capture_count++;
        if (scan_en != last_scan_en) scan_en_changes_clocked++;
        if (!test_mode) clk_en_outside_test++;
        if (scan_en && held_before) shifts_in_reset++;
      end

      if (last_test_mode && !test_mode) held_reset = 1;
      else if (!last_wake && wake) held_reset = 0;
      last_test_mode = test_mode;
      last_wake = wake;
      last_scan_en = scan_en;

      if (held_before || held_reset) begin
        for (int unsigned y = 0; y < num_cells; y++) begin
          slot_value[to][y]   = 0;
          slot_unknown[to][y] = 0;
        end
        change = 1;
      end else if (clk_en && scan_en) begin
        for (int unsigned c = 0; c < num_chains; c++) begin
          slot_value[to][offset[c]]   = chain_si[c];
          slot_unknown[to][offset[c]] = chain_si_unknown[c];
          for (int unsigned q = 1; q < length[c]; q++) begin
            slot_value[to][offset[c]+q]   = slot_value[from][offset[c]+q-1];
            slot_unknown[to][offset[c]+q] = slot_unknown[from][offset[c]+q-1];
          end
        end
        change = 1;
      end else if (clk_en) begin
        for (int unsigned y = 0; y < num_cells; y++) begin
          bit v;
          bit u;
          captured(y, t, v, u);
          slot_value[to][y]   = v;
          slot_unknown[to][y] = u;
        end
        change = 1;
      end

      if (change) begin
        slot_edge[to] = t;
        head = to;
      end
      edge_number = t;
    endfunction
  endclass

  // the companion, cycle by cycle from the specification
  class lbm_lbist;
    localparam int unsigned MODE_IDLE = 0;
    localparam int unsigned MODE_BIST = 1;
    localparam int unsigned MODE_SCAN = 2;
    localparam int unsigned MODE_HOLD = 3;

    localparam int unsigned EVENT_CAPTURE = 1;
    localparam int unsigned EVENT_SHIFT = 2;
    localparam int unsigned EVENT_UPDATE = 3;

    lbm_config_t fields;
    lbm_domain domain;
    lbm_domain loaded;
    int unsigned num_chains;
    bit awake;

    // registers as they stand in cycle `now`
    longint now;
    int unsigned mode;
    int unsigned state;
    int unsigned result;
    int unsigned read_field;
    bit length_error;
    logic [31:0] generator;
    logic [31:0] signature;
    logic [31:0] signature_unknown;
    int unsigned pattern_count;
    bit window_counted;
    int unsigned shift_count;
    bit commit_open;

    // outputs in cycle `now`
    bit test_mode;
    bit scan_en;
    bit clk_en;
    bit dat_busy;
    logic [63:0] chain_si;
    bit dat_tdo;
    bit dat_tdo_unknown;

    // chain output samples and the misr step of a shift in cycle `now`
    logic [63:0] sample;
    logic [63:0] sample_unknown;
    bit misr_shift;
    bit misr_pending;

    // run record, relative to the start
    longint start_cycle;
    longint run_cycles;
    longint shift_cycles[$];
    longint pulse_cycles[$];
    longint window_cycles[$];

    // compressed mode: data segment events, chain shifts on their way and the window
    int unsigned hub_event[longint];
    bit hub_bit[longint];
    bit chain_shift_due[longint];
    longint window_start;
    longint window_end;
    longint bank_first;
    longint loaded_edge;
    logic [LBM_MAX_BITS-1:0] bank;
    logic [LBM_MAX_BITS-1:0] bank_unknown;

    // outputs of every cycle while tracing, for a testbench that replays them
    bit tracing;
    lbm_outputs_t trace[longint];

    // ops, resets and power changes, each taken at the edge ending its cycle
    logic [39:0] op_word[longint];
    bit reset_at[longint];
    bit awake_at[longint];
    bit abort_at[longint];

    function new(int unsigned num_chains, sbr_domain_cfg domain_cfg);
      if (num_chains == 0 || num_chains > LBM_MAX_CHAINS)
        $fatal(1, "model: %0d chains out of range", num_chains);
      if (domain_cfg.num_chains != num_chains)
        $fatal(1, "model: domain of %0d chains beside %0d", domain_cfg.num_chains, num_chains);
      this.num_chains = num_chains;
      domain = new(domain_cfg);
      loaded = null;
      awake = 1;
      now = 0;
      tracing = 0;
      loaded_edge = -1;
      bank_first = -1;
      bank = '0;
      bank_unknown = '1;
      reset_state();
    endfunction

    local function void reset_state();
      fields = lbm_config_reset();
      mode = MODE_IDLE;
      state = LBM_STATE_IDLE;
      result = LBM_RESULT_NONE;
      read_field = LBM_FIELD_SEED;
      length_error = 0;
      generator = '0;
      signature = '0;
      signature_unknown = '0;
      pattern_count = 0;
      window_counted = 0;
      shift_count = 0;
      commit_open = 0;
      test_mode = 0;
      scan_en = 0;
      clk_en = 0;
      dat_busy = 1;
      chain_si = '0;
      dat_tdo = 0;
      dat_tdo_unknown = 0;
      sample = '0;
      sample_unknown = '0;
      misr_shift = 0;
      misr_pending = 0;
      chain_shift_due.delete();
      window_start = -1;
      window_end   = -1;
      start_cycle  = 0;
      run_cycles   = 0;
    endfunction

    function logic [63:0] masked();
      return lbm_masked(num_chains, fields.mask_lo, fields.mask_hi);
    endfunction

    function void reset(longint cycle);
      if (cycle < now) $fatal(1, "model: reset at cycle %0d, already at %0d", cycle, now);
      reset_at[cycle] = 1;
      advance(cycle + 1);
    endfunction

    // A power input changes within cycle `cycle`, away from its edges, and `awake` is the AND
    // of both inputs after it. The synchronized value holds from cycle + 2. A fall while test
    // mode is high aborts in cycle a = cycle + 2, so the outputs toward the domain are low from
    // a + 1. Returns the first cycle of the new synchronized value.
    function longint power_input(bit awake, longint cycle);
      if (cycle + 2 <= now)
        $fatal(1, "model: power input change in cycle %0d, already at %0d", cycle, now);
      awake_at[cycle+1] = awake;
      return cycle + 2;
    endfunction

    // Synchronized value from `cycle` on, for a caller that sees the abort at the pins: a fall
    // in test mode aborts in cycle - 1, so test mode is low from `cycle`.
    function void set_awake(bit awake, longint cycle);
      if (cycle <= now) $fatal(1, "model: power change at cycle %0d, already at %0d", cycle, now);
      awake_at[cycle-1] = awake;
      if (!awake) abort_at[cycle-1] = 1;
    endfunction

    function void advance(longint cycle);
      while (now < cycle) edge_step();
    endfunction

    function logic [31:0] field_value(int unsigned field);
      case (field)
        LBM_FIELD_SEED: return fields.seed;
        LBM_FIELD_PATTERNS: return fields.patterns;
        LBM_FIELD_LENGTH: return fields.length;
        LBM_FIELD_PULSES: return fields.pulses;
        LBM_FIELD_INTERVAL: return fields.interval;
        LBM_FIELD_SETTLE: return fields.settle;
        LBM_FIELD_RATE: return fields.rate;
        LBM_FIELD_WARMUP: return fields.warmup;
        LBM_FIELD_MASK_LO: return fields.mask_lo;
        LBM_FIELD_MASK_HI: return (num_chains > 32) ? fields.mask_hi : 32'h0;
        LBM_FIELD_SIGNATURE: return signature;
        LBM_FIELD_PATTERN_COUNT: return pattern_count & 32'hffff;
        LBM_FIELD_STATUS: return {3'b000, 13'(shift_count), 8'h00, status_bits()};
        default: return 32'h0;
      endcase
    endfunction

    function logic [7:0] status_bits();
      return {length_error, 4'(result), 3'(state)};
    endfunction

    function logic [39:0] capture(longint cycle);
      advance(cycle);
      return {status_bits(), field_value(read_field)};
    endfunction

    function int unsigned update(logic [39:0] word, longint cycle);
      int unsigned answer;
      advance(cycle);
      answer = op_result(word);
      op_word[cycle] = word;
      advance(cycle + 1);
      return answer;
    endfunction

    function void run_bist(longint cycle);
      void'(update(lbm_ctl_word(LBM_OP_START_BIST, read_field, 32'h0), cycle));
      if (mode == MODE_BIST) advance(cycle + run_cycles);
    endfunction

    // a commit that a power abort cut has no update pulse; update_cycle is then the cycle after
    // its last shift
    function void data_commit(logic [LBM_MAX_BITS-1:0] bits, int unsigned length, bit capture,
                              longint update_cycle, bit updated = 1'b1);
      longint first = update_cycle - length;
      if ((length == 0 && updated) || length > LBM_MAX_BITS)
        $fatal(1, "model: commit of %0d bits", length);
      if (first - capture < now) $fatal(1, "model: data commit starts before cycle %0d", now);
      if (capture) hub_event[first-1] = EVENT_CAPTURE;
      for (int unsigned k = 0; k < length; k++) begin
        hub_event[first+k] = EVENT_SHIFT;
        hub_bit[first+k]   = bits[k];
      end
      if (!updated) return;
      hub_event[update_cycle] = EVENT_UPDATE;
      bank = '0;
      bank_unknown = '1;
      bank_first = first;
      loaded = null;
      loaded_edge = update_cycle + 1;
      advance(update_cycle + 2);
      if (window_start == update_cycle + 2) advance(window_end + 1);
      for (int unsigned k = 0; k < fields.warmup + LBM_DEPTH && k < LBM_MAX_BITS; k++)
      bank_unknown[k] = 1'b1;
    endfunction

    // result of an op as the state stands in its update cycle
    function int unsigned op_result(logic [39:0] word);
      int unsigned op = word[38:36];
      bit busy = (state == LBM_STATE_BIST || state == LBM_STATE_WINDOW || state == LBM_STATE_SCAN);
      case (op)
        LBM_OP_NOP: return result;
        LBM_OP_WRITE, LBM_OP_START_BIST, LBM_OP_START_SCAN: begin
          if (busy) return LBM_RESULT_BUSY;
          if (!awake) return LBM_RESULT_NO_POWER;
          if (op == LBM_OP_WRITE && !write_legal(word[35:32], word[31:0])) return LBM_RESULT_RANGE;
          if (op == LBM_OP_START_SCAN && fields.warmup + fields.length + LBM_DEPTH > LBM_MAX_BITS)
            return LBM_RESULT_LENGTH;
          return LBM_RESULT_OK;
        end
        LBM_OP_STOP, LBM_OP_EXIT: return LBM_RESULT_OK;
        default: return LBM_RESULT_BAD_OP;
      endcase
    endfunction

    function bit write_legal(int unsigned field, logic [31:0] value);
      logic [63:0] exists = '0;
      for (int unsigned i = 0; i < num_chains; i++) exists[i] = 1'b1;
      case (field)
        LBM_FIELD_SEED: return value != 0;
        LBM_FIELD_PATTERNS: return value >= 1 && value <= 65535;
        LBM_FIELD_LENGTH: return value >= 1 && value <= LBM_MAX_BITS;
        LBM_FIELD_PULSES: return value >= 1 && value <= 4;
        LBM_FIELD_INTERVAL, LBM_FIELD_RATE:
        return value == 1 || value == 2 || value == 4 || value == 8;
        LBM_FIELD_SETTLE: return value <= 7;
        LBM_FIELD_WARMUP: return value <= 255;
        LBM_FIELD_MASK_LO: return (value & ~exists[31:0]) == 0;
        LBM_FIELD_MASK_HI: return num_chains > 32 && (value & ~exists[63:32]) == 0;
        default: return 0;
      endcase
    endfunction

    local function void write_field(int unsigned field, logic [31:0] value);
      case (field)
        LBM_FIELD_SEED: fields.seed = value;
        LBM_FIELD_PATTERNS: fields.patterns = value;
        LBM_FIELD_LENGTH: fields.length = value;
        LBM_FIELD_PULSES: fields.pulses = value;
        LBM_FIELD_INTERVAL: fields.interval = value;
        LBM_FIELD_SETTLE: fields.settle = value;
        LBM_FIELD_RATE: fields.rate = value;
        LBM_FIELD_WARMUP: fields.warmup = value;
        LBM_FIELD_MASK_LO: fields.mask_lo = value;
        LBM_FIELD_MASK_HI: fields.mask_hi = value;
        default: ;
      endcase
    endfunction

    local function void end_activity(int unsigned next_mode, int unsigned next_state);
      mode = next_mode;
      state = next_state;
      window_start = -1;
      window_end = -1;
      chain_shift_due.delete();
    endfunction

    local function void apply_op(logic [39:0] word);
      int unsigned op = word[38:36];
      int unsigned answer = op_result(word);
      read_field = word[35:32];
      if (op == LBM_OP_NOP) return;
      result = answer;
      if (answer != LBM_RESULT_OK) return;
      case (op)
        LBM_OP_WRITE: write_field(word[35:32], word[31:0]);
        LBM_OP_START_BIST: begin
          mode = MODE_BIST;
          state = LBM_STATE_BIST;
          generator = fields.seed;
          signature = '0;
          signature_unknown = '0;
          pattern_count = 0;
          length_error = 0;
          start_cycle = now;
          run_cycles = lbm_bist_time(fields);
          shift_cycles.delete();
          pulse_cycles.delete();
          window_cycles.delete();
        end
        LBM_OP_START_SCAN: begin
          mode = MODE_SCAN;
          state = LBM_STATE_SCAN;
          pattern_count = 0;
          length_error = 0;
          shift_count = 0;
          commit_open = 0;
          start_cycle = now;
          run_cycles = 0;
          window_start = -1;
          window_end = -1;
          shift_cycles.delete();
          pulse_cycles.delete();
          window_cycles.delete();
        end
        LBM_OP_STOP: begin
          if (state == LBM_STATE_BIST || state == LBM_STATE_WINDOW || state == LBM_STATE_SCAN)
            end_activity(MODE_HOLD, LBM_STATE_STOPPED);
        end
        LBM_OP_EXIT: begin
          length_error = 0;
          end_activity(MODE_IDLE, LBM_STATE_IDLE);
        end
        default: ;
      endcase
    endfunction

    // where cycle t falls in the logic BIST run
    local function void bist_cycle(longint t, output bit shift, output bit pulse, output bit low,
                                   output bit in_window, output bit window_first,
                                   output bit window_last, output bit misr_on, output bit done);
      longint span = longint'(fields.length - 1) * fields.rate;
      longint window = 2 * fields.settle + longint'(fields.pulses - 1) * fields.interval + 2;
      longint period = span + window + 3;
      longint rel = t - start_cycle - 3;
      longint group;
      longint offset;
      shift = 0;
      pulse = 0;
      low = 0;
      in_window = 0;
      window_first = 0;
      window_last = 0;
      misr_on = 0;
      done = 0;
      if (rel < 0) return;
      group  = rel / period;
      offset = rel % period;
      if (group > fields.patterns || (group == fields.patterns && offset > span)) begin
        low  = 1;
        done = rel > longint'(fields.patterns) * period + span + 1;
        return;
      end
      if (offset <= span) begin
        shift   = (offset % fields.rate) == 0;
        misr_on = shift && group > 0;
        return;
      end
      offset -= span + 1;
      if (offset > window) return;
      in_window = 1;
      window_first = (offset == 0);
      window_last = (offset == window);
      low = (offset < window);
      if (offset >= 1 + fields.settle) begin
        longint k = offset - 1 - fields.settle;
        pulse = (k % fields.interval) == 0 && (k / fields.interval) < fields.pulses;
      end
    endfunction

    local function bit bist_shift_at(longint t);
      bit shift;
      bit ignored[7];
      bist_cycle(t, shift, ignored[0], ignored[1], ignored[2], ignored[3], ignored[4], ignored[5],
                 ignored[6]);
      return shift;
    endfunction

    // the edge ending cycle `now`, then the registers and outputs of the next cycle
    local function void edge_step();
      longint t = now;
      int unsigned event_kind = hub_event.exists(t) ? hub_event[t] : 0;
      logic [63:0] so = '0;
      logic [63:0] so_unknown = '0;
      logic [31:0] generator_now = generator;
      int unsigned shift_count_now = shift_count;
      bit stepped = 0;
      bit halt = 0;
      bit abort = (!awake || abort_at.exists(t)) && mode != MODE_IDLE;

      // domain edge, with the chain outputs that stood before it
      for (int unsigned c = 0; c < num_chains; c++) begin
        so[c] = domain.get_so(c);
        so_unknown[c] = domain.so_unknown(c);
      end
      domain.step(awake, test_mode, scan_en, clk_en, chain_si);
      if (loaded_edge == t) loaded = domain.copy();

      // the hub samples the data output that stands in its shift cycle
      if (event_kind == EVENT_SHIFT && t >= bank_first && t - bank_first < LBM_MAX_BITS) begin
        bank[t-bank_first] = dat_tdo;
        bank_unknown[t-bank_first] = dat_tdo_unknown;
      end

      // samples, compactor and misr
      if (misr_pending) begin
        signature = lbm_misr_step(signature, lbm_fold(sample, masked()));
        signature_unknown = lbm_misr_unknown(signature_unknown, lbm_fold(sample_unknown, masked()));
      end
      misr_pending = misr_shift && clk_en;
      dat_tdo = lbm_compact(sample, masked());
      dat_tdo_unknown = (sample_unknown & ~masked()) != 0;
      sample = so;
      sample_unknown = so_unknown;

      // data segment, ignored while busy and in the cycle of a power abort
      if (event_kind != 0 && mode == MODE_SCAN && !dat_busy && !abort) begin
        case (event_kind)
          EVENT_CAPTURE: begin
            generator   = '0;
            shift_count = 0;
            commit_open = 1;
          end
          EVENT_SHIFT: begin
            if (!commit_open) shift_count = 0;
            commit_open = 1;
            if (shift_count >= fields.warmup) chain_shift_due[t+2] = 1;
            generator = lbm_gen_step(generator_now, hub_bit[t]);
            stepped   = 1;
            shift_count++;
          end
          default: begin
            commit_open = 0;
            if (shift_count != fields.warmup + fields.length + LBM_DEPTH) length_error = 1;
            window_start = t + 2;
            window_end = window_start + 2 * fields.settle + (fields.pulses - 1) * fields.interval + 2;
            window_cycles.push_back(window_start - start_cycle);
          end
        endcase
      end
      if (event_kind != 0) begin
        hub_event.delete(t);
        if (hub_bit.exists(t)) hub_bit.delete(t);
      end

      // logic BIST: the generator steps two cycles ahead of each chain shift
      if (mode == MODE_BIST && bist_shift_at(t + 2)) begin
        generator = lbm_gen_step(generator_now, 1'b0);
        stepped   = 1;
      end

      // ops, then the abort, which an EXIT in the same cycle overrides
      if (op_word.exists(t)) begin
        halt = op_word[t][38:36] inside {LBM_OP_STOP, LBM_OP_EXIT};
        apply_op(op_word[t]);
        op_word.delete(t);
      end
      if (abort && mode != MODE_IDLE) begin
        end_activity(MODE_IDLE, LBM_STATE_ABORTED);
        halt = 1;
      end
      if (abort_at.exists(t)) abort_at.delete(t);

      // neither a generator step nor a data shift is taken in the cycle of a halt
      if (halt && stepped) begin
        generator   = generator_now;
        shift_count = shift_count_now;
      end

      if (awake_at.exists(t)) begin
        awake = awake_at[t];
        awake_at.delete(t);
      end
      if (reset_at.exists(t)) begin
        reset_at.delete(t);
        reset_state();
        now = t + 1;
        if (tracing) trace[now] = outputs();
        return;
      end

      now = t + 1;
      next_outputs(generator_now);
    endfunction

    // outputs and state of cycle `now`; the chain inputs follow the generator of the cycle before
    local function void next_outputs(logic [31:0] generator_before);
      longint t = now;
      bit shift = 0;
      bit pulse = 0;
      bit low = 0;
      bit in_window = 0;
      bit window_first = 0;
      bit window_last = 0;
      bit misr_on = 0;
      bit done = 0;

      misr_shift = 0;
      if (window_counted) begin
        pattern_count++;
        window_counted = 0;
      end
      case (mode)
        MODE_BIST: begin
          bist_cycle(t, shift, pulse, low, in_window, window_first, window_last, misr_on, done);
          test_mode = 1;
          scan_en = !low;
          clk_en = shift || pulse;
          misr_shift = misr_on;
          state = done ? LBM_STATE_DONE : in_window ? LBM_STATE_WINDOW : LBM_STATE_BIST;
          if (done) mode = MODE_HOLD;
          if (window_last) window_counted = 1;
          if (window_first) window_cycles.push_back(t - start_cycle);
        end
        MODE_SCAN: begin
          in_window = window_start >= 0 && t >= window_start && t <= window_end;
          shift = chain_shift_due.exists(t);
          if (shift) chain_shift_due.delete(t);
          test_mode = 1;
          scan_en = !(in_window && t < window_end);
          pulse = 0;
          if (in_window && t >= window_start + 1 + fields.settle) begin
            longint k = t - window_start - 1 - fields.settle;
            pulse = (k % fields.interval) == 0 && (k / fields.interval) < fields.pulses;
          end
          clk_en = shift || pulse;
          state  = in_window ? LBM_STATE_WINDOW : LBM_STATE_SCAN;
          if (in_window && t == window_end) window_counted = 1;
        end
        MODE_HOLD: begin
          test_mode = 1;
          scan_en = 0;
          clk_en = 0;
        end
        default: begin
          test_mode = 0;
          scan_en = 0;
          clk_en = 0;
        end
      endcase
      dat_busy = (mode != MODE_SCAN) ||
          (window_start >= 0 && t >= window_start - 1 && t <= window_end);
      if (mode == MODE_SCAN && window_end >= 0 && t > window_end) begin
        window_start = -1;
        window_end   = -1;
      end
      chain_si = test_mode ? lbm_phase_shift(generator_before) : 64'h0;
      for (int unsigned i = num_chains; i < LBM_MAX_CHAINS; i++) chain_si[i] = 1'b0;
      if (clk_en && scan_en) shift_cycles.push_back(t - start_cycle);
      if (clk_en && !scan_en) pulse_cycles.push_back(t - start_cycle);
      if (tracing) trace[t] = outputs();
    endfunction

    function lbm_outputs_t outputs();
      return '{awake, test_mode, scan_en, clk_en, dat_busy, dat_tdo, dat_tdo_unknown, chain_si};
    endfunction

    function void start_trace();
      tracing = 1;
      trace[now] = outputs();
    endfunction
  endclass

endpackage
