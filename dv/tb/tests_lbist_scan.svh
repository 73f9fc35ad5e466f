// compressed scan tests of the chain testbench

localparam int unsigned SCAN_DATA_BANK = 0;
localparam int unsigned SCAN_RING = 64;
localparam int unsigned SCAN_RECORD_TIMEOUT = 200;

// data segment pins per companion

bit scan_on[NUM_HUBS] = '{default: 1'b0};
longint scan_cycle[NUM_HUBS] = '{default: 0};
bit scan_dat_open[NUM_HUBS] = '{default: 1'b0};
bit scan_any_open[NUM_HUBS] = '{default: 1'b0};
longint scan_any_select_cycle[NUM_HUBS] = '{default: -1};
longint scan_update_cycle[NUM_HUBS] = '{default: -1};
int unsigned scan_selects[NUM_HUBS] = '{default: 0};
int unsigned scan_updates[NUM_HUBS] = '{default: 0};
int unsigned scan_recorded[NUM_HUBS] = '{default: 0};
bit scan_pending[NUM_HUBS] = '{default: 1'b0};
longint scan_pending_at[NUM_HUBS];
int unsigned scan_pending_bank[NUM_HUBS];
logic scan_busy_ring[NUM_HUBS][SCAN_RING];
int unsigned scan_cells_checked[NUM_HUBS] = '{default: 0};
int unsigned scan_cell_errors[NUM_HUBS] = '{default: 0};
int unsigned scan_tdo_errors[NUM_HUBS] = '{default: 0};
int unsigned scan_bits_compared[NUM_HUBS] = '{default: 0};
longint scan_window_u[NUM_HUBS] = '{default: -1};
int unsigned scan_window_errors[NUM_HUBS] = '{default: 0};
int unsigned scan_windows_checked[NUM_HUBS] = '{default: 0};

// expected capture data per bank
logic [LBM_MAX_BITS-1:0] scan_expect[NUM_HUBS][2];
logic [LBM_MAX_BITS-1:0] scan_unknown[NUM_HUBS][2];
int unsigned scan_expect_length[NUM_HUBS][2];
bit scan_expect_valid[NUM_HUBS][2] = '{default: '{default: 1'b0}};

// wire starts, commits and power falls
bit scan_record_on[NUM_HUBS] = '{default: 1'b0};
int unsigned scan_starts_seen[NUM_HUBS] = '{default: 0};
longint scan_start_cycles[NUM_HUBS][$];
longint scan_select_cycles[NUM_HUBS][$];
longint scan_update_cycles[NUM_HUBS][$];
logic scan_decision_busy[NUM_HUBS][$];
int scan_select_lag[NUM_HUBS] = '{default: -1};
longint scan_power_fall[NUM_HUBS] = '{default: -1};
longint scan_quiet_after[NUM_HUBS] = '{default: -1};
logic scan_last_wake[NUM_HUBS] = '{default: 1'b0};

// shifts of the open data commit
longint scan_open_capture[NUM_HUBS] = '{default: -1};
longint scan_open_shift_cycles[NUM_HUBS][$];
bit scan_open_shift_bits[NUM_HUBS][$];
int unsigned scan_aborted_shifts[NUM_HUBS] = '{default: 0};
bit scan_open_updated[NUM_HUBS] = '{default: 1'b0};
int unsigned scan_aborted_commits[NUM_HUBS] = '{default: 0};

// commits the hub may refuse
bit scan_keep_open[NUM_HUBS] = '{default: 1'b0};

// fields written
int unsigned scan_warmup[NUM_HUBS];
int unsigned scan_length[NUM_HUBS];
int unsigned scan_pulses[NUM_HUBS];
int unsigned scan_interval[NUM_HUBS];
int unsigned scan_settle[NUM_HUBS];

function automatic int unsigned scan_bits(int unsigned h);
  return scan_warmup[h] + scan_length[h] + LBM_DEPTH;
endfunction

// window end after the update pulse
function automatic int unsigned scan_window_end(int unsigned h);
  return 2 * scan_settle[h] + (scan_pulses[h] - 1) * scan_interval[h] + 4;
endfunction

function automatic logic domain_cell(int unsigned h, int unsigned chain, int unsigned position);
  return (h == 1) ? domain1.get_cell(chain, position) : domain2.get_cell(chain, position);
endfunction

function automatic int unsigned domain_captures(int unsigned h);
  return (h == 1) ? domain1.capture_count : domain2.capture_count;
endfunction

function automatic int unsigned scan_wire_starts(int unsigned h);
  return (h == 1) ? mon_dn0.n_start : mon_dn1.n_start;
endfunction

// chain load and scan-out against the model
function automatic void scan_record(int unsigned h, int unsigned bank);
  lbm_lbist m = lbist_ref[h];
  int unsigned n = dat_shifts[h];
  int unsigned known = 0;
  scan_recorded[h]++;
  scan_expect_valid[h][bank] = 1'b0;
  if (!dat_taken[h]) begin
    fail($sformatf("hub %0d: data commit of %0d bits shifted while the companion's model was busy (update in cycle %0d)",
                   h, n, scan_update_cycle[h]));
    return;
  end
  if (m.loaded == null) begin
    fail($sformatf("hub %0d: the model kept no chain load of the data commit", h));
    return;
  end
  for (int c = 0; c < lbist_chains(h); c++) begin
    for (int q = 0; q < domain_cfg[h].get_length(c); q++) begin
      logic held = domain_cell(h, c, q);
      if (m.loaded.cell_unknown(c, q)) continue;
      known++;
      if (held !== m.loaded.get_cell(c, q)) begin
        if (scan_cell_errors[h] == 0)
          fail($sformatf("hub %0d: chain %0d cell %0d holds %b after the chain shifts, model %b (update in cycle %0d)",
                         h, c, q, held, m.loaded.get_cell(c, q), scan_update_cycle[h]));
        scan_cell_errors[h]++;
      end
    end
  end
  scan_cells_checked[h] += known;
  for (int k = 0; k < n; k++) begin
    if (m.bank_unknown[k]) continue;
    if (dat_tdo_bits[h][k] !== m.bank[k]) begin
      if (scan_tdo_errors[h] == 0)
        fail($sformatf("hub %0d: data segment output %b in shift %0d of %0d, model %b", h,
                       dat_tdo_bits[h][k], k, n, m.bank[k]));
      scan_tdo_errors[h]++;
      break;
    end
  end
  scan_expect[h][bank] = m.bank;
  scan_unknown[h][bank] = m.bank_unknown;
  scan_expect_length[h][bank] = n;
  scan_expect_valid[h][bank] = 1'b1;
endfunction

// window pins
function automatic void scan_window_pins(int unsigned h, longint t);
  longint u = scan_window_u[h];
  longint a = u + 2;
  longint r = u + scan_window_end(h);
  longint first_pulse = a + 1 + scan_settle[h];
  bit pulse = 1'b0;
  bit scan_en;
  bit busy;
  if (t <= u) return;
  for (int k = 0; k < scan_pulses[h]; k++) begin
    if (t == first_pulse + k * scan_interval[h]) pulse = 1'b1;
  end
  scan_en = t == u + 1 || t >= r;
  busy = t <= r;
  if (lbist_test_mode[h] !== 1'b1 || lbist_scan_en[h] !== scan_en ||
      lbist_clk_en[h] !== (t == u + 1 || pulse) || lbist_dat_busy[h] !== busy) begin
    if (scan_window_errors[h] == 0)
      fail($sformatf("hub %0d: %0d cycles after a data update pulse test_mode %b scan_en %b clk_en %b dat_busy %b, expected 1 %b %b %b (window from %0d to %0d)",
                     h, t - u, lbist_test_mode[h], lbist_scan_en[h], lbist_clk_en[h],
                     lbist_dat_busy[h], scan_en, t == u + 1 || pulse, busy, a - u, r - u));
    scan_window_errors[h]++;
  end
  if (t == r + 1) begin
    scan_windows_checked[h]++;
    scan_window_u[h] = -1;
  end
endfunction

// A data commit that ends without an update pulse was cut by a power abort, and the companion
// watcher has given it to the model with the shifts it had. The shifts before the abort cycle
// are counted here by the specification's rule, for the notes and for the chain input check.
function automatic void scan_commit_aborted(int unsigned h);
  int unsigned count = 0;
  scan_aborted_commits[h]++;
  if (scan_power_fall[h] < 0 || abort_cycle[h] < 0) begin
    fail($sformatf("hub %0d: a data commit ended without an update pulse and without a power abort",
                   h));
    return;
  end
  foreach (scan_open_shift_cycles[h][k]) begin
    if (scan_open_shift_cycles[h][k] >= abort_cycle[h]) break;
    count++;
  end
  scan_aborted_shifts[h] = count;
  note($sformatf("hub %0d: data commit stopped by a power abort in cycle %0d, %0d of its %0d shifts before it",
                 h, abort_cycle[h], count, scan_open_shift_cycles[h].size()));
endfunction

// chain inputs after k aborted shifts
function automatic logic [63:0] scan_aborted_inputs(int unsigned h, int unsigned shifts);
  logic [31:0] g = '0;
  for (int k = 0; k < shifts && k < scan_open_shift_bits[h].size(); k++)
    g = lbm_gen_step(g, scan_open_shift_bits[h][k]);
  return lbm_phase_shift(g);
endfunction

function automatic void scan_watch(int unsigned h, logic rst_n);
  logic [MAX_SEGS-1:0] sel = seg_sel_of(h);
  logic wake = domain_wake[h];
  longint t;
  scan_cycle[h]++;
  t = scan_cycle[h];
  scan_busy_ring[h][t%SCAN_RING] = lbist_dat_busy[h];
  if (!scan_on[h]) return;
  if (rst_n !== 1'b1) begin
    scan_dat_open[h] = 1'b0;
    scan_any_open[h] = 1'b0;
    scan_pending[h]  = 1'b0;
    scan_window_u[h] = -1;
    return;
  end

  // wire into the hub
  if (scan_wire_starts(h) != scan_starts_seen[h]) begin
    scan_starts_seen[h] = scan_wire_starts(h);
    if (scan_record_on[h]) scan_start_cycles[h].push_back(t);
  end

  // power fall, then outputs low
  if (scan_last_wake[h] === 1'b1 && wake !== 1'b1) begin
    scan_power_fall[h]  = t;
    scan_quiet_after[h] = -1;
  end
  scan_last_wake[h] = wake;
  if (scan_power_fall[h] >= 0 && scan_quiet_after[h] < 0 && lbist_test_mode[h] === 1'b0 &&
      lbist_scan_en[h] === 1'b0 && lbist_clk_en[h] === 1'b0 && lbist_chain_si(h) === '0)
    scan_quiet_after[h] = t - scan_power_fall[h];

  // selects and data updates
  if (sel !== '0 && !scan_any_open[h]) scan_any_select_cycle[h] = t;
  scan_any_open[h] = sel !== '0;
  if (sel[lbist_dat_seg(h)] === 1'b1) begin
    if (!scan_dat_open[h]) begin
      scan_open_capture[h] = -1;
      scan_open_shift_cycles[h].delete();
      scan_open_shift_bits[h].delete();
      scan_open_updated[h] = 1'b0;
      scan_selects[h]++;
      if (scan_record_on[h]) begin
        scan_select_cycles[h].push_back(t);
        scan_decision_busy[h].push_back((scan_select_lag[h] < 0) ? 1'bx :
                                        scan_busy_at(h, t - scan_select_lag[h]));
      end
    end
    scan_dat_open[h] = 1'b1;
    if (seg_capture[h] === 1'b1) scan_open_capture[h] = t;
    if (seg_shift[h] === 1'b1) begin
      scan_open_shift_cycles[h].push_back(t);
      scan_open_shift_bits[h].push_back(seg_tdi[h] === 1'b1);
    end
    if (seg_update[h] === 1'b1) scan_open_updated[h] = 1'b1;
    if (seg_update[h] === 1'b1) begin
      scan_updates[h]++;
      scan_update_cycle[h] = t;
      if (scan_record_on[h]) scan_update_cycles[h].push_back(t);
      scan_pending[h] = 1'b1;
      scan_pending_at[h] = t + 2;
      scan_pending_bank[h] = commit_bank[h];
      scan_window_u[h] = t;
    end
  end else begin
    if (scan_dat_open[h] && !scan_open_updated[h]) scan_commit_aborted(h);
    scan_dat_open[h] = 1'b0;
  end

  if (scan_window_u[h] >= 0) scan_window_pins(h, t);

  // between the last chain shift and the first pulse
  if (scan_pending[h] && t == scan_pending_at[h]) begin
    scan_pending[h] = 1'b0;
    scan_record(h, scan_pending_bank[h]);
  end
endfunction

always @(negedge clk1) scan_watch(1, rst1_n);
always @(negedge clk2) scan_watch(2, rst2_n);
always @(posedge clk1) if (scan_keep_open[1]) seg_commit_open[1] = 1'b1;
always @(posedge clk2) if (scan_keep_open[2]) seg_commit_open[2] = 1'b1;

// busy pin of a recent cycle
function automatic logic scan_busy_at(int unsigned h, longint t);
  if (t <= scan_cycle[h] - SCAN_RING || t > scan_cycle[h]) return 1'bx;
  return scan_busy_ring[h][t%SCAN_RING];
endfunction

// set up and control

task automatic scan_begin(int unsigned h, int unsigned cells, int unsigned table_seed);
  lbist_begin(h, cells, table_seed);
  scan_on[h] = 1'b1;
  scan_last_wake[h] = domain_wake[h];
  for (int b = 0; b < 2; b++) scan_expect_valid[h][b] = 1'b0;
endtask

// data segment busy for the hub model
function automatic void scan_model_busy(int unsigned h);
  int unsigned state = lbist_ref[h].state;
  model_set_seg_busy(h, lbist_dat_seg(h), !(state == LBM_STATE_SCAN || state == LBM_STATE_WINDOW));
endfunction

task automatic scan_status(int unsigned h, int unsigned state, int unsigned result, string what);
  logic [7:0] status;
  lbist_status(h, status);
  expect_status(h, status, state, result, what);
endtask

// The configuration, load, commit, read-back, pattern, power and lb3 steps are called from
// many tests. Each call hands its arguments to a serving process of its own
// (tests_lbist_serve.svh), so that the open simulator compiles each body once.

// compressed mode fields
bit scan_configure_req = 1'b0;
int unsigned scan_configure_hub;
int unsigned scan_configure_warmup;
int unsigned scan_configure_length;
int unsigned scan_configure_pulses;
int unsigned scan_configure_interval;
int unsigned scan_configure_settle;
logic [31:0] scan_configure_mask_lo;
logic [31:0] scan_configure_mask_hi;
string scan_configure_state;

task automatic scan_configure(int unsigned h, int unsigned warmup, int unsigned length,
                              int unsigned pulses, int unsigned interval, int unsigned settle,
                              logic [31:0] mask_lo = '0, logic [31:0] mask_hi = '0);
  while (scan_configure_req) @(scan_configure_req);
  scan_configure_hub = h;
  scan_configure_warmup = warmup;
  scan_configure_length = length;
  scan_configure_pulses = pulses;
  scan_configure_interval = interval;
  scan_configure_settle = settle;
  scan_configure_mask_lo = mask_lo;
  scan_configure_mask_hi = mask_hi;
  scan_configure_state = process::self().get_randstate();
  scan_configure_req = 1'b1;
  while (scan_configure_req) @(scan_configure_req);
  process::self().set_randstate(scan_configure_state);
endtask

task automatic serve_scan_configure(int unsigned h, int unsigned warmup, int unsigned length,
                                    int unsigned pulses, int unsigned interval, int unsigned settle,
                                    logic [31:0] mask_lo = '0, logic [31:0] mask_hi = '0);
  logic [CTL_BITS-1:0] captured;
  scan_warmup[h] = warmup;
  scan_length[h] = length;
  scan_pulses[h] = pulses;
  scan_interval[h] = interval;
  scan_settle[h] = settle;
  lbist_write(h, LBM_FIELD_WARMUP, warmup, captured);
  lbist_write(h, LBM_FIELD_LENGTH, length, captured);
  lbist_write(h, LBM_FIELD_PULSES, pulses, captured);
  lbist_write(h, LBM_FIELD_INTERVAL, interval, captured);
  lbist_write(h, LBM_FIELD_SETTLE, settle, captured);
  lbist_write(h, LBM_FIELD_MASK_LO, mask_lo, captured);
  if (lbist_chains(h) > 32) lbist_write(h, LBM_FIELD_MASK_HI, mask_hi, captured);
  if (lbist_ref[h].fields.warmup != warmup || lbist_ref[h].fields.length != length ||
      lbist_ref[h].fields.pulses != pulses || lbist_ref[h].fields.interval != interval ||
      lbist_ref[h].fields.settle != settle)
    fail($sformatf("hub %0d: the model did not take the fields W %0d L %0d N %0d I %0d S %0d", h,
                   warmup, length, pulses, interval, settle));
endtask

// warm-up and length only
task automatic scan_configure_short(int unsigned h, int unsigned warmup, int unsigned length);
  logic [CTL_BITS-1:0] captured;
  scan_warmup[h] = warmup;
  scan_length[h] = length;
  scan_pulses[h] = 2;
  scan_interval[h] = 1;
  scan_settle[h] = 1;
  lbist_write(h, LBM_FIELD_WARMUP, warmup, captured);
  lbist_write(h, LBM_FIELD_LENGTH, length, captured);
  if (lbist_ref[h].fields.warmup != warmup || lbist_ref[h].fields.length != length ||
      lbist_ref[h].fields.pulses != 2 || lbist_ref[h].fields.interval != 1 ||
      lbist_ref[h].fields.settle != 1)
    fail($sformatf("hub %0d: the model holds other fields than W %0d L %0d and the reset window",
                   h, warmup, length));
endtask

task automatic scan_start(int unsigned h, string what);
  logic [CTL_BITS-1:0] captured;
  lbist_op(h, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  scan_status(h, LBM_STATE_SCAN, LBM_RESULT_OK, what);
  scan_model_busy(h);
endtask

// tester bits
function automatic logic [LBM_MAX_BITS-1:0] scan_draw(int unsigned n);
  logic [LBM_MAX_BITS-1:0] bits = '0;
  for (int w = 0; w < (n + 31) / 32; w++) bits[w*32+:32] = $urandom;
  return bits;
endfunction

bit scan_load_req = 1'b0;
int unsigned scan_load_hub;
int unsigned scan_load_bank;
logic [LBM_MAX_BITS-1:0] scan_load_bits;
int unsigned scan_load_length;
string scan_load_what;
string scan_load_state;

task automatic scan_load(int unsigned h, int unsigned bank, logic [LBM_MAX_BITS-1:0] bits,
                         int unsigned n, string what);
  while (scan_load_req) @(scan_load_req);
  scan_load_hub = h;
  scan_load_bank = bank;
  scan_load_bits = bits;
  scan_load_length = n;
  scan_load_what = what;
  scan_load_state = process::self().get_randstate();
  scan_load_req = 1'b1;
  while (scan_load_req) @(scan_load_req);
  process::self().set_randstate(scan_load_state);
endtask

task automatic serve_scan_load(int unsigned h, int unsigned bank, logic [LBM_MAX_BITS-1:0] bits,
                               int unsigned n, string what);
  for (int c = 0; c <= (n - 1) / 256; c++) begin
    word_t data[$];
    word_t cmd[$];
    data = {};
    for (int w = 0; w < WORDS_PER_CHUNK; w++) data.push_back(bits[c*256+w*32+:32]);
    load_cmd(cmd, h, bank, c, data, $urandom_range(255));
    sh_send($sformatf("%s load bank %0d chunk %0d", what, bank, c), cmd);
  end
endtask

bit scan_commit_req = 1'b0;
int unsigned scan_commit_hub;
int unsigned scan_commit_bank;
int unsigned scan_commit_length;
string scan_commit_what;
bit scan_commit_capture;
string scan_commit_state;

task automatic scan_commit(int unsigned h, int unsigned bank, int unsigned n, string what,
                           bit capture = 1'b1);
  while (scan_commit_req) @(scan_commit_req);
  scan_commit_hub = h;
  scan_commit_bank = bank;
  scan_commit_length = n;
  scan_commit_what = what;
  scan_commit_capture = capture;
  scan_commit_state = process::self().get_randstate();
  scan_commit_req = 1'b1;
  while (scan_commit_req) @(scan_commit_req);
  process::self().set_randstate(scan_commit_state);
endtask

task automatic serve_scan_commit(int unsigned h, int unsigned bank, int unsigned n, string what,
                                 bit capture = 1'b1);
  scan_model_busy(h);
  commit_now(h, lbist_dat_seg(h), bank, capture, n, what);
endtask

task automatic scan_wait_record(int unsigned h, int unsigned count, string what);
  int unsigned waited = 0;
  while (scan_recorded[h] < count && waited < SCAN_RECORD_TIMEOUT) begin
    hub_edge(h);
    waited++;
  end
  if (scan_recorded[h] < count)
    fail($sformatf("%s: hub %0d data commit not seen at the pins", what, h));
endtask

// read-back against both models
bit scan_read_back_req = 1'b0;
int unsigned scan_read_back_hub;
int unsigned scan_read_back_bank;
string scan_read_back_what;
int unsigned scan_read_back_known;
string scan_read_back_state;

task automatic scan_read_back(int unsigned h, int unsigned bank, string what,
                              output int unsigned known);
  while (scan_read_back_req) @(scan_read_back_req);
  scan_read_back_hub = h;
  scan_read_back_bank = bank;
  scan_read_back_what = what;
  scan_read_back_state = process::self().get_randstate();
  scan_read_back_req = 1'b1;
  while (scan_read_back_req) @(scan_read_back_req);
  process::self().set_randstate(scan_read_back_state);
  known = scan_read_back_known;
endtask

task automatic serve_scan_read_back(int unsigned h, int unsigned bank, string what,
                                    output int unsigned known);
  int unsigned n = scan_expect_length[h][bank];
  word_t expect_rsp[$][$];
  int unsigned mismatches = 0;
  known = 0;
  sh_drain(what);
  if (!scan_expect_valid[h][bank]) begin
    fail($sformatf("%s: hub %0d bank %0d has no expected responses", what, h, bank));
    return;
  end
  for (int c = 0; c <= (n - 1) / 256; c++) begin
    word_t cmd[$];
    word_t rsp[$];
    int unsigned hub;
    sread_cmd(cmd, h, bank, c, $urandom_range(255));
    predict(cmd, 1'b1, hub, rsp);
    expect_rsp.push_back(rsp);
    send(cmd);
  end
  foreach (expect_rsp[c]) begin
    word_t got[$];
    int unsigned status;
    bit got_any;
    string reason;
    pop_rsp(got, status, got_any, SHIFT_RSP_TIMEOUT);
    if (!got_any || status != ST_GOOD) begin
      fail($sformatf("%s: no good answer to the read of hub %0d bank %0d chunk %0d", what, h,
                     bank, c));
      return;
    end
    if (!rsp_matches(expect_rsp[c], got, '1, reason)) begin
      fail($sformatf("%s: read of hub %0d bank %0d chunk %0d got %s, hub model %s (%s)", what, h,
                     bank, c, show(got), show(expect_rsp[c]), reason));
      return;
    end
    for (int k = c * 256; k < n && k < (c + 1) * 256; k++) begin
      logic bit_read = got[1+(k%256)/32][k%32];
      if (scan_unknown[h][bank][k]) continue;
      known++;
      scan_bits_compared[h]++;
      if (bit_read !== scan_expect[h][bank][k]) begin
        if (mismatches == 0)
          fail($sformatf("%s: hub %0d response bit %0d of %0d read %b, model %b", what, h, k, n,
                         bit_read, scan_expect[h][bank][k]));
        mismatches++;
      end
    end
  end
endtask

// one pattern
bit scan_pattern_req = 1'b0;
int unsigned scan_pattern_hub;
int unsigned scan_pattern_bank;
int unsigned scan_pattern_length;
string scan_pattern_what;
int unsigned scan_pattern_known;
string scan_pattern_state;

task automatic scan_pattern(int unsigned h, int unsigned bank, int unsigned n, string what,
                            output int unsigned known);
  while (scan_pattern_req) @(scan_pattern_req);
  scan_pattern_hub = h;
  scan_pattern_bank = bank;
  scan_pattern_length = n;
  scan_pattern_what = what;
  scan_pattern_state = process::self().get_randstate();
  scan_pattern_req = 1'b1;
  while (scan_pattern_req) @(scan_pattern_req);
  process::self().set_randstate(scan_pattern_state);
  known = scan_pattern_known;
endtask

task automatic serve_scan_pattern(int unsigned h, int unsigned bank, int unsigned n, string what,
                                  output int unsigned known);
  int unsigned recorded_before = scan_recorded[h];
  scan_load(h, bank, scan_draw(n), n, what);
  scan_commit(h, bank, n, what);
  sh_drain(what);
  wait_commit(h, what);
  scan_wait_record(h, recorded_before + 1, what);
  scan_read_back(h, bank, what, known);
endtask

// patterns on several companions
bit scan_together_req = 1'b0;
int unsigned scan_together_hubs[$];
int unsigned scan_together_count;
string scan_together_what;
int scan_together_no_capture;
string scan_together_state;

task automatic scan_patterns_together(int unsigned hubs[$], int unsigned count, string what,
                                      int no_capture = -1);
  while (scan_together_req) @(scan_together_req);
  scan_together_hubs = hubs;
  scan_together_count = count;
  scan_together_what = what;
  scan_together_no_capture = no_capture;
  scan_together_state = process::self().get_randstate();
  scan_together_req = 1'b1;
  while (scan_together_req) @(scan_together_req);
  process::self().set_randstate(scan_together_state);
endtask

task automatic serve_scan_patterns_together(int unsigned hubs[$], int unsigned count, string what,
                                            int no_capture = -1);
  int unsigned recorded_before[NUM_HUBS];
  int unsigned known[NUM_HUBS];
  for (int p = 0; p <= count && !failed; p++) begin
    string label = (p == count) ? $sformatf("%s unload", what) : $sformatf("%s pattern %0d", what, p);
    foreach (hubs[i]) begin
      int unsigned h = hubs[i];
      recorded_before[h] = scan_recorded[h];
      scan_load(h, SCAN_DATA_BANK, scan_draw(scan_bits(h)), scan_bits(h), label);
    end
    foreach (hubs[i]) scan_commit(hubs[i], SCAN_DATA_BANK, scan_bits(hubs[i]), label, p != no_capture);
    sh_drain(label);
    foreach (hubs[i]) begin
      wait_commit(hubs[i], label);
      scan_wait_record(hubs[i], recorded_before[hubs[i]] + 1, label);
    end
    foreach (hubs[i]) begin
      int unsigned h = hubs[i];
      scan_read_back(h, SCAN_DATA_BANK, label, known[h]);
      // known responses from the second pattern on
      if (p > 0 && known[h] == 0)
        fail($sformatf("%s: hub %0d, the model predicts no response bit", label, h));
    end
  end
endtask

// STATUS count and length error
task automatic scan_check_count(int unsigned h, int unsigned count, bit flag, string what);
  logic [31:0] value;
  logic [7:0] status;
  lbist_read(h, LBM_FIELD_STATUS, value, status);
  if (value[28:16] != count || value[7] != flag || status[7] != flag)
    fail($sformatf("%s: hub %0d STATUS %08h (status byte %02h), expected count %0d and length error %b",
                   what, h, value, status, count, flag));
endtask

task automatic scan_summary(int unsigned h, string what);
  note($sformatf("%s: hub %0d companion, %0d data updates, %0d windows on the pins, %0d cells and %0d response bits checked",
                 what, h, scan_updates[h], scan_windows_checked[h], scan_cells_checked[h],
                 scan_bits_compared[h]));
endtask

// windows against commits
task automatic scan_check_windows(int unsigned h, int unsigned commits, int unsigned updates_before,
                                  int unsigned captures_before, string what);
  logic [31:0] value;
  logic [7:0] status;
  int unsigned captures = domain_captures(h) - captures_before;
  if (scan_updates[h] - updates_before != commits)
    fail($sformatf("%s: hub %0d data segment updated %0d times for %0d commits", what, h,
                   scan_updates[h] - updates_before, commits));
  if (captures != commits * scan_pulses[h])
    fail($sformatf("%s: hub %0d domain took %0d capture edges for %0d windows of %0d pulses", what,
                   h, captures, commits, scan_pulses[h]));
  lbist_read(h, LBM_FIELD_PATTERN_COUNT, value, status);
  if (value != commits)
    fail($sformatf("%s: hub %0d PATTERN_COUNT %0d after %0d commits", what, h, value, commits));
endtask

// tests

// random patterns on both companions
task automatic test_scan_random();
  localparam int unsigned PATTERNS = 6;
  int unsigned hubs[$] = '{1, 2};
  int unsigned updates_before[NUM_HUBS];
  int unsigned captures_before[NUM_HUBS];
  mem_setup();
  scan_begin(1, CHAIN_MAX_CELLS, 11);
  scan_begin(2, 50, 12);
  // faults and masked chains
  domain_cfg[1].set_fault(7, 3, sbr_domain_pkg::FAULT_SA1);
  domain_configure(1);
  domain_cfg[2].set_fault(35, 2, sbr_domain_pkg::FAULT_X);
  domain_configure(2);
  fork
    domain_boot(1);
    domain_boot(2);
  join
  scan_configure(1, $urandom_range(40), CHAIN_MAX_CELLS, $urandom_range(1, 4),
                 1 << $urandom_range(3), $urandom_range(7), 32'h0002_0020);
  scan_configure(2, $urandom_range(40), 50, $urandom_range(1, 4), 1 << $urandom_range(3),
                 $urandom_range(7), 32'h0, 32'h8);
  foreach (hubs[i]) begin
    int unsigned h = hubs[i];
    note($sformatf("scan random: hub %0d W %0d L %0d N %0d I %0d S %0d", h, scan_warmup[h],
                   scan_length[h], scan_pulses[h], scan_interval[h], scan_settle[h]));
    scan_start(h, "scan random start");
    updates_before[h]  = scan_updates[h];
    captures_before[h] = domain_captures(h);
  end
  scan_patterns_together(hubs, PATTERNS, "scan random", 3);
  foreach (hubs[i]) begin
    int unsigned h = hubs[i];
    scan_check_windows(h, PATTERNS + 1, updates_before[h], captures_before[h], "scan random");
    scan_check_count(h, scan_bits(h), 1'b0, "scan random");
    scan_summary(h, "scan random");
  end
  lbist_wrap_up("scan random");
endtask

// LB5: the largest legal length
task automatic test_scan_max_length();
  localparam int unsigned HUB = 1;
  int unsigned hubs[$] = '{HUB};
  logic [CTL_BITS-1:0] captured;
  mem_setup();
  scan_begin(HUB, CHAIN_MAX_CELLS, 21);
  domain_boot(HUB);
  scan_configure(HUB, 0, MAX_SHIFT_BITS, 2, 1, 1);
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  scan_status(HUB, LBM_STATE_IDLE, LBM_RESULT_LENGTH, "start with L 4096");
  scan_configure(HUB, 1, MAX_SHIFT_BITS - LBM_DEPTH, 2, 1, 1);
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  scan_status(HUB, LBM_STATE_IDLE, LBM_RESULT_LENGTH, "start with W + L + D 4097");
  scan_configure(HUB, 0, MAX_SHIFT_BITS - LBM_DEPTH, 2, 1, 1);
  if (scan_bits(HUB) != MAX_SHIFT_BITS) fail("max length: pattern is not 4,096 bits");
  scan_start(HUB, "start with W + L + D 4096");
  scan_patterns_together(hubs, 2, "max length");
  scan_check_count(HUB, MAX_SHIFT_BITS, 1'b0, "max length");
  scan_summary(HUB, "max length");
  lbist_wrap_up("scan max length");
endtask

// LB5: commits of the wrong length
task automatic test_scan_short_commit();
  localparam int unsigned HUB = 2;
  int unsigned n;
  int unsigned known;
  logic [CTL_BITS-1:0] captured;
  mem_setup();
  scan_begin(HUB, 30, 31);
  domain_boot(HUB);
  scan_configure(HUB, 9, 30, 2, 2, 1);
  scan_start(HUB, "short commit start");
  n = scan_bits(HUB);
  scan_pattern(HUB, SCAN_DATA_BANK, n, "short commit pattern 0", known);
  scan_check_count(HUB, n, 1'b0, "whole commit");
  scan_pattern(HUB, SCAN_DATA_BANK, n - 1, "commit one bit short", known);
  scan_check_count(HUB, n - 1, 1'b1, "commit one bit short");
  scan_pattern(HUB, SCAN_DATA_BANK, n, "whole commit after a short one", known);
  scan_check_count(HUB, n, 1'b1, "whole commit after a short one");
  scan_pattern(HUB, SCAN_DATA_BANK, n + 1, "commit one bit long", known);
  scan_check_count(HUB, n + 1, 1'b1, "commit one bit long");
  lbist_op(HUB, LBM_OP_EXIT, LBM_FIELD_STATUS, captured);
  scan_check_count(HUB, n + 1, 1'b0, "after EXIT");
  // the domain stays in reset until its next wake
  domain_sleep(HUB);
  domain_boot(HUB);
  scan_start(HUB, "short commit start again");
  scan_check_count(HUB, 0, 1'b0, "after START_SCAN");
  scan_pattern(HUB, SCAN_DATA_BANK, n, "short commit after the start", known);
  scan_pattern(HUB, SCAN_DATA_BANK, n, "short commit unload", known);
  if (known == 0) fail("short commit: the model predicts no response bit");
  scan_check_count(HUB, n, 1'b0, "whole commits after the start");
  scan_summary(HUB, "short commit");
  lbist_wrap_up("scan short commit");
endtask

// data commits outside compressed mode
task automatic test_scan_busy_outside();
  localparam int unsigned HUB = 1;
  int unsigned n;
  int unsigned known;
  int unsigned recorded_before;
  word_t cmd[$];
  logic [CTL_BITS-1:0] captured;
  mem_setup();
  scan_begin(HUB, 40, 41);
  domain_boot(HUB);
  scan_configure(HUB, 20, 40, 2, 1, 1);
  n = scan_bits(HUB);

  // idle, the same number twice
  scan_load(HUB, SCAN_DATA_BANK, scan_draw(n), n, "busy idle");
  scan_model_busy(HUB);
  commit_cmd(cmd, HUB, lbist_dat_seg(HUB), SCAN_DATA_BANK, 1'b1, n, model_seq_expected(HUB));
  sh_send("data commit in IDLE", cmd);
  sh_send("data commit in IDLE again", cmd);
  sh_drain("busy idle");
  check_seq_state(HUB, "after data commits in IDLE");
  if (scan_selects[HUB] != 0) fail("busy idle: a refused data commit reached the segment");

  // taken in compressed mode
  scan_start(HUB, "busy start");
  recorded_before = scan_recorded[HUB];
  scan_commit(HUB, SCAN_DATA_BANK, n, "data commit after START_SCAN");
  sh_drain("busy retry");
  wait_commit(HUB, "busy retry");
  scan_wait_record(HUB, recorded_before + 1, "busy retry");
  scan_read_back(HUB, SCAN_DATA_BANK, "busy retry", known);
  scan_pattern(HUB, SCAN_DATA_BANK, n, "busy pattern", known);

  // ops refused in SCAN
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  scan_status(HUB, LBM_STATE_SCAN, LBM_RESULT_BUSY, "START_SCAN in SCAN");
  lbist_op(HUB, LBM_OP_START_BIST, LBM_FIELD_STATUS, captured);
  scan_status(HUB, LBM_STATE_SCAN, LBM_RESULT_BUSY, "START_BIST in SCAN");
  lbist_write(HUB, LBM_FIELD_WARMUP, 3, captured);
  scan_status(HUB, LBM_STATE_SCAN, LBM_RESULT_BUSY, "WRITE in SCAN");
  scan_pattern(HUB, SCAN_DATA_BANK, n, "busy pattern after refused ops", known);

  // stopped, then idle
  lbist_op(HUB, LBM_OP_STOP, LBM_FIELD_STATUS, captured);
  scan_status(HUB, LBM_STATE_STOPPED, LBM_RESULT_OK, "busy stop");
  scan_load(HUB, SCAN_DATA_BANK, scan_draw(n), n, "busy stopped");
  scan_commit(HUB, SCAN_DATA_BANK, n, "data commit in STOPPED");
  lbist_op(HUB, LBM_OP_EXIT, LBM_FIELD_STATUS, captured);
  scan_status(HUB, LBM_STATE_IDLE, LBM_RESULT_OK, "busy exit");
  scan_commit(HUB, SCAN_DATA_BANK, n, "data commit after EXIT");
  sh_drain("busy stopped");
  check_seq_state(HUB, "after refused data commits");
  scan_summary(HUB, "busy outside");
  lbist_wrap_up("scan busy outside");
endtask

// read-back under noise
task automatic scan_noise_read(int unsigned h, int unsigned bank, string what);
  int unsigned n = scan_expect_length[h][bank];
  if (!scan_expect_valid[h][bank]) begin
    fail($sformatf("%s: hub %0d bank %0d has no expected responses", what, h, bank));
    return;
  end
  for (int c = 0; c <= (n - 1) / 256; c++) begin
    word_t cmd[$];
    word_t rsp[$];
    int unsigned hub;
    sread_cmd(cmd, h, bank, c, 8'h80 + c);
    predict(cmd, 1'b0, hub, rsp);
    for (int k = c * 256; k < n && k < (c + 1) * 256; k++) begin
      if (!scan_unknown[h][bank][k]) scan_bits_compared[h]++;
      if (!scan_unknown[h][bank][k] && rsp[1+(k%256)/32][k%32] !== scan_expect[h][bank][k]) begin
        fail($sformatf("%s: hub %0d response bit %0d taken by the hub as %b, model %b", what, h,
                       k, rsp[1+(k%256)/32][k%32], scan_expect[h][bank][k]));
        break;
      end
    end
    noise_until(h, cmd, $sformatf("%s read chunk %0d", what, c));
  end
endtask

// patterns with bit flips on every wire
task automatic test_scan_noise(int unsigned seed);
  localparam int unsigned PATTERNS = 4;
  int unsigned hubs[$] = '{1, 2};
  int unsigned updates_before[NUM_HUBS];
  int unsigned captures_before[NUM_HUBS];
  word_t cmd[$];
  void'($urandom(seed));
  mem_setup();
  scan_begin(1, 40, seed * 3);
  scan_begin(2, 40, seed * 3 + 1);
  fork
    domain_boot(1);
    domain_boot(2);
  join
  scan_configure(1, 255, 300, 2, 1, 1);
  scan_configure(2, 7, 520, 3, 2, 0);
  foreach (hubs[i]) begin
    scan_start(hubs[i], "scan noise start");
    updates_before[hubs[i]]  = scan_updates[hubs[i]];
    captures_before[hubs[i]] = domain_captures(hubs[i]);
  end
  sh_drain("scan noise setup");

  for (int h = 0; h < NUM_HUBS; h++) model_counters_unknown(h);
  wire_0t.set_seed(seed * 7 + 1);
  wire_01.set_seed(seed * 11 + 2);
  wire_10.set_seed(seed * 13 + 3);
  wire_12.set_seed(seed * 17 + 4);
  wire_21.set_seed(seed * 19 + 5);
  tester.set_noise(1.0e-4);
  set_all_flips(1.0e-4);
  for (int p = 0; p <= PATTERNS && !failed; p++) begin
    foreach (hubs[i]) begin
      int unsigned h = hubs[i];
      int unsigned n = scan_bits(h);
      int unsigned recorded_before = scan_recorded[h];
      string label = $sformatf("scan noise hub %0d pattern %0d", h, p);
      noise_load_bank(h, SCAN_DATA_BANK, (n - 1) / 256 + 1, label);
      scan_model_busy(h);
      commit_cmd(cmd, h, lbist_dat_seg(h), SCAN_DATA_BANK, 1'b1, n, model_seq_expected(h));
      noise_commit_until(h, cmd, {label, " commit"});
      scan_wait_record(h, recorded_before + 1, label);
      scan_noise_read(h, SCAN_DATA_BANK, label);
    end
  end
  tester.set_noise(0.0);
  set_all_flips(0.0);

  // credits at rest
  ref_cycles(4096);
  for (int k = 0; k < 16; k++) expect_ping(LAST_HUB);
  ref_cycles(4096);
  for (int h = 0; h < NUM_HUBS; h++) begin
    apb_check_read(h, REG_LINK_STATUS, "LINK_STATUS after 16 clean packets");
  end
  if (tester.credits != 4) fail($sformatf("scan noise: tester holds %0d credits at rest", tester.credits));
  note($sformatf("scan noise: tester counted %0d framing, %0d crc, %0d stomped, %0d resyncs",
                 tester.n_frame_errors, tester.n_crc_errors, tester.n_stomped,
                 tester.n_resyncs));
  note($sformatf("scan noise: wire flips %0d %0d %0d %0d %0d", wire_0t.flips, wire_01.flips,
                 wire_10.flips, wire_12.flips, wire_21.flips));
  foreach (hubs[i]) begin
    int unsigned h = hubs[i];
    scan_check_windows(h, PATTERNS + 1, updates_before[h], captures_before[h], "scan noise");
    scan_check_count(h, scan_bits(h), 1'b0, "scan noise");
    scan_summary(h, "scan noise");
  end
  lbist_wrap_up("scan noise");
endtask

// outputs low after a power fall
task automatic scan_check_quiet(int unsigned h, string what);
  if (scan_quiet_after[h] < 0)
    fail($sformatf("%s: hub %0d companion outputs not low after the power input fell", what, h));
  else if (scan_quiet_after[h] > ABORT_CYCLES_BOUND)
    fail($sformatf("%s: hub %0d companion outputs low %0d cycles after the power input fell, bound %0d",
                   what, h, scan_quiet_after[h], ABORT_CYCLES_BOUND));
  else
    note($sformatf("%s: hub %0d test mode, scan enable and clock enable low %0d cycles after the power input fell",
                   what, h, scan_quiet_after[h]));
endtask

// power off with a data commit in flight
bit scan_power_req = 1'b0;
int unsigned scan_power_hub;
bit scan_power_by_wake;
bit scan_power_zero_bits;
string scan_power_state;

task automatic scan_power_case(int unsigned h, bit by_wake, bit zero_bits);
  while (scan_power_req) @(scan_power_req);
  scan_power_hub = h;
  scan_power_by_wake = by_wake;
  scan_power_zero_bits = zero_bits;
  scan_power_state = process::self().get_randstate();
  scan_power_req = 1'b1;
  while (scan_power_req) @(scan_power_req);
  process::self().set_randstate(scan_power_state);
endtask

task automatic serve_scan_power_case(int unsigned h, bit by_wake, bit zero_bits);
  string what = by_wake ? "wake request off" : "power good off";
  int unsigned n;
  int unsigned known;
  int unsigned hubs[$] = '{h};
  int unsigned checked;
  logic [CTL_BITS-1:0] captured;
  scan_begin(h, 40, 70 + h);
  domain_boot(h);
  scan_configure(h, 16, 3000, 2, 1, 1);
  scan_start(h, {what, " start"});
  n = scan_bits(h);
  scan_pattern(h, SCAN_DATA_BANK, n, {what, " pattern 0"}, known);

  lbist_op(h, LBM_OP_NOP, LBM_FIELD_LENGTH, captured);

  // The commit in flight, its answer collected after the stop. With zero tester bits G stays 0
  // whatever number of its shifts the companion takes before the abort.
  scan_load(h, SCAN_DATA_BANK, zero_bits ? '0 : scan_draw(n), n, {what, " pattern 1"});
  sh_drain(what);
  scan_commit(h, SCAN_DATA_BANK, n, {what, " pattern 1"});
  scan_quiet_after[h] = -1;
  checked = aborts_checked[h];
  if (by_wake) begin
    wait_shifting(h, 300);
    if (!seg_active[h]) fail($sformatf("%s: hub %0d commit not shifting", what, h));
    seg_stop_pending[h] = 1'b1;
    if (h == 1) power1.set_wake(1'b0);
    else power2.set_wake(1'b0);
    seg_stop_cycle[h] = seg_hub_cycle[h];
    wait_commit(h, what, 2000);
    note($sformatf("%s: segment interface quiet %0d hub cycles after the wake request fell", what,
                   seg_stop_latency[h]));
  end else begin
    power_stop(h, 300, what);
  end
  sh_drain(what);
  ref_cycles(4 * ABORT_CYCLES_BOUND);
  model_step(STEP_OFF, h);
  check_mem_errors(h);
  scan_check_quiet(h, what);
  if (aborts_checked[h] != checked + 1)
    fail($sformatf("%s: hub %0d no abort of test mode in cycle %0d", what, h, abort_cycle[h]));
  if (scan_updates[h] != 1) fail($sformatf("%s: hub %0d data segment updated by the aborted commit", what, h));

  // asleep with power good
  if (!by_wake) begin
    if (h == 1) power1.set_wake(1'b0);
    else power2.set_wake(1'b0);
    ref_cycles(16);
    drive_power(h, 1'b1);
    ref_cycles(200);
  end
  read_chunk(h, SCAN_DATA_BANK, 0, {what, " aborted bank"});
  sh_drain(what);

  // the shift count of the cut commit, the shifts before the abort cycle
  lbist_op(h, LBM_OP_NOP, LBM_FIELD_STATUS, captured);
  lbist_op(h, LBM_OP_NOP, LBM_FIELD_STATUS, captured);
  if (captured[28:16] !== 13'(scan_aborted_shifts[h]))
    fail($sformatf("%s: hub %0d STATUS shift count %0d after the abort, %0d shifts came before the abort cycle",
                   what, h, captured[28:16], scan_aborted_shifts[h]));
  lbist_op(h, LBM_OP_START_SCAN, LBM_FIELD_LENGTH, captured);
  expect_status(h, captured[CTL_BITS-1:32], LBM_STATE_ABORTED, LBM_RESULT_OK, {what, " aborted"});
  lbist_op(h, LBM_OP_NOP, LBM_FIELD_LENGTH, captured);
  expect_status(h, captured[CTL_BITS-1:32], LBM_STATE_ABORTED, LBM_RESULT_NO_POWER,
                {what, " start while asleep"});
  scan_load(h, SCAN_DATA_BANK, scan_draw(n), n, {what, " outside the mode"});
  scan_commit(h, SCAN_DATA_BANK, n, {what, " data commit while aborted"});
  sh_drain(what);

  // again after the next wake
  domain_boot(h);
  lbist_op(h, LBM_OP_NOP, LBM_FIELD_LENGTH, captured);
  expect_status(h, captured[CTL_BITS-1:32], LBM_STATE_ABORTED, LBM_RESULT_NO_POWER,
                {what, " awake again"});
  scan_start(h, {what, " start again"});
  if (!zero_bits) scan_check_aborted_inputs(h, what);
  scan_patterns_together(hubs, 2, {what, " again"});
  scan_summary(h, what);
endtask

// G after the abort, kept by START_SCAN: the model's G must be G after the shifts before the
// abort cycle, and the chain inputs in SCAN show it
task automatic scan_check_aborted_inputs(int unsigned h, string what);
  logic [63:0] width_mask = (64'(1) << lbist_chains(h)) - 1;
  logic [63:0] expected = lbm_phase_shift(lbist_ref[h].generator) & width_mask;
  logic [63:0] si;
  int unsigned n = scan_aborted_shifts[h];
  if (expected !== (scan_aborted_inputs(h, n) & width_mask))
    fail($sformatf("%s: hub %0d the model's G after the abort differs from G after the %0d shifts before the abort cycle",
                   what, h, n));
  hub_edge(h);
  si = lbist_chain_si(h) & width_mask;
  if (si === expected) return;
  for (int k = 0; k <= n + 4; k++) begin
    if (si === (scan_aborted_inputs(h, k) & width_mask)) begin
      fail($sformatf("%s: hub %0d chain inputs in SCAN show G after %0d shifts of the aborted commit; %0d shifts came before the abort cycle",
                     what, h, k, n));
      return;
    end
  end
  fail($sformatf("%s: hub %0d chain inputs in SCAN %h match no number of shifts of the aborted commit",
                 what, h, si));
endtask

task automatic test_scan_power_off();
  mem_setup();
  scan_power_case(1, 1'b0, 1'b1);
  if (!failed) scan_power_case(2, 1'b1, 1'b1);
  lbist_wrap_up("scan power off");
endtask

// G after a power abort in mid-commit
task automatic test_scan_abort_generator();
  mem_setup();
  scan_power_case(1, 1'b0, 1'b0);
  scan_power_case(2, 1'b1, 1'b0);
  lbist_wrap_up("scan abort generator");
endtask

// patterns during the march boot of hub 1
task automatic test_scan_boot();
  localparam int unsigned HUB = 1;
  int unsigned hubs[$] = '{HUB};
  longint unsigned scan_done_cycle = 0;
  longint unsigned ready_cycle = 0;
  mem_setup();
  mem_add_stuck(HUB, 1, 33, 2, 5, 1'b1);
  mem_add_transition(HUB, 4, 300, 1, 7, 1'b1);
  mem_add_coupling(HUB, 6, 1'b1, 90, 1, 3, 1'b1, 90, 1, 11, 1'b0);
  mem_add_stuck(HUB, 7, 500, 0, 30, 1'b0);
  scan_begin(HUB, 48, 81);
  fork
    begin
      mem_boot(HUB, "boot under compressed scan");
      ready_cycle = ref_cycle;
    end
    begin
      while (wake_req[HUB] !== 1'b1) @(posedge clk1);
      ref_cycles(64);
      scan_configure_short(HUB, 12, 48);
      scan_start(HUB, "boot start");
      scan_patterns_together(hubs, 4, "during the boot");
      scan_done_cycle = ref_cycle;
      if (mem_ready[HUB] !== 1'b0)
        fail("boot: memory ready before the compressed patterns ended");
    end
  join
  for (int m = 0; m < HUB1_MEMS; m++) begin
    case (m)
      1: expect_plan(HUB, m, ST_REPAIRED, 33);
      4: expect_plan(HUB, m, ST_REPAIRED, 300);
      6: expect_plan(HUB, m, ST_REPAIRED, 90);
      7: expect_plan(HUB, m, ST_REPAIRED, 500);
      default: expect_plan(HUB, m, ST_PASS);
    endcase
  end
  note($sformatf("boot: compressed patterns done at cycle %0d, memory ready at cycle %0d",
                 scan_done_cycle, ready_cycle));
  check_mem_errors(HUB);
  scan_summary(HUB, "boot");
  lbist_wrap_up("scan boot");
endtask

// patterns streamed through both banks
task automatic scan_stream(int unsigned h, int unsigned count, string what);
  int unsigned n = scan_bits(h);
  int unsigned recorded_before;
  for (int p = 0; p <= count && !failed; p++) begin
    int unsigned bank = p % 2;
    string label = $sformatf("%s pattern %0d", what, p);
    if (p < count) scan_load(h, bank, scan_draw(n), n, label);
    if (p > 0) begin
      wait_commit(h, label);
      scan_wait_record(h, recorded_before + 1, label);
    end
    recorded_before = scan_recorded[h];
    if (p < count) scan_commit(h, bank, n, label);
    if (p > 0) begin
      for (int c = 0; c <= (n - 1) / 256; c++) read_chunk(h, 1 - bank, c, label);
    end
  end
  sh_drain(what);
endtask

// cycles per pattern
task automatic test_scan_cost();
  localparam int unsigned MEASURED = 4;
  localparam int unsigned STREAMED = 8;
  mem_setup();
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS && !failed; h++) begin
    int unsigned known;
    real total = 0.0;
    real least = 1.0e9;
    real most = 0.0;
    real streamed;
    scan_begin(h, CHAIN_MAX_CELLS, 90 + h);
    domain_boot(h);
    scan_configure(h, 32, 256, 2, 1, 1);
    scan_start(h, "cost start");
    scan_pattern(h, SCAN_DATA_BANK, scan_bits(h), "cost first pattern", known);

    // one at a time
    for (int p = 0; p < MEASURED && !failed; p++) begin
      real cycles;
      ref_cycles(1024);
      mon_cmd.arm();
      mon_rsp.arm();
      scan_pattern(h, SCAN_DATA_BANK, scan_bits(h), $sformatf("cost pattern %0d", p), known);
      if (known == 0) fail("cost: the model predicts no response bit");
      ref_cycles(64);
      if (mon_cmd.first_start_ns < 0.0 || mon_rsp.last_end_ns < 0.0) begin
        fail("cost: START or END not seen on the wires");
        break;
      end
      cycles = (mon_rsp.last_end_ns - mon_cmd.first_start_ns) / TESTER_PERIOD_NS;
      total += cycles;
      if (cycles < least) least = cycles;
      if (cycles > most) most = cycles;
    end

    // streamed
    ref_cycles(1024);
    mon_cmd.arm();
    mon_rsp.arm();
    scan_stream(h, STREAMED, "cost streamed");
    ref_cycles(64);
    streamed = (mon_rsp.last_end_ns - mon_cmd.first_start_ns) / TESTER_PERIOD_NS / STREAMED;

    $display("scan cost: hub %0d companion, %0d chains, %0d hop%s, L %0d, W %0d, %0d-bit commit: %0d cycles of 480 MHz per pattern one at a time (mean of %0d, %0d to %0d), %0d streamed through both banks (%0d patterns)",
             h, lbist_chains(h), h + 1, (h == 0) ? "" : "s", scan_length[h], scan_warmup[h],
             scan_bits(h), $rtoi(total / MEASURED + 0.5), MEASURED, $rtoi(least + 0.5),
             $rtoi(most + 0.5), $rtoi(streamed + 0.5), STREAMED);
    scan_summary(h, "cost");
  end
  lbist_wrap_up("scan cost");
endtask

// LB3: back-to-back data commits

localparam int unsigned LB3_PROBE_SEG = 5;
localparam int unsigned LB3_FIRST = 1;
localparam int unsigned LB3_LAST = 10;
localparam int LB3_LOW = -2;
localparam int LB3_HIGH = 13;

int lb3_start_lag_min = -1;
int lb3_start_lag_max = -1;

// The hub samples i_seg_busy in the cycle it decides a commit. A busy bit of a plain segment,
// forced high and released in a chosen cycle, therefore shows the decision cycle at the pins.
task automatic lb3_force_probe(int unsigned h, bit on);
  if (h == 1) begin
    if (on) force seg_busy1 = lbist_seg_busy1 | (HUB1_SEGS'(1) << LB3_PROBE_SEG);
    else release seg_busy1;
  end else begin
    if (on) force seg_busy2 = lbist_seg_busy2 | (HUB2_SEGS'(1) << LB3_PROBE_SEG);
    else release seg_busy2;
  end
endtask

// model takes it at its select
function automatic void lb3_arm(int unsigned h, word_t cmd[$]);
  noise_commit[h] = cmd;
  noise_executed[h] = 1'b0;
  noise_armed[h] = 1'b1;
  scan_keep_open[h] = 1'b1;
endfunction

task automatic lb3_disarm(int unsigned h);
  noise_armed[h] = 1'b0;
  scan_keep_open[h] = 1'b0;
  hub_edge(h);
  if (!commit_busy[h] && !seg_active[h]) seg_commit_open[h] = 1'b0;
endtask

task automatic lb3_pop(int unsigned h, string what, output int unsigned code);
  word_t got[$];
  int unsigned status;
  bit got_any;
  pop_rsp(got, status, got_any, SHIFT_RSP_TIMEOUT);
  code = RSP_NO_ROUTE;
  if (!got_any || status != ST_GOOD || got.size() != 1 || got[0][31:28] != cfg_hub_id[h])
    fail($sformatf("%s: answer %s (status %0d)", what, show(got), status));
  else code = got[0][27:24];
endtask

task automatic lb3_wait_cycle(int unsigned h, longint t);
  while (scan_cycle[h] < t) begin
    if (h == 1) @(negedge clk1);
    else @(negedge clk2);
    #0.01;
  end
endtask

// one probe commit, released some cycles after its START symbol
bit lb3_probe_req = 1'b0;
int unsigned lb3_probe_hub;
int unsigned lb3_probe_release_after;
bit lb3_probe_accepted;
longint lb3_probe_select_after_start;
string lb3_probe_state;

task automatic lb3_probe(int unsigned h, int unsigned release_after, output bit accepted,
                         output longint select_after_start);
  while (lb3_probe_req) @(lb3_probe_req);
  lb3_probe_hub = h;
  lb3_probe_release_after = release_after;
  lb3_probe_state = process::self().get_randstate();
  lb3_probe_req = 1'b1;
  while (lb3_probe_req) @(lb3_probe_req);
  process::self().set_randstate(lb3_probe_state);
  accepted = lb3_probe_accepted;
  select_after_start = lb3_probe_select_after_start;
endtask

task automatic serve_lb3_probe(int unsigned h, int unsigned release_after, output bit accepted,
                               output longint select_after_start);
  word_t cmd[$];
  int unsigned code;
  int unsigned waited = 0;
  longint start_cycle;
  accepted = 1'b0;
  select_after_start = -1;
  load_for(h, 0, 8, "probe");
  sh_drain("probe load");
  commit_cmd(cmd, h, LB3_PROBE_SEG, 0, 1'b0, 8, model_seq_expected(h));
  lb3_arm(h, cmd);
  lb3_force_probe(h, 1'b1);
  scan_start_cycles[h].delete();
  scan_record_on[h] = 1'b1;
  send(cmd);
  while (scan_start_cycles[h].size() == 0 && waited < RSP_TIMEOUT) begin
    @(posedge clk_ref);
    waited++;
  end
  scan_record_on[h] = 1'b0;
  if (scan_start_cycles[h].size() == 0) begin
    lb3_force_probe(h, 1'b0);
    fail("probe: no START symbol toward the hub");
    return;
  end
  start_cycle = scan_start_cycles[h][0];
  lb3_wait_cycle(h, start_cycle + release_after);
  lb3_force_probe(h, 1'b0);
  lb3_pop(h, "probe commit", code);
  if (code == RSP_OK) begin
    accepted = 1'b1;
    wait_commit(h, "probe");
    select_after_start = scan_any_select_cycle[h] - start_cycle;
    if (!noise_executed[h]) fail("probe: OK without a shift");
    lb3_disarm(h);
  end else begin
    if (code != RSP_BUSY) fail($sformatf("probe: answer code %s", code_name(code)));
    lb3_disarm(h);
    if (noise_executed[h]) fail("probe: BUSY, yet the segment moved");
    sh_do("probe commit again", cmd);
    wait_commit(h, "probe again");
  end
endtask

// decision lags
task automatic lb3_calibrate(int unsigned h);
  int unsigned through = 0;
  longint first;
  longint last = 0;
  longint samples_start[$];
  longint samples_release[$];
  longint least[$];
  longint most[$];
  int select_lag;
  bit accepted;
  longint after_start;

  // released at once
  lb3_probe(h, 0, accepted, first);
  if (!accepted || first <= 0) begin
    fail("lb3: the probe commit released at its START did not go through");
    return;
  end
  // then later releases until one goes through; the decision moves by a cycle with the phase of
  // the wire, so the releases at and just after that one are repeated, and any commit that still
  // goes through a release one cycle later was decided in the release cycle
  for (longint k = first - 1; k > 0 && through == 0 && !failed; k--) begin
    lb3_probe(h, int'(k), accepted, after_start);
    if (accepted) begin
      through++;
      last = k;
      samples_start.push_back(after_start);
      samples_release.push_back(after_start - k);
    end
  end
  for (int r = 0; r < 6 && through > 0 && !failed; r++) begin
    for (longint k = last; k <= last + 1; k++) begin
      lb3_probe(h, int'(k), accepted, after_start);
      if (accepted) begin
        samples_start.push_back(after_start);
        samples_release.push_back(after_start - k);
      end
    end
  end
  least = samples_release.min();
  select_lag = int'(least[0]);
  scan_select_lag[h] = select_lag;
  least = samples_start.min();
  most = samples_start.max();
  lb3_start_lag_min = int'(least[0]) - select_lag;
  lb3_start_lag_max = int'(most[0]) - select_lag;
  note($sformatf("lb3: %0d probes through, %0d of them with the select %0d cycles after the release; select rises %0d cycles after the decision, and the decision of a commit comes %0d to %0d cycles after the START symbol of its packet",
                 samples_release.size(), samples_release.sum() with (int'(item == select_lag)),
                 select_lag, select_lag, lb3_start_lag_min, lb3_start_lag_max));
endtask

// outcomes by decision offset
int unsigned lb3_busy_seen[int];
int unsigned lb3_ok_seen[int];

// fields of the next trial
task automatic lb3_fields(int unsigned h, int unsigned warmup, int unsigned length);
  logic [CTL_BITS-1:0] captured;
  if (warmup == scan_warmup[h] && length == scan_length[h]) return;
  lbist_op(h, LBM_OP_STOP, LBM_FIELD_STATUS, captured);
  if (warmup != scan_warmup[h]) lbist_write(h, LBM_FIELD_WARMUP, warmup, captured);
  if (length != scan_length[h]) lbist_write(h, LBM_FIELD_LENGTH, length, captured);
  scan_warmup[h] = warmup;
  scan_length[h] = length;
  scan_start(h, "lb3 fields");
endtask

// two commits back to back
bit lb3_pair_req = 1'b0;
int unsigned lb3_pair_hub;
int unsigned lb3_pair_trial;
int lb3_pair_offset;
bit lb3_pair_accepted;
string lb3_pair_state;

task automatic lb3_trial(int unsigned h, int unsigned trial, output int offset, output bit accepted);
  while (lb3_pair_req) @(lb3_pair_req);
  lb3_pair_hub = h;
  lb3_pair_trial = trial;
  lb3_pair_state = process::self().get_randstate();
  lb3_pair_req = 1'b1;
  while (lb3_pair_req) @(lb3_pair_req);
  process::self().set_randstate(lb3_pair_state);
  offset = lb3_pair_offset;
  accepted = lb3_pair_accepted;
endtask

task automatic serve_lb3_trial(int unsigned h, int unsigned trial, output int offset, output bit accepted);
  int unsigned n = scan_bits(h);
  int unsigned recorded_before = scan_recorded[h];
  int unsigned code;
  int unsigned known;
  int window_end = scan_window_end(h);
  string what = $sformatf("lb3 trial %0d", trial);
  word_t second[$];
  longint u;
  longint start_second;
  offset = 0;
  accepted = 1'b0;

  scan_load(h, 0, scan_draw(n), n, {what, " first"});
  scan_load(h, 1, scan_draw(n), n, {what, " second"});
  sh_drain(what);
  scan_start_cycles[h].delete();
  scan_select_cycles[h].delete();
  scan_update_cycles[h].delete();
  scan_decision_busy[h].delete();
  scan_record_on[h] = 1'b1;
  scan_commit(h, 0, n, {what, " first commit"});
  commit_cmd(second, h, lbist_dat_seg(h), 1, 1'b1, n, model_seq_expected(h));
  lb3_arm(h, second);
  send(second);
  sh_drain(what);
  lb3_pop(h, {what, " second commit"}, code);
  wait_commit(h, what);
  if (code == RSP_OK) begin
    accepted = 1'b1;
    if (!noise_executed[h]) fail($sformatf("%s: second commit OK without a shift", what));
  end else if (code != RSP_BUSY) begin
    fail($sformatf("%s: second commit answered %s", what, code_name(code)));
  end else if (noise_executed[h]) begin
    fail($sformatf("%s: second commit answered BUSY, yet the data segment moved", what));
  end
  lb3_disarm(h);
  scan_wait_record(h, recorded_before + (accepted ? 2 : 1), what);
  scan_record_on[h] = 1'b0;

  // decision cycle
  if (scan_update_cycles[h].size() == 0 || scan_start_cycles[h].size() < 2) begin
    fail($sformatf("%s: %0d update pulses and %0d START symbols seen", what,
                   scan_update_cycles[h].size(), scan_start_cycles[h].size()));
    return;
  end
  u = scan_update_cycles[h][0];
  start_second = scan_start_cycles[h][1];
  if (accepted) begin
    offset = int'(scan_select_cycles[h][1] - scan_select_lag[h] - u);
    lb3_ok_seen[offset]++;
    if (offset <= window_end)
      fail($sformatf("%s: second commit decided %0d cycles after the update pulse, inside the window that ends at %0d, and taken",
                     what, offset, window_end));
    if (scan_decision_busy[h][1] !== 1'b0)
      fail($sformatf("%s: second commit taken with the busy pin %b in its decision cycle", what,
                     scan_decision_busy[h][1]));
  end else begin
    offset = int'(start_second - u) + (lb3_start_lag_min + lb3_start_lag_max) / 2;
    lb3_busy_seen[offset]++;
    if (offset > window_end + 2)
      fail($sformatf("%s: second commit decided about %0d cycles after the update pulse, after the window that ends at %0d, and answered BUSY",
                     what, offset, window_end));
  end
  note($sformatf("%s: n %0d, second commit %s, decided %s%0d cycles after the update pulse (window ends at %0d)",
                 what, n, accepted ? "taken" : "BUSY", accepted ? "" : "about ", offset,
                 window_end));

  // retry and read-back
  if (!accepted) begin
    recorded_before = scan_recorded[h];
    sh_send({what, " second commit again"}, second);
    sh_drain(what);
    wait_commit(h, what);
    scan_wait_record(h, recorded_before + 1, what);
  end
  scan_read_back(h, 0, {what, " first"}, known);
  scan_read_back(h, 1, {what, " second"}, known);
  if (known == 0) fail($sformatf("%s: the model predicts no response bit", what));
endtask

// the first pattern's length that should put the second decision at this offset, from the
// median over the trials that were not delayed
int lb3_trial_n[$];
int lb3_trial_offset[$];
int lb3_tries[int];

function automatic int lb3_aim(int target);
  int estimate[$];
  foreach (lb3_trial_n[i]) estimate.push_back(lb3_trial_n[i] + lb3_trial_offset[i] - target);
  estimate.sort();
  return estimate[estimate.size()/2];
endfunction

task automatic test_scan_lb3(int unsigned h);
  localparam int unsigned FIRST_WARMUP = 128;
  localparam int unsigned LENGTH = 700;
  localparam int unsigned ROUNDS = 5;
  // a resync marker or a credit wait delays the second packet
  localparam int DELAYED = 4;
  int step[5] = '{0, 1, -1, 2, -2};
  int offset;
  bit accepted;
  int unsigned trial = 0;
  int unsigned delayed = 0;
  string seen = "";
  string never = "";
  mem_setup();
  scan_begin(h, 48, 90 + h);
  domain_boot(h);
  lb3_calibrate(h);
  if (failed) begin
    lbist_wrap_up("scan lb3");
    return;
  end
  // a short window, so that offsets on both sides of its end fall in the first ten cycles
  scan_configure(h, FIRST_WARMUP, LENGTH, 2, 1, 0);
  scan_start(h, "lb3 start");
  note($sformatf("lb3: the window of a data commit ends %0d cycles after its update pulse",
                 scan_window_end(h)));
  lb3_trial(h, trial++, offset, accepted);
  lb3_trial_n.push_back(FIRST_WARMUP + LENGTH + LBM_DEPTH);
  lb3_trial_offset.push_back(offset);

  // The second commit's decision moves one cycle earlier for every bit added to the first
  // pattern. A length already tried for a missing offset gives way to its neighbours.
  for (int round = 0; round < ROUNDS && !failed; round++) begin
    for (int target = LB3_LOW; target <= LB3_HIGH && !failed; target++) begin
      int n;
      int aim;
      if (round > 0 && (target < int'(LB3_FIRST) || target > int'(LB3_LAST) ||
                        lb3_busy_seen.exists(target) || lb3_ok_seen.exists(target)))
        continue;
      aim = lb3_aim(target);
      n = aim;
      foreach (step[i]) begin
        if (!lb3_tries.exists(aim + step[i])) begin
          n = aim + step[i];
          break;
        end
      end
      if (n < int'(LENGTH + LBM_DEPTH) || n > int'(LENGTH + LBM_DEPTH) + 255) continue;
      lb3_tries[n] = 1;
      lb3_fields(h, n - LENGTH - LBM_DEPTH, LENGTH);
      lb3_trial(h, trial++, offset, accepted);
      if (offset > lb3_aim(0) - n + DELAYED) begin
        delayed++;
      end else begin
        lb3_trial_n.push_back(n);
        lb3_trial_offset.push_back(offset);
      end
    end
  end

  for (int k = LB3_FIRST; k <= LB3_LAST; k++) begin
    if (lb3_ok_seen.exists(k) || lb3_busy_seen.exists(k))
      seen = {seen, $sformatf(" %0d (%s)", k, lb3_ok_seen.exists(k) ? "taken" : "BUSY")};
    else never = {never, $sformatf(" %0d", k)};
  end
  $display("lb3: hub %0d, %0d trials, %0d with the second packet delayed on the way; decision offsets after the update pulse seen:%s; never produced:%s",
           h, trial, delayed, seen, (never == "") ? " none" : never);
  scan_summary(h, "lb3");
  lbist_wrap_up("scan lb3");
endtask

// test selection

string scan_selected = "";
bit scan_started = 1'b0;
bit scan_finished = 1'b0;

function automatic bit is_scan_test(string name);
  case (name)
    "scan_random",
    "scan_max_length",
    "scan_short_commit",
    "scan_busy_outside",
    "scan_lb3",
    "scan_lb3_hub2",
    "scan_power_off",
    "scan_abort_generator",
    "scan_boot",
    "scan_cost": return 1'b1;
    default: return name.len() > 11 && name.substr(0, 10) == "scan_noise_";
  endcase
endfunction

task automatic run_scan_test(string name, output bit found);
  found = is_scan_test(name);
  if (!found) return;
  scan_selected = name;
  scan_started = 1'b1;
  while (!scan_finished) @(scan_finished);
endtask

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_random") begin
    test_scan_random();
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_max_length") begin
    test_scan_max_length();
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_short_commit") begin
    test_scan_short_commit();
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_busy_outside") begin
    test_scan_busy_outside();
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_lb3") begin
    test_scan_lb3(1);
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_lb3_hub2") begin
    test_scan_lb3(2);
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected.len() > 11 && scan_selected.substr(0, 10) == "scan_noise_") begin
    test_scan_noise(scan_selected.substr(11, scan_selected.len() - 1).atoi());
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_power_off") begin
    test_scan_power_off();
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_abort_generator") begin
    test_scan_abort_generator();
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_boot") begin
    test_scan_boot();
    scan_finished = 1'b1;
  end
end

initial begin
  while (!scan_started) @(scan_started);
  if (scan_selected == "scan_cost") begin
    test_scan_cost();
    scan_finished = 1'b1;
  end
end
