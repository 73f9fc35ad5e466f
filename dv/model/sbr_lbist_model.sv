package sbr_lbist_model_pkg;
  import sbr_domain_pkg::*;

  localparam logic [31:0] LBM_POLY = 32'h0040_0007;
  localparam logic [31:0] LBM_INJECT = 32'h0101_0101;
  localparam int unsigned LBM_DEPTH = 4;
  localparam int unsigned LBM_MAX_BITS = 4096;
  localparam int unsigned LBM_MAX_CHAINS = 64;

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
    return '0;
  endfunction

  function automatic logic [31:0] lbm_misr_step(logic [31:0] m, logic [31:0] d);
    return '0;
  endfunction

  function automatic logic [63:0] lbm_phase_shift(logic [31:0] g);
    return '0;
  endfunction

  function automatic logic [63:0] lbm_masked(int unsigned num_chains, logic [31:0] mask_lo,
                                             logic [31:0] mask_hi);
    return '0;
  endfunction

  function automatic logic [31:0] lbm_fold(logic [63:0] outputs, logic [63:0] masked);
    return '0;
  endfunction

  function automatic bit lbm_compact(logic [63:0] outputs, logic [63:0] masked);
    return 0;
  endfunction

  function automatic logic [39:0] lbm_ctl_word(int unsigned op, int unsigned field,
                                               logic [31:0] value);
    return {1'b0, 3'(op), 4'(field), value};
  endfunction

  function automatic longint lbm_bist_time(lbm_config_t cfg);
    return 0;
  endfunction

  class lbm_domain;
    bit held_reset;
    int unsigned shift_count;
    int unsigned capture_count;
    int unsigned scan_en_changes_clocked;
    int unsigned clk_en_outside_test;
    int unsigned shifts_in_reset;

    function new(sbr_domain_cfg cfg);
    endfunction

    function void configure(sbr_domain_cfg cfg);
    endfunction

    function void step(bit wake, bit test_mode, bit scan_en, bit clk_en, logic [63:0] chain_si,
                       logic [63:0] chain_si_unknown = '0);
    endfunction

    function bit get_cell(int unsigned chain, int unsigned position);
      return 0;
    endfunction

    function bit cell_unknown(int unsigned chain, int unsigned position);
      return 1;
    endfunction

    function bit get_so(int unsigned chain);
      return 0;
    endfunction

    function bit so_unknown(int unsigned chain);
      return 1;
    endfunction

    function lbm_domain copy();
      return null;
    endfunction

    function void set_all_unknown();
    endfunction

    function void clear_counters();
    endfunction
  endclass

  class lbm_lbist;
    lbm_config_t fields;
    lbm_domain domain;
    lbm_domain loaded;
    int unsigned num_chains;
    int unsigned state;
    int unsigned result;
    int unsigned read_field;
    bit length_error;
    logic [31:0] generator;
    logic [31:0] signature;
    logic [31:0] signature_unknown;
    int unsigned pattern_count;
    int unsigned shift_count;
    longint now;

    bit test_mode;
    bit scan_en;
    bit clk_en;
    bit dat_busy;
    logic [63:0] chain_si;

    longint start_cycle;
    longint run_cycles;
    longint shift_cycles[$];
    longint pulse_cycles[$];
    longint window_cycles[$];

    logic [LBM_MAX_BITS-1:0] bank;
    logic [LBM_MAX_BITS-1:0] bank_unknown;

    function new(int unsigned num_chains, sbr_domain_cfg domain_cfg);
      this.num_chains = num_chains;
      domain = new(domain_cfg);
    endfunction

    function void reset(longint cycle);
    endfunction

    function void set_awake(bit awake, longint cycle);
    endfunction

    function void advance(longint cycle);
    endfunction

    function logic [39:0] capture(longint cycle);
      return '0;
    endfunction

    function int unsigned update(logic [39:0] word, longint cycle);
      return 0;
    endfunction

    function void data_commit(logic [LBM_MAX_BITS-1:0] bits, int unsigned length, bit capture,
                              longint update_cycle);
    endfunction

    function void run_bist(longint cycle);
    endfunction
  endclass

endpackage
