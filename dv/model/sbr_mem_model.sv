package sbr_mem_model_pkg;
  import sbr_pkg::*;
  import sbr_model_pkg::*;

  localparam int unsigned MM_HUBS = MODEL_MAX_HUBS;
  localparam int unsigned MM_MEMS = MODEL_MAX_MEMS;

  // fault kinds; the victim cell is {word, bit_index}, the aggressor {agg_word, agg_bit}
  localparam logic [1:0] FAULT_STUCK = 2'd0;
  localparam logic [1:0] FAULT_TRANSITION = 2'd1;
  localparam logic [1:0] FAULT_COUPLE_INV = 2'd2;
  localparam logic [1:0] FAULT_COUPLE_ID = 2'd3;

  // value: stuck value, forced value of an idempotent coupling, or for a transition fault
  // the direction that fails (1: the cell cannot rise); agg_rise: the aggressor transition
  typedef struct packed {
    logic [1:0]  kind;
    logic [15:0] word;
    logic [4:0]  bit_index;
    logic        value;
    logic [15:0] agg_word;
    logic [4:0]  agg_bit;
    logic        agg_rise;
  } fault_t;

  typedef struct packed {
    logic [15:0] word;
    logic [4:0]  bit_index;
    logic        invert;
    logic        value;
  } effect_t;

  // return path of the repair chain
  localparam int unsigned CHAIN_CLEAN = 0;
  localparam int unsigned CHAIN_STUCK0 = 1;
  localparam int unsigned CHAIN_STUCK1 = 2;

  // sequencer phases as seen on the pins
  localparam int unsigned PHASE_WAIT = 0;
  localparam int unsigned PHASE_CLEAR = 1;
  localparam int unsigned PHASE_FIRST = 2;
  localparam int unsigned PHASE_REPAIR = 3;
  localparam int unsigned PHASE_RERUN = 4;

  localparam logic [2:0] ST_NOT_RUN = 3'd0;
  localparam logic [2:0] ST_PASS = 3'd1;
  localparam logic [2:0] ST_ALLOCATED = 3'd2;
  localparam logic [2:0] ST_REPAIRED = 3'd3;
  localparam logic [2:0] ST_UNREPAIRABLE = 3'd4;

  // fault lists and chain faults, per hub and instance
  fault_t faults[MM_HUBS][MM_MEMS][$];
  int unsigned fault_total[MM_HUBS][MM_MEMS];
  int unsigned chain_stuck[MM_HUBS];
  bit chain_flip_request[MM_HUBS];
  bit chain_flip_pending[MM_HUBS];

  // cell contents as the sram models hold them, so that a pass starts from what is stored
  word_t cell_mirror[MM_HUBS][MM_MEMS][int unsigned];

  // repair latches, written by the sram models
  logic latch_en[MM_HUBS][MM_MEMS];
  logic [15:0] latch_row[MM_HUBS][MM_MEMS];
  int unsigned chain_updates[MM_HUBS];

  // errors seen by the sram and power models
  int unsigned mem_error_count[MM_HUBS];
  string mem_first_error[MM_HUBS];

  // prediction of the boot in progress
  logic [2:0] exp_state[MM_HUBS][MM_MEMS];
  logic [15:0] exp_row[MM_HUBS][MM_MEMS];
  logic exp_timeout[MM_HUBS][MM_MEMS];
  logic [2:0] first_state[MM_HUBS][MM_MEMS];
  logic [15:0] first_row[MM_HUBS][MM_MEMS];
  bit rerun_fail[MM_HUBS][MM_MEMS];
  logic exp_latch_en[MM_HUBS][MM_MEMS];
  logic [15:0] exp_latch_row[MM_HUBS][MM_MEMS];
  logic latch_en_at_start[MM_HUBS][MM_MEMS];
  logic [15:0] latch_row_at_start[MM_HUBS][MM_MEMS];
  int unsigned exp_updates[MM_HUBS];
  bit exp_chain_fail[MM_HUBS];
  bit exp_clear_fail[MM_HUBS];
  bit exp_fallback[MM_HUBS];
  bit exp_bist[MM_HUBS];
  bit exp_reload_ok[MM_HUBS];
  bit exp_rerun[MM_HUBS];
  bit exp_unrepairable_irq[MM_HUBS];
  bit exp_record_written[MM_HUBS];
  bit exp_reload[MM_HUBS];
  bit exp_reload_op[MM_HUBS];
  bit exp_may_expire[MM_HUBS];
  int unsigned exp_exponent[MM_HUBS];

  // live states when the run began, kept until the hub has seen the start
  logic [2:0] start_state[MM_HUBS][MM_MEMS];
  logic [15:0] start_row[MM_HUBS][MM_MEMS];
  logic start_timeout[MM_HUBS][MM_MEMS];
  bit start_known[MM_HUBS][MM_MEMS];

  // the run as the pins and the sram models saw it, in hub cycles counted by the power models
  typedef struct packed {
    longint unsigned cycle;
    logic [15:0] row;
  } seen_fail_t;

  longint unsigned hub_cycle[MM_HUBS];
  longint unsigned run_start_cycle[MM_HUBS];
  longint unsigned stop_request_cycle[MM_HUBS];
  longint unsigned phase_cycle[MM_HUBS][$];
  int unsigned phase_value[MM_HUBS][$];
  longint unsigned shift_cycle[MM_HUBS][$];
  seen_fail_t seen_fails[MM_HUBS][MM_MEMS][$];

  // a read is compared within this many cycles, one instance per cycle after the data
  function automatic int unsigned compare_lag(int unsigned hub);
    return cfg_num_mems[hub] + 4;
  endfunction

  localparam int unsigned UNKNOWN = 2;

  function automatic void mem_error(int unsigned hub, string text);
    if (mem_error_count[hub] == 0) mem_first_error[hub] = text;
    mem_error_count[hub]++;
    $display("[%0t] hub %0d memory error: %s", $realtime, hub, text);
  endfunction

  function automatic int unsigned mem_count(int unsigned hub);
    return cfg_num_mems[hub];
  endfunction

  function automatic int unsigned mem_words(int unsigned hub, int unsigned mem);
    return cfg_mem_words[hub][mem];
  endfunction

  function automatic int unsigned mem_rows(int unsigned hub, int unsigned mem);
    return cfg_mem_words[hub][mem] >> cfg_col_bits[hub];
  endfunction

  function automatic int unsigned chain_length(int unsigned hub);
    return cfg_num_mems[hub] * (1 + row_w(hub));
  endfunction

  // boot figure of the specification for 8 x 2,048 words, and the same rule for other sizes
  function automatic longint unsigned boot_bound(int unsigned hub);
    longint unsigned words = 0;
    for (int m = 0; m < cfg_num_mems[hub]; m++) words += cfg_mem_words[hub][m];
    return (words * 105) / 10 + 2000;
  endfunction

  // fault set up

  function automatic void mem_clear_faults(int unsigned hub);
    for (int m = 0; m < MM_MEMS; m++) begin
      faults[hub][m].delete();
      fault_total[hub][m] = 0;
    end
    chain_stuck[hub] = CHAIN_CLEAN;
    chain_flip_request[hub] = 1'b0;
    chain_flip_pending[hub] = 1'b0;
  endfunction

  // a cell is {row, column, bit}; row mem_rows() is the spare row
  function automatic int unsigned cell_word(int unsigned hub, int unsigned row, int unsigned col);
    return (row << cfg_col_bits[hub]) + col;
  endfunction

  function automatic void add_fault(int unsigned hub, int unsigned mem, fault_t fault);
    faults[hub][mem].push_back(fault);
    fault_total[hub][mem] = faults[hub][mem].size();
  endfunction

  function automatic void mem_add_stuck(int unsigned hub, int unsigned mem, int unsigned row,
                                        int unsigned col, int unsigned bit_index, bit value);
    fault_t fault = '0;
    fault.kind = FAULT_STUCK;
    fault.word = 16'(cell_word(hub, row, col));
    fault.bit_index = 5'(bit_index);
    fault.value = value;
    add_fault(hub, mem, fault);
  endfunction

  function automatic void mem_add_transition(int unsigned hub, int unsigned mem, int unsigned row,
                                             int unsigned col, int unsigned bit_index,
                                             bit no_rise);
    fault_t fault = '0;
    fault.kind = FAULT_TRANSITION;
    fault.word = 16'(cell_word(hub, row, col));
    fault.bit_index = 5'(bit_index);
    fault.value = no_rise;
    add_fault(hub, mem, fault);
  endfunction

  // inversion coupling when invert is set, otherwise the victim is forced to value
  function automatic void mem_add_coupling(
      int unsigned hub, int unsigned mem, bit invert, int unsigned agg_row, int unsigned agg_col,
      int unsigned agg_bit, bit agg_rise, int unsigned row, int unsigned col,
      int unsigned bit_index, bit value);
    fault_t fault = '0;
    fault.kind = invert ? FAULT_COUPLE_INV : FAULT_COUPLE_ID;
    fault.word = 16'(cell_word(hub, row, col));
    fault.bit_index = 5'(bit_index);
    fault.value = value;
    fault.agg_word = 16'(cell_word(hub, agg_row, agg_col));
    fault.agg_bit = 5'(agg_bit);
    fault.agg_rise = agg_rise;
    add_fault(hub, mem, fault);
  endfunction

  // the returned bit is inverted on the first checked shift of the next chain operation
  function automatic void mem_arm_chain_flip(int unsigned hub);
    chain_flip_request[hub] = 1'b1;
    chain_flip_pending[hub] = 1'b1;
  endfunction

  // repair latches as a power-up leaves them
  function automatic void mem_set_latch(int unsigned hub, int unsigned mem, bit enable,
                                        int unsigned row);
    latch_en[hub][mem]  = enable;
    latch_row[hub][mem] = 16'(row);
  endfunction

  function automatic void mem_random_latches(int unsigned hub);
    for (int m = 0; m < cfg_num_mems[hub]; m++) begin
      mem_set_latch(hub, m, $urandom_range(1), $urandom_range(mem_rows(hub, m) - 1));
    end
  endfunction

  // run log, written by the power and sram models

  function automatic void mem_run_begin(int unsigned hub);
    run_start_cycle[hub] = hub_cycle[hub];
    phase_cycle[hub] = {hub_cycle[hub]};
    phase_value[hub] = {PHASE_WAIT};
    shift_cycle[hub].delete();
    for (int m = 0; m < MM_MEMS; m++) seen_fails[hub][m].delete();
  endfunction

  function automatic void mem_log_phase(int unsigned hub, int unsigned phase);
    phase_cycle[hub].push_back(hub_cycle[hub]);
    phase_value[hub].push_back(phase);
  endfunction

  function automatic void mem_log_shift(int unsigned hub);
    shift_cycle[hub].push_back(hub_cycle[hub]);
  endfunction

  function automatic void mem_log_fail(int unsigned hub, int unsigned mem, int unsigned row);
    seen_fails[hub][mem].push_back('{cycle: hub_cycle[hub], row: 16'(row)});
  endfunction

  function automatic int unsigned phase_at(int unsigned hub, longint unsigned cycle);
    int unsigned phase = PHASE_WAIT;
    foreach (phase_cycle[hub][i]) if (phase_cycle[hub][i] <= cycle) phase = phase_value[hub][i];
    return phase;
  endfunction

  function automatic longint unsigned phase_start(int unsigned hub, int unsigned phase);
    foreach (phase_cycle[hub][i]) if (phase_value[hub][i] == phase) return phase_cycle[hub][i];
    return '1;
  endfunction

  function automatic int unsigned shifts_before(int unsigned hub, longint unsigned cycle);
    int unsigned count = 0;
    foreach (shift_cycle[hub][i]) if (shift_cycle[hub][i] < cycle) count++;
    return count;
  endfunction

  // cell behaviour, shared by the sram models and the march prediction

  function automatic word_t fault_stuck(int unsigned hub, int unsigned mem, int unsigned word,
                                        word_t value);
    for (int i = 0; i < faults[hub][mem].size(); i++) begin
      if (faults[hub][mem][i].kind == FAULT_STUCK && faults[hub][mem][i].word == word) begin
        value[faults[hub][mem][i].bit_index] = faults[hub][mem][i].value;
      end
    end
    return value;
  endfunction

  // the stored word after a write, and the coupling effects on other cells
  function automatic word_t fault_write(int unsigned hub, int unsigned mem, int unsigned word,
                                        word_t old_value, word_t data,
                                        output effect_t effects[$]);
    word_t value = data;
    effects = {};
    for (int i = 0; i < faults[hub][mem].size(); i++) begin
      fault_t fault = faults[hub][mem][i];
      if (fault.kind == FAULT_TRANSITION && fault.word == word) begin
        if (fault.value && !old_value[fault.bit_index] && data[fault.bit_index])
          value[fault.bit_index] = 1'b0;
        if (!fault.value && old_value[fault.bit_index] && !data[fault.bit_index])
          value[fault.bit_index] = 1'b1;
      end
    end
    value = fault_stuck(hub, mem, word, value);
    for (int i = 0; i < faults[hub][mem].size(); i++) begin
      fault_t fault = faults[hub][mem][i];
      if ((fault.kind == FAULT_COUPLE_INV || fault.kind == FAULT_COUPLE_ID) &&
          fault.agg_word == word && old_value[fault.agg_bit] != value[fault.agg_bit] &&
          value[fault.agg_bit] == fault.agg_rise) begin
        effects.push_back('{
            word: fault.word,
            bit_index: fault.bit_index,
            invert: fault.kind == FAULT_COUPLE_INV,
            value: fault.value
        });
      end
    end
    return value;
  endfunction

  function automatic word_t cell_value(int unsigned hub, int unsigned mem, int unsigned word);
    return cell_mirror[hub][mem].exists(word) ? cell_mirror[hub][mem][word] : '0;
  endfunction

  // march program and backgrounds as the registers hold them

  function automatic void mem_program(int unsigned hub, output logic [10:0] elems[$],
                                      output word_t backgrounds[$]);
    int unsigned count = (reg_march_len[hub] > MODEL_ELEMS) ? MODEL_ELEMS : reg_march_len[hub];
    elems = {};
    for (int e = 0; e < count; e++) elems.push_back(reg_march_elem[hub][e]);
    backgrounds = {};
    if (reg_boot_ctrl[hub][BOOT_BG_SOLID_BIT]) backgrounds.push_back(BG_SOLID);
    if (reg_boot_ctrl[hub][BOOT_BG_CHECKER_BIT]) backgrounds.push_back(BG_CHECKER_EVEN);
    if (backgrounds.size() == 0) backgrounds.push_back(BG_SOLID);
  endfunction

  function automatic word_t march_data(int unsigned hub, word_t background, int unsigned addr,
                                       bit invert);
    word_t value = background;
    if (background != BG_SOLID && ((addr >> cfg_col_bits[hub]) & 1)) value = BG_CHECKER_ODD;
    return invert ? ~value : value;
  endfunction

  // one pass of the program over one instance: the rows of every failing compare, in order;
  // store carries the cells that faults touch from one pass to the next
  function automatic void march_pass(int unsigned hub, int unsigned mem, bit repaired,
                                     int unsigned repaired_row, output int unsigned fails[$],
                                     inout word_t store[int unsigned]);
    int unsigned words = cfg_mem_words[hub][mem];
    int unsigned col_bits = cfg_col_bits[hub];
    int unsigned physical[$];
    int unsigned addresses[$];
    logic [10:0] elems[$];
    word_t backgrounds[$];
    fails = {};

    // physical words that any fault touches, and the addresses that reach them
    for (int i = 0; i < faults[hub][mem].size(); i++) begin
      physical.push_back(faults[hub][mem][i].word);
      if (faults[hub][mem][i].kind >= FAULT_COUPLE_INV)
        physical.push_back(faults[hub][mem][i].agg_word);
    end
    foreach (physical[i]) begin
      int unsigned word = physical[i];
      int unsigned addr;
      bit reached = 1'b1;
      if (!store.exists(word))
        store[word] = fault_stuck(hub, mem, word, cell_value(hub, mem, word));
      if (word >= words) begin
        reached = repaired;
        addr = (repaired_row << col_bits) + (word - words);
      end else begin
        reached = !(repaired && (word >> col_bits) == repaired_row);
        addr = word;
      end
      if (reached) addresses.push_back(addr);
    end
    addresses = addresses.unique();
    addresses.sort();

    mem_program(hub, elems, backgrounds);
    foreach (backgrounds[b]) begin
      foreach (elems[e]) begin
        bit down = elems[e][10];
        int unsigned last_op = elems[e][9:8];
        for (int k = 0; k < addresses.size(); k++) begin
          int unsigned addr = down ? addresses[addresses.size()-1-k] : addresses[k];
          int unsigned word = addr;
          if (repaired && (addr >> col_bits) == repaired_row)
            word = words + (addr & ((1 << col_bits) - 1));
          for (int j = 0; j <= last_op; j++) begin
            bit write = elems[e][2*j];
            bit invert = elems[e][2*j+1];
            word_t expect_value = march_data(hub, backgrounds[b], addr, invert);
            if (write) begin
              effect_t effects[$];
              store[word] = fault_write(hub, mem, word, store[word], expect_value, effects);
              foreach (effects[x]) begin
                int unsigned victim = effects[x].word;
                word_t value = store.exists(victim) ? store[victim] : cell_value(hub, mem, victim);
                if (effects[x].invert) value[effects[x].bit_index] = !value[effects[x].bit_index];
                else value[effects[x].bit_index] = effects[x].value;
                store[victim] = fault_stuck(hub, mem, victim, value);
              end
            end else if (store[word] !== expect_value) begin
              fails.push_back(addr >> col_bits);
            end
          end
        end
      end
    end
  endfunction

  // chain operations: the outcome of the check, consuming an armed flip
  function automatic logic chain_check(int unsigned hub, logic enables[$], logic [15:0] rows[$]);
    logic ok = 1'b1;
    if (chain_flip_pending[hub]) begin
      chain_flip_pending[hub] = 1'b0;
      return 1'b0;
    end
    if (chain_stuck[hub] == CHAIN_CLEAN) return 1'b1;
    for (int m = 0; m < enables.size(); m++) begin
      bit stuck_value = (chain_stuck[hub] == CHAIN_STUCK1);
      if (enables[m] !== 1'bx && enables[m] != stuck_value) return 1'b0;
      for (int b = 0; b < row_w(hub); b++) begin
        if (rows[m][b] === 1'bx) ok = 1'bx;
        else if (rows[m][b] != stuck_value) return 1'b0;
      end
    end
    return ok;
  endfunction

  // program size in the registers: operations per address and backgrounds
  function automatic int unsigned program_ops(int unsigned hub);
    logic [10:0] elems[$];
    word_t backgrounds[$];
    int unsigned ops = 0;
    mem_program(hub, elems, backgrounds);
    foreach (elems[e]) ops += elems[e][9:8] + 1;
    return ops * backgrounds.size();
  endfunction

  function automatic bit reset_program(int unsigned hub);
    if (reg_march_len[hub] != MODEL_MARCH_LEN_RESET) return 1'b0;
    for (int e = 0; e < 6; e++) if (reg_march_elem[hub][e] != MODEL_MARCH_C[e]) return 1'b0;
    return reg_boot_ctrl[hub][BOOT_BG_SOLID_BIT] && !reg_boot_ctrl[hub][BOOT_BG_CHECKER_BIT];
  endfunction

  // the boot figure scaled by the largest instance and the program, since fewer instances
  // never compare more lanes per read; chain operations do not scale, so they are added
  localparam longint unsigned BOOT_FIGURE = 174_032;

  function automatic longint unsigned run_bound(int unsigned hub);
    longint unsigned words = 0;
    longint unsigned march;
    for (int m = 0; m < cfg_num_mems[hub]; m++)
      if (cfg_mem_words[hub][m] > words) words = cfg_mem_words[hub][m];
    march = (BOOT_FIGURE * words * program_ops(hub) + 2048 * 10 - 1) / (2048 * 10);
    return march + 3 * (2 * chain_length(hub) + 16);
  endfunction

  // what a boot will do, from the registers, faults and latches as they are now

  function automatic void predict_bist(int unsigned hub);
    int unsigned mems = cfg_num_mems[hub];
    logic enables[$];
    logic [15:0] rows[$];
    logic check;
    bit any_allocated = 1'b0;
    word_t stores[MM_MEMS][int unsigned];
    exp_bist[hub] = 1'b1;
    exp_rerun[hub] = 1'b0;
    for (int m = 0; m < mems; m++) begin
      exp_timeout[hub][m] = 1'b0;
      rerun_fail[hub][m] = 1'b0;
    end

    // chain with every enable off; the rows of a cleared field are not specified
    for (int m = 0; m < mems; m++) begin
      enables.push_back(1'b0);
      rows.push_back('x);
    end
    check = chain_check(hub, enables, rows);
    if (check === 1'bx) mem_error(hub, "model: chain check of the clearing load not predictable");
    if (check !== 1'b1) begin
      exp_chain_fail[hub] = 1'b1;
      exp_clear_fail[hub] = 1'b1;
      for (int m = 0; m < mems; m++) begin
        first_state[hub][m] = ST_UNREPAIRABLE;
        first_row[hub][m] = '0;
        exp_state[hub][m] = ST_UNREPAIRABLE;
        exp_row[hub][m] = '0;
      end
      exp_bist[hub] = 1'b0;
      return;
    end
    exp_updates[hub]++;
    for (int m = 0; m < mems; m++) begin
      exp_latch_en[hub][m]  = 1'b0;
      exp_latch_row[hub][m] = 'x;
    end

    // first pass
    for (int m = 0; m < mems; m++) begin
      int unsigned fails[$];
      stores[m].delete();
      march_pass(hub, m, 1'b0, 0, fails, stores[m]);
      first_row[hub][m] = '0;
      if (fails.size() == 0) begin
        first_state[hub][m] = ST_PASS;
      end else begin
        first_state[hub][m] = ST_ALLOCATED;
        first_row[hub][m] = 16'(fails[0]);
        foreach (fails[i]) if (fails[i] != fails[0]) first_state[hub][m] = ST_UNREPAIRABLE;
      end
      if (first_state[hub][m] == ST_ALLOCATED) any_allocated = 1'b1;
      exp_state[hub][m] = first_state[hub][m];
      exp_row[hub][m] = first_row[hub][m];
    end
    if (!any_allocated) return;

    // chain with the allocated instances
    enables = {};
    rows = {};
    for (int m = 0; m < mems; m++) begin
      enables.push_back(first_state[hub][m] == ST_ALLOCATED);
      rows.push_back((first_state[hub][m] == ST_ALLOCATED) ? first_row[hub][m] : 16'hxxxx);
    end
    check = chain_check(hub, enables, rows);
    if (check === 1'bx) mem_error(hub, "model: chain check of the repair load not predictable");
    if (check !== 1'b1) begin
      exp_chain_fail[hub] = 1'b1;
      for (int m = 0; m < mems; m++) begin
        if (first_state[hub][m] == ST_ALLOCATED) exp_state[hub][m] = ST_UNREPAIRABLE;
      end
    end else begin
      exp_updates[hub]++;
      exp_rerun[hub] = 1'b1;
      for (int m = 0; m < mems; m++) begin
        if (first_state[hub][m] == ST_ALLOCATED) begin
          int unsigned fails[$];
          exp_latch_en[hub][m]  = 1'b1;
          exp_latch_row[hub][m] = first_row[hub][m];
          march_pass(hub, m, 1'b1, first_row[hub][m], fails, stores[m]);
          rerun_fail[hub][m] = fails.size() != 0;
          exp_state[hub][m] = rerun_fail[hub][m] ? ST_UNREPAIRABLE : ST_REPAIRED;
        end
      end
    end
  endfunction

  function automatic void predict_boot(int unsigned hub);
    predict_run(hub, reg_boot_ctrl[hub][BOOT_MODE_BIT]);
  endfunction

  function automatic void predict_run(int unsigned hub, bit reload);
    int unsigned mems = cfg_num_mems[hub];
    bit valid = 1'b1;
    exp_updates[hub] = 0;
    exp_chain_fail[hub] = 1'b0;
    exp_clear_fail[hub] = 1'b0;
    exp_fallback[hub] = 1'b0;
    exp_reload_ok[hub] = 1'b0;
    exp_unrepairable_irq[hub] = 1'b0;
    exp_record_written[hub] = 1'b1;
    exp_reload[hub] = reload;
    exp_reload_op[hub] = 1'b0;
    exp_exponent[hub] = reg_boot_ctrl[hub][BOOT_WDOG_LSB+:BOOT_WDOG_W];
    exp_may_expire[hub] = (64'd1 << exp_exponent[hub]) <= 4 * run_bound(hub) + 20_000;
    for (int m = 0; m < mems; m++) begin
      exp_latch_en[hub][m]  = latch_en[hub][m];
      exp_latch_row[hub][m] = latch_row[hub][m];
    end

    if (reload) begin
      logic enables[$];
      logic [15:0] rows[$];
      logic check;
      for (int m = 0; m < mems; m++) begin
        logic [2:0] state = reg_record_state[hub][m];
        if (!(state inside {ST_PASS, ST_REPAIRED, ST_UNREPAIRABLE})) valid = 1'b0;
        if (state == ST_REPAIRED && reg_record_row[hub][m] >= mem_rows(hub, m)) valid = 1'b0;
        enables.push_back(state == ST_REPAIRED);
        rows.push_back((state == ST_REPAIRED) ? reg_record_row[hub][m] : 16'hxxxx);
      end
      if (valid) begin
        exp_reload_op[hub] = 1'b1;
        check = chain_check(hub, enables, rows);
        if (check === 1'bx) mem_error(hub, "model: chain check of the reload not predictable");
        if (check === 1'b1) begin
          exp_reload_ok[hub] = 1'b1;
          exp_bist[hub] = 1'b0;
          exp_updates[hub] = 1;
          exp_record_written[hub] = 1'b0;
          for (int m = 0; m < mems; m++) begin
            exp_state[hub][m] = reg_record_state[hub][m];
            exp_row[hub][m] = reg_record_row[hub][m];
            exp_timeout[hub][m] = 1'b0;
            exp_latch_en[hub][m] = enables[m];
            exp_latch_row[hub][m] = enables[m] ? rows[m] : 16'hxxxx;
          end
          return;
        end
        exp_chain_fail[hub] = 1'b1;
      end
      exp_fallback[hub] = 1'b1;
    end

    predict_bist(hub);
    for (int m = 0; m < mems; m++) begin
      if (exp_state[hub][m] == ST_UNREPAIRABLE) exp_unrepairable_irq[hub] = 1'b1;
    end
  endfunction

  // repair latches after a stopped run that gave this many update pulses
  function automatic void latches_after_stop(int unsigned hub, int unsigned updates);
    int unsigned mems = cfg_num_mems[hub];
    for (int m = 0; m < mems; m++) begin
      if (updates == 0) begin
        exp_latch_en[hub][m]  = latch_en_at_start[hub][m];
        exp_latch_row[hub][m] = latch_row_at_start[hub][m];
      end else if (updates == 1) begin
        exp_latch_en[hub][m]  = 1'b0;
        exp_latch_row[hub][m] = 'x;
      end else begin
        exp_latch_en[hub][m]  = first_state[hub][m] == ST_ALLOCATED;
        exp_latch_row[hub][m] = exp_latch_en[hub][m] ? first_row[hub][m] : 16'hxxxx;
      end
    end
  endfunction

  // register view, pushed into the register model

  // the live row resets to 0 like the rest of the register
  function automatic void mem_reset_view(int unsigned hub);
    for (int m = 0; m < MM_MEMS; m++) live_mask[hub][m] = '1;
  endfunction

  function automatic void live_set(int unsigned hub, int unsigned mem, logic [2:0] state,
                                   bit state_known, logic [15:0] row, bit row_known,
                                   bit timeout, bit timeout_known);
    live_state[hub][mem] = state;
    live_row[hub][mem] = row_known ? row : 16'h0;
    live_timeout[hub][mem] = timeout;
    live_mask[hub][mem] = {
      row_known ? 16'hffff : 16'h0000, 11'h7ff, timeout_known, 1'b1, state_known ? 3'b111 : 3'b000
    };
  endfunction

  function automatic void status_unknown(int unsigned hub, int unsigned bit_index);
    seq_status_mask[hub][bit_index] = 1'b0;
  endfunction

  function automatic void status_set(int unsigned hub, int unsigned bit_index, bit value);
    seq_status[hub][bit_index] = value;
    seq_status_mask[hub][bit_index] = 1'b1;
  endfunction

  // 0 clear, 1 set, UNKNOWN either
  function automatic void status_bit(int unsigned hub, int unsigned bit_index,
                                     int unsigned value);
    if (value == UNKNOWN) status_unknown(hub, bit_index);
    else status_set(hub, bit_index, value[0]);
  endfunction

  function automatic void status_state(int unsigned hub, logic [2:0] state, bit known);
    seq_status[hub][2:0] = state;
    seq_status_mask[hub][2:0] = known ? 3'b111 : 3'b000;
  endfunction

  function automatic void set_irq(int unsigned hub, int unsigned bit_index, int unsigned value);
    if (value == 1) begin
      reg_irq_status[hub][bit_index] = 1'b1;
      irq_unknown[hub][bit_index] = 1'b0;
    end else if (value == UNKNOWN && reg_irq_status[hub][bit_index] !== 1'b1) begin
      irq_unknown[hub][bit_index] = 1'b1;
    end
  endfunction

  // a run starts (wake, or the start bit)
  function automatic void mem_run_started(int unsigned hub);
    for (int m = 0; m < cfg_num_mems[hub]; m++) begin
      start_state[hub][m] = live_state[hub][m];
      start_row[hub][m] = live_row[hub][m];
      start_timeout[hub][m] = live_timeout[hub][m];
      start_known[hub][m] = live_mask[hub][m] == 32'hffff_ffff;
      latch_en_at_start[hub][m] = latch_en[hub][m];
      latch_row_at_start[hub][m] = latch_row[hub][m];
      // live states move at cycles that the specification does not fix
      live_set(hub, m, ST_NOT_RUN, 0, 0, 0, 0, 0);
    end

    // the sequencer state and the bits the run sets on its way depend on the cycle of the read
    status_state(hub, SEQ_IDLE, 1'b0);
    status_bit(hub, SEQ_STATUS_CHAIN_FAIL, exp_chain_fail[hub] ? UNKNOWN : 0);
    status_bit(hub, SEQ_STATUS_WDOG, exp_may_expire[hub] ? UNKNOWN : 0);
    status_bit(hub, SEQ_STATUS_FALLBACK, exp_fallback[hub] ? UNKNOWN : 0);
    status_set(hub, SEQ_STATUS_READY, 1'b0);
    status_set(hub, SEQ_STATUS_RUNNING, 1'b1);
    if (exp_chain_fail[hub]) set_irq(hub, IRQ_CHAIN, UNKNOWN);
    if (exp_may_expire[hub]) set_irq(hub, IRQ_WATCHDOG, UNKNOWN);
    hw_seq_running[hub] = 1'b1;
  endfunction

  // memory ready after a completed run or reload
  function automatic void mem_run_completed(int unsigned hub);
    for (int m = 0; m < cfg_num_mems[hub]; m++) begin
      live_set(hub, m, exp_state[hub][m], 1'b1, exp_row[hub][m], 1'b1, exp_timeout[hub][m], 1'b1);
      if (exp_record_written[hub]) begin
        reg_record_state[hub][m] = exp_state[hub][m];
        reg_record_row[hub][m] = exp_row[hub][m];
        record_mask[hub][m] = '1;
      end
    end
    set_irq(hub, IRQ_DONE, 1);
    if (exp_unrepairable_irq[hub]) set_irq(hub, IRQ_UNREPAIRABLE, 1);
    if (exp_chain_fail[hub]) set_irq(hub, IRQ_CHAIN, 1);
    irq_unknown[hub][IRQ_WATCHDOG] = 1'b0;
    status_state(hub, SEQ_READY, 1'b1);
    status_set(hub, SEQ_STATUS_RUNNING, 1'b0);
    status_set(hub, SEQ_STATUS_READY, 1'b1);
    status_set(hub, SEQ_STATUS_CHAIN_FAIL, exp_chain_fail[hub]);
    status_set(hub, SEQ_STATUS_WDOG, 1'b0);
    status_set(hub, SEQ_STATUS_FALLBACK, exp_fallback[hub]);
    hw_seq_running[hub] = 1'b0;
  endfunction

  // wake request dropped with memory ready: live states, record and status bits 6 to 8 stay
  function automatic void mem_domain_off(int unsigned hub);
    status_state(hub, SEQ_IDLE, 1'b1);
    status_set(hub, SEQ_STATUS_READY, 1'b0);
    status_set(hub, SEQ_STATUS_RUNNING, 1'b0);
    hw_seq_running[hub] = 1'b0;
  endfunction

  // interrupted runs

  // shift count at which a chain operation of this run ends: 0 reload, 1 clear, 2 repair
  function automatic int unsigned operation_end(int unsigned hub, int unsigned operation);
    int unsigned length = 2 * chain_length(hub);
    if (operation == 0) return length;
    return (exp_reload_op[hub] ? length : 0) + operation * length;
  endfunction

  // 1 if the event at the end of a chain operation came before the cycle, 0 if not, else UNKNOWN
  function automatic int unsigned operation_done(int unsigned hub, int unsigned operation,
                                                 longint unsigned low, longint unsigned high);
    int unsigned mark = operation_end(hub, operation);
    if (shifts_before(hub, low) >= mark) return 1;
    if (shifts_before(hub, high) < mark) return 0;
    return UNKNOWN;
  endfunction

  // live state of one instance if a stop (expiry 0) or the expiry acts at a cycle;
  // known is clear where the cycle falls on a step whose outcome the pins cannot tell
  function automatic void live_at(int unsigned hub, int unsigned m, longint unsigned cycle,
                                  bit expiry, output logic [2:0] state, output logic [15:0] row,
                                  output logic timeout, output bit known);
    int unsigned phase = phase_at(hub, cycle);
    int unsigned shifts = shifts_before(hub, cycle);
    bit from_start = 1'b0;
    known = 1'b1;
    state = ST_NOT_RUN;
    row = '0;
    timeout = 1'b0;

    if (exp_reload_op[hub] && shifts < operation_end(hub, 0)) begin
      // the reload clears the live states as soon as the hub sees the wake
      if (cycle < run_start_cycle[hub] + 2) from_start = 1'b1;
      else if (cycle < run_start_cycle[hub] + 16) known = 1'b0;
    end else if (exp_reload_op[hub] && shifts == operation_end(hub, 0)) begin
      // between the reload check and the copy or the clearing load
      if (exp_reload_ok[hub]) known = 1'b0;
    end else if (exp_reload_ok[hub]) begin
      known = 1'b0;
    end else if (phase == PHASE_WAIT) begin
      // the hub sees the wake or the start bit a few cycles after the testbench
      if (cycle < run_start_cycle[hub] + 2) from_start = 1'b1;
      else if (cycle < run_start_cycle[hub] + 16) known = 1'b0;
    end else if (phase == PHASE_CLEAR) begin
      if (exp_clear_fail[hub] && shifts >= operation_end(hub, 1)) known = 1'b0;
    end else if (phase == PHASE_FIRST) begin
      foreach (seen_fails[hub][m][i]) begin
        if (seen_fails[hub][m][i].cycle >= cycle) break;
        if (state == ST_NOT_RUN) begin
          state = ST_ALLOCATED;
          row = seen_fails[hub][m][i].row;
        end else if (seen_fails[hub][m][i].row != row) begin
          state = ST_UNREPAIRABLE;
          break;
        end
      end
    end else begin
      state = first_state[hub][m];
      row = first_row[hub][m];
      if (phase == PHASE_REPAIR && exp_chain_fail[hub] && shifts >= operation_end(hub, 2))
        known = 1'b0;
      if (phase == PHASE_RERUN && state == ST_ALLOCATED) begin
        longint unsigned rerun_from = phase_start(hub, PHASE_RERUN);
        foreach (seen_fails[hub][m][i]) begin
          if (seen_fails[hub][m][i].cycle >= rerun_from && seen_fails[hub][m][i].cycle < cycle)
            state = ST_UNREPAIRABLE;
        end
      end
    end

    // states of the earlier wake, until the hub has seen the start
    if (from_start) begin
      state = start_state[hub][m];
      row = start_row[hub][m];
      timeout = start_timeout[hub][m];
      if (!start_known[hub][m]) known = 1'b0;
    end

    // unfinished instances
    if (state == ST_NOT_RUN || state == ST_ALLOCATED) begin
      if (expiry) begin
        state = ST_UNREPAIRABLE;
        timeout = 1'b1;
      end else begin
        state = ST_NOT_RUN;
        row = '0;
        timeout = 1'b0;
      end
    end
  endfunction

  // the live states after a stop or expiry that may act anywhere between two cycles
  function automatic void live_between(int unsigned hub, longint unsigned low,
                                       longint unsigned high, bit expiry);
    for (int m = 0; m < cfg_num_mems[hub]; m++) begin
      logic [2:0] state[2];
      logic [15:0] row[2];
      logic timeout[2];
      bit known[2];
      live_at(hub, m, low, expiry, state[0], row[0], timeout[0], known[0]);
      live_at(hub, m, high, expiry, state[1], row[1], timeout[1], known[1]);
      live_set(hub, m, state[1], known[0] && known[1] && state[0] == state[1], row[1],
               known[0] && known[1] && row[0] == row[1], timeout[1],
               known[0] && known[1] && timeout[0] == timeout[1]);
    end
  endfunction

  // status bits 6 and 8 and the chain interrupt from the events before an interruption
  function automatic void events_between(int unsigned hub, longint unsigned low,
                                         longint unsigned high);
    int unsigned fallback = 0;
    int unsigned chain = 0;
    if (exp_fallback[hub]) begin
      if (exp_reload_op[hub]) fallback = operation_done(hub, 0, low, high);
      else if (low >= run_start_cycle[hub] + 16) fallback = 1;
      else if (high >= run_start_cycle[hub] + 2) fallback = UNKNOWN;
    end
    if (exp_chain_fail[hub]) begin
      if (exp_reload_op[hub]) chain = operation_done(hub, 0, low, high);
      else if (exp_clear_fail[hub]) chain = operation_done(hub, 1, low, high);
      else chain = operation_done(hub, 2, low, high);
    end
    status_bit(hub, SEQ_STATUS_FALLBACK, fallback);
    status_bit(hub, SEQ_STATUS_CHAIN_FAIL, chain);
    irq_unknown[hub][IRQ_CHAIN] = 1'b0;
    set_irq(hub, IRQ_CHAIN, chain);
  endfunction

  function automatic longint unsigned cycle_before(longint unsigned cycle, longint unsigned by);
    return (cycle > by) ? cycle - by : 0;
  endfunction

  // a power-off stop: unfinished instances return to NOT_RUN, the record stays
  function automatic void mem_run_stopped(int unsigned hub);
    longint unsigned low = cycle_before(stop_request_cycle[hub], compare_lag(hub));
    longint unsigned high = stop_request_cycle[hub] + ABORT_CYCLES + compare_lag(hub);
    live_between(hub, low, high, 1'b0);
    events_between(hub, low, high);
    irq_unknown[hub][IRQ_WATCHDOG] = 1'b0;
    status_state(hub, SEQ_IDLE, 1'b1);
    status_set(hub, SEQ_STATUS_RUNNING, 1'b0);
    status_set(hub, SEQ_STATUS_READY, 1'b0);
    status_set(hub, SEQ_STATUS_WDOG, 1'b0);
    hw_seq_running[hub] = 1'b0;
  endfunction

  // watchdog expiry: the same stop, unfinished instances UNREPAIRABLE with the timeout flag,
  // memory ready, no record and no done or unrepairable interrupt, since the run did not complete
  function automatic void mem_run_expired(int unsigned hub);
    longint unsigned expiry = run_start_cycle[hub] + (64'd1 << exp_exponent[hub]);
    longint unsigned low = cycle_before(expiry, compare_lag(hub));
    longint unsigned high = expiry + 16 + ABORT_CYCLES + compare_lag(hub);
    live_between(hub, low, high, 1'b1);
    events_between(hub, low, high);
    set_irq(hub, IRQ_WATCHDOG, 1);
    status_state(hub, SEQ_READY, 1'b1);
    status_set(hub, SEQ_STATUS_RUNNING, 1'b0);
    status_set(hub, SEQ_STATUS_READY, 1'b1);
    status_set(hub, SEQ_STATUS_WDOG, 1'b1);
    hw_seq_running[hub] = 1'b0;
  endfunction

endpackage
