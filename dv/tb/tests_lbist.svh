// logic bist tests of the chain testbench

localparam int unsigned CTL_BITS = 40;
localparam int unsigned ABORT_CYCLES_BOUND = 64;
localparam int unsigned SYNC_STAGES = 2;

// the bank that carries control words, so that data commits can keep the other one
int unsigned lbist_ctl_bank = 1;

function automatic int unsigned lbist_chains(int unsigned h);
  return (h == 1) ? LBIST1_CHAINS : LBIST2_CHAINS;
endfunction

function automatic int unsigned lbist_ctl_seg(int unsigned h);
  return (h == 1) ? LBIST1_CTL_SEG : LBIST2_CTL_SEG;
endfunction

function automatic int unsigned lbist_dat_seg(int unsigned h);
  return (h == 1) ? LBIST1_DAT_SEG : LBIST2_DAT_SEG;
endfunction

function automatic logic [63:0] lbist_chain_si(int unsigned h);
  return (h == 1) ? 64'(chain_si1) : 64'(chain_si2);
endfunction

function automatic logic [39:0] ctl_word(int unsigned op, int unsigned field, logic [31:0] value);
  return {1'b0, 3'(op), 4'(field), value};
endfunction

function automatic string lbist_state_name(int unsigned state);
  case (state)
    LBM_STATE_IDLE: return "IDLE";
    LBM_STATE_BIST: return "BIST";
    LBM_STATE_WINDOW: return "WINDOW";
    LBM_STATE_SCAN: return "SCAN";
    LBM_STATE_DONE: return "DONE";
    LBM_STATE_STOPPED: return "STOPPED";
    LBM_STATE_ABORTED: return "ABORTED";
    default: return $sformatf("state %0d", state);
  endcase
endfunction

function automatic string lbist_result_name(int unsigned result);
  case (result)
    LBM_RESULT_NONE: return "NONE";
    LBM_RESULT_OK: return "OK";
    LBM_RESULT_BUSY: return "BUSY";
    LBM_RESULT_NO_POWER: return "NO_POWER";
    LBM_RESULT_RANGE: return "RANGE";
    LBM_RESULT_LENGTH: return "LENGTH";
    LBM_RESULT_BAD_OP: return "BAD_OP";
    default: return $sformatf("result %0d", result);
  endcase
endfunction

// reference model and domain description per companion, indexed by hub

lbm_lbist lbist_ref[NUM_HUBS];
sbr_domain_pkg::sbr_domain_cfg domain_cfg[NUM_HUBS];
bit lbist_follow[NUM_HUBS] = '{default: 1'b0};
longint lbist_now[NUM_HUBS] = '{default: 0};
int unsigned lbist_reset_age[NUM_HUBS] = '{default: 0};
bit lbist_pin_error[NUM_HUBS] = '{default: 1'b0};

// control register as the model predicts it, shifted along with the segment
logic [CTL_BITS-1:0] ctl_shadow[NUM_HUBS];
bit ctl_error[NUM_HUBS] = '{default: 1'b0};
logic [CTL_BITS-1:0] ctl_expected[NUM_HUBS];
longint ctl_update_cycle[NUM_HUBS];
int unsigned ctl_result[NUM_HUBS];
int unsigned ctl_updates[NUM_HUBS] = '{default: 0};

// power inputs as the companion's synchronizers pass them on
bit wake_seen[NUM_HUBS] = '{default: 1'b0};
longint wake_change_cycle[NUM_HUBS];
bit wake_change_pending[NUM_HUBS] = '{default: 1'b0};
longint wake_fall_cycle[NUM_HUBS] = '{default: -1};

// data commits, taken by the model at their update pulse
bit dat_open[NUM_HUBS] = '{default: 1'b0};
bit dat_taken[NUM_HUBS];
bit dat_capture[NUM_HUBS];
int unsigned dat_shifts[NUM_HUBS];
logic [LBM_MAX_BITS-1:0] dat_tdi_bits[NUM_HUBS];
logic [LBM_MAX_BITS-1:0] dat_tdo_bits[NUM_HUBS];

// domain pins of the last logic bist run, in cycles from its START_BIST update
longint run_start[NUM_HUBS] = '{default: -1};
longint run_shifts[NUM_HUBS][$];
longint run_pulses[NUM_HUBS][$];
longint run_scan_fall[NUM_HUBS][$];
longint run_scan_rise[NUM_HUBS][$];

function automatic void lbist_pin_fail(int unsigned h, string what);
  if (lbist_pin_error[h]) return;
  lbist_pin_error[h] = 1'b1;
  fail($sformatf("companion of hub %0d, cycle %0d: %s", h, lbist_now[h], what));
endfunction

// the model follows a companion from here on; the companion holds its state since reset
function automatic void lbist_follow_start(int unsigned h, sbr_domain_pkg::sbr_domain_cfg cfg);
  domain_cfg[h] = cfg;
  lbist_ref[h] = new(lbist_chains(h), cfg);
  lbist_ref[h].reset(lbist_now[h]);
  lbist_ref[h].set_awake(domain_wake[h] === 1'b1, lbist_now[h]);
  wake_seen[h] = domain_wake[h] === 1'b1;
  ctl_shadow[h] = 'x;
  lbist_follow[h] = 1'b1;
endfunction

// a changed description goes to the domain model and to the reference model together
function automatic void domain_configure(int unsigned h);
  if (h == 1) domain1.configure(domain_cfg[h]);
  else domain2.configure(domain_cfg[h]);
  if (lbist_ref[h] != null) lbist_ref[h].domain.configure(domain_cfg[h]);
endfunction

function automatic void lbist_compare_pins(int unsigned h);
  lbm_lbist m = lbist_ref[h];
  logic [63:0] width_mask = (lbist_chains(h) == 64) ? '1 : (64'(1) << lbist_chains(h)) - 1;
  logic [63:0] si = lbist_chain_si(h) & width_mask;
  if (lbist_test_mode[h] !== m.test_mode || lbist_scan_en[h] !== m.scan_en ||
      lbist_clk_en[h] !== m.clk_en || lbist_dat_busy[h] !== m.dat_busy ||
      si !== (m.chain_si & width_mask)) begin
    lbist_pin_fail(h, $sformatf(
                   "pins test_mode %b scan_en %b clk_en %b dat_busy %b chain_si %h, model %b %b %b %b %h (%s, %0d cycles after the last start)",
                   lbist_test_mode[h],
                   lbist_scan_en[h],
                   lbist_clk_en[h],
                   lbist_dat_busy[h],
                   si,
                   m.test_mode,
                   m.scan_en,
                   m.clk_en,
                   m.dat_busy,
                   m.chain_si & width_mask,
                   lbist_state_name(
                       m.state
                   ),
                   lbist_now[h] - run_start[h]
                   ));
  end
endfunction

function automatic void lbist_watch(int unsigned h, logic rst_n);
  logic [MAX_SEGS-1:0] sel = seg_sel_of(h);
  logic sel_ctl = sel[lbist_ctl_seg(h)];
  logic sel_dat = sel[lbist_dat_seg(h)];
  longint t;
  lbist_now[h]++;
  t = lbist_now[h];
  lbist_reset_age[h] = (rst_n === 1'b1) ? 0 : lbist_reset_age[h] + 1;

  // outputs low from the second cycle of reset
  if (lbist_reset_age[h] >= 2) begin
    if (lbist_test_mode[h] !== 1'b0 || lbist_scan_en[h] !== 1'b0 || lbist_clk_en[h] !== 1'b0 ||
        lbist_chain_si(h) !== '0 || lbist_dat_busy[h] !== 1'b0 || lbist_ctl_tdo[h] !== 1'b0 ||
        lbist_dat_tdo[h] !== 1'b0)
      lbist_pin_fail(h, "an output not low in reset");
  end

  // outside test mode the domain sees no clock, scan enable or chain input
  if (rst_n === 1'b1 && lbist_test_mode[h] !== 1'b1 &&
      (lbist_clk_en[h] !== 1'b0 || lbist_scan_en[h] !== 1'b0 || lbist_chain_si(h) !== '0))
    lbist_pin_fail(h, "clock enable, scan enable or a chain input high outside test mode");

  // every domain output low within the bound after a power input fell
  if (wake_fall_cycle[h] >= 0 && t == wake_fall_cycle[h] + ABORT_CYCLES_BOUND) begin
    if (lbist_test_mode[h] !== 1'b0 || lbist_scan_en[h] !== 1'b0 || lbist_clk_en[h] !== 1'b0 ||
        lbist_chain_si(h) !== '0)
      lbist_pin_fail(h, $sformatf("domain outputs not low %0d cycles after a power input fell",
                                  ABORT_CYCLES_BOUND));
  end

  // pins of the run
  if (run_start[h] >= 0 && rst_n === 1'b1) begin
    if (lbist_clk_en[h] === 1'b1 && lbist_scan_en[h] === 1'b1) run_shifts[h].push_back(t - run_start[h]);
    if (lbist_clk_en[h] === 1'b1 && lbist_scan_en[h] !== 1'b1) run_pulses[h].push_back(t - run_start[h]);
  end

  if (!lbist_follow[h]) return;

  // reset held through this cycle's edge
  if (rst_n !== 1'b1) begin
    lbist_ref[h].reset(t);
    ctl_shadow[h] = 'x;
    dat_open[h] = 1'b0;
    return;
  end

  // a change of the power inputs reaches the companion after its synchronizers
  if (domain_wake[h] !== wake_seen[h]) begin
    wake_seen[h] = domain_wake[h] === 1'b1;
    wake_change_cycle[h] = t + SYNC_STAGES;
    wake_change_pending[h] = 1'b1;
    if (!wake_seen[h]) wake_fall_cycle[h] = t;
  end
  if (wake_change_pending[h] && t >= wake_change_cycle[h]) begin
    lbist_ref[h].set_awake(wake_seen[h], t);
    wake_change_pending[h] = 1'b0;
  end

  // data commits are taken whole at their update pulse
  if (sel_dat === 1'b1) begin
    if (!dat_open[h]) begin
      dat_open[h] = 1'b1;
      dat_taken[h] = !lbist_ref[h].dat_busy;
      dat_capture[h] = 1'b0;
      dat_shifts[h] = 0;
      dat_tdi_bits[h] = '0;
      dat_tdo_bits[h] = '0;
    end
    if (seg_capture[h] === 1'b1) dat_capture[h] = 1'b1;
    if (seg_shift[h] === 1'b1 && dat_shifts[h] < LBM_MAX_BITS) begin
      dat_tdi_bits[h][dat_shifts[h]] = seg_tdi[h];
      dat_tdo_bits[h][dat_shifts[h]] = lbist_dat_tdo[h];
      dat_shifts[h]++;
    end
    if (seg_update[h] === 1'b1 && dat_taken[h])
      lbist_ref[h].data_commit(dat_tdi_bits[h], dat_shifts[h], dat_capture[h], t);
    if (dat_taken[h]) return;
  end else begin
    dat_open[h] = 1'b0;
  end

  // the pins in this cycle, except while a power abort may still be under way
  if (lbist_ref[h].now < t) begin
    lbist_ref[h].advance(t);
    if (!(wake_fall_cycle[h] >= 0 && t <= wake_fall_cycle[h] + ABORT_CYCLES_BOUND + SYNC_STAGES))
      lbist_compare_pins(h);
  end

  // control register: capture from the model, shift, act at the update edge
  if (sel_ctl === 1'b1) begin
    if (seg_capture[h] === 1'b1) begin
      ctl_expected[h] = lbist_ref[h].capture(t);
      ctl_shadow[h] = ctl_expected[h];
    end
    if (seg_shift[h] === 1'b1) begin
      if (ctl_shadow[h][0] !== 1'bx && lbist_ctl_tdo[h] !== ctl_shadow[h][0] && !ctl_error[h]) begin
        ctl_error[h] = 1'b1;
        fail($sformatf("companion of hub %0d: control segment out %b, model %b; captured word %010h expected",
                       h, lbist_ctl_tdo[h], ctl_shadow[h][0], ctl_expected[h]));
      end
      ctl_shadow[h] = {seg_tdi[h], ctl_shadow[h][CTL_BITS-1:1]};
    end
    if (seg_update[h] === 1'b1) begin
      ctl_result[h] = lbist_ref[h].update(ctl_shadow[h], t);
      ctl_update_cycle[h] = t;
      ctl_updates[h]++;
      if (ctl_shadow[h][38:36] == LBM_OP_START_BIST && ctl_result[h] == LBM_RESULT_OK) begin
        run_start[h] = t;
        run_shifts[h].delete();
        run_pulses[h].delete();
      end
    end
  end
endfunction

always @(negedge clk1) lbist_watch(1, rst1_n);
always @(negedge clk2) lbist_watch(2, rst2_n);

// control words through packets: a load of one chunk, a commit of 40 bits with capture and a
// read of the captured chunk; the captured word is what the hub read from the segment, and the
// commit monitor has checked it against the model bit by bit
task automatic lbist_ctl(int unsigned h, logic [CTL_BITS-1:0] word, string what,
                         output logic [CTL_BITS-1:0] captured, output bit ok);
  word_t data[$];
  word_t cmd[$];
  int unsigned bank = lbist_ctl_bank;
  data = '{word[31:0], 32'(word[CTL_BITS-1:32]), 0, 0, 0, 0, 0, 0};
  load_cmd(cmd, h, bank, 0, data, $urandom_range(255));
  sh_send({what, " load"}, cmd);
  commit_now(h, lbist_ctl_seg(h), bank, 1'b1, CTL_BITS, what);
  ok = commit_busy[h];
  sh_drain(what);
  if (ok) wait_commit(h, what);
  read_chunk(h, bank, 0, what);
  sh_drain(what);
  for (int k = 0; k < CTL_BITS; k++) captured[k] = model_bank_bit(h, bank, k);
endtask

task automatic lbist_ctl_checked(int unsigned h, logic [CTL_BITS-1:0] word, string what,
                                 output logic [CTL_BITS-1:0] captured);
  bit ok;
  lbist_ctl(h, word, what, captured, ok);
  if (!ok) fail($sformatf("%s: hub %0d refused the control commit", what, h));
endtask

task automatic lbist_write(int unsigned h, int unsigned field, logic [31:0] value,
                           output logic [CTL_BITS-1:0] captured);
  lbist_ctl_checked(h, ctl_word(LBM_OP_WRITE, field, value),
                    $sformatf("hub %0d write field %0d", h, field), captured);
endtask

task automatic lbist_op(int unsigned h, int unsigned op, int unsigned field,
                        output logic [CTL_BITS-1:0] captured);
  lbist_ctl_checked(h, ctl_word(op, field, '0), $sformatf("hub %0d op %0d field %0d", h, op, field),
                    captured);
endtask

// the first commit names the field, the second reads it back
task automatic lbist_read(int unsigned h, int unsigned field, output logic [31:0] value,
                          output logic [7:0] status);
  logic [CTL_BITS-1:0] captured;
  lbist_op(h, LBM_OP_NOP, field, captured);
  lbist_op(h, LBM_OP_NOP, field, captured);
  value  = captured[31:0];
  status = captured[CTL_BITS-1:32];
endtask

// state, result and length error flag as the status byte, {flag, result, state}
task automatic lbist_status(int unsigned h, output logic [7:0] status);
  logic [CTL_BITS-1:0] captured;
  lbist_op(h, LBM_OP_NOP, LBM_FIELD_STATUS, captured);
  status = captured[CTL_BITS-1:32];
endtask

function automatic int unsigned status_state(logic [7:0] status);
  return status[2:0];
endfunction

function automatic int unsigned status_result(logic [7:0] status);
  return status[6:3];
endfunction

function automatic void expect_status(int unsigned h, logic [7:0] status, int unsigned state,
                                      int unsigned result, string what);
  if (status_state(status) != state || status_result(status) != result)
    fail($sformatf("%s: hub %0d companion %s with result %s, expected %s with %s", what, h,
                   lbist_state_name(status_state(status)), lbist_result_name(status_result(status)),
                   lbist_state_name(state), lbist_result_name(result)));
endfunction

// domains of mixed chain lengths, the longest exactly the chain length of the test

function automatic int unsigned scan_chain_length(int unsigned chain, int unsigned length);
  if (chain % 5 == 0 || length < 4) return length;
  return length - 1 - (chain * 7) % (length / 2);
endfunction

function automatic sbr_domain_pkg::sbr_domain_cfg domain_draw(int unsigned h, int unsigned length,
                                                              int unsigned seed);
  sbr_domain_pkg::sbr_domain_cfg cfg = new(lbist_chains(h));
  for (int c = 0; c < lbist_chains(h); c++) cfg.set_length(c, scan_chain_length(c, length));
  cfg.draw_table(seed);
  return cfg;
endfunction

function automatic void lbist_begin(int unsigned h, int unsigned length, int unsigned seed);
  lbist_follow_start(h, domain_draw(h, length, seed));
  domain_configure(h);
  note($sformatf("companion of hub %0d: %0d chains of up to %0d cells, table %0d", h,
                 lbist_chains(h), length, seed));
endfunction

// the domain's wake request; the hub boots its memories meanwhile
task automatic domain_wake_set(int unsigned h, bit value);
  if (h == 1) power1.set_wake(value);
  else power2.set_wake(value);
  ref_cycles(16);
endtask

task automatic lbist_wrap_up(string what);
  shift_wrap_up(what);
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS; h++) begin
    if (lbist_follow[h]) note($sformatf("%s: companion of hub %0d took %0d control updates", what, h,
                                        ctl_updates[h]));
  end
endtask

// tests

// reset values, writes read back, refused values, absent and read-only fields, unassigned ops
task automatic test_lbist_fields();
  logic [31:0] reset_value[13] = '{1, 1, 32, 2, 1, 1, 1, 32, 0, 0, 0, 0, 0};
  logic [31:0] value;
  logic [7:0] status;
  logic [CTL_BITS-1:0] captured;
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS; h++) lbist_begin(h, 16, h);
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS && !failed; h++) begin
    lbist_status(h, status);
    expect_status(h, status, LBM_STATE_IDLE, LBM_RESULT_NONE, "after reset");
    for (int f = 0; f < 16; f++) begin
      lbist_read(h, f, value, status);
      if (value !== ((f < 13) ? reset_value[f] : 32'h0))
        fail($sformatf("hub %0d companion field %0d reads %08h after reset, expected %08h", h, f,
                       value, (f < 13) ? reset_value[f] : 32'h0));
    end
    lbist_write(h, LBM_FIELD_PATTERNS, 7, captured);
    lbist_status(h, status);
    expect_status(h, status, LBM_STATE_IDLE, LBM_RESULT_NO_POWER, "write while asleep");
  end
  lbist_wrap_up("fields");
endtask

// test selection, one process per test as for the shift tests

string lbist_selected = "";
bit lbist_started = 1'b0;
bit lbist_finished = 1'b0;

function automatic bit is_lbist_test(string name);
  case (name)
    "lbist_fields": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_lbist_test(string name, output bit found);
  found = is_lbist_test(name);
  if (!found) return;
  lbist_selected = name;
  lbist_started = 1'b1;
  while (!lbist_finished) @(lbist_finished);
endtask

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_fields") begin
    test_lbist_fields();
    lbist_finished = 1'b1;
  end
end
