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

// control register as the model predicts it, shifted along with the segment; a separate mask
// marks the bits it can predict, because the open simulator has no unknown value
logic [CTL_BITS-1:0] ctl_shadow[NUM_HUBS];
logic [CTL_BITS-1:0] ctl_known[NUM_HUBS] = '{default: '0};
bit ctl_error[NUM_HUBS] = '{default: 1'b0};
logic [CTL_BITS-1:0] ctl_expected[NUM_HUBS];
longint ctl_update_cycle[NUM_HUBS];
int unsigned ctl_result[NUM_HUBS];
int unsigned ctl_state_at_update[NUM_HUBS];
int unsigned ctl_updates[NUM_HUBS] = '{default: 0};
longint pins_compared[NUM_HUBS] = '{default: 0};
longint bits_compared[NUM_HUBS] = '{default: 0};

// power inputs: the cycle of each drive, and the abort cycle that follows a fall
localparam real POWER_EDGE_MARGIN = 0.1;
realtime power_rise_time[NUM_HUBS] = '{default: 0.0};
longint power_drive_cycle[NUM_HUBS] = '{default: -1};
bit wake_seen[NUM_HUBS] = '{default: 1'b0};
longint wake_fall_cycle[NUM_HUBS] = '{default: -1};
longint abort_cycle[NUM_HUBS] = '{default: -1};
longint abort_latency[NUM_HUBS] = '{default: -1};
int unsigned aborts_checked[NUM_HUBS] = '{default: 0};

// pins of recent cycles, compared once the model has reached them
localparam int unsigned PIN_RING = 8192;
logic [3:0] ring_flags[NUM_HUBS][PIN_RING];
logic [63:0] ring_si[NUM_HUBS][PIN_RING];
longint pins_through[NUM_HUBS] = '{default: 0};
lbm_outputs_t last_outputs[NUM_HUBS];

// data commits, taken by the model at their update pulse or when a power abort cuts them
bit dat_open[NUM_HUBS] = '{default: 1'b0};
bit dat_taken[NUM_HUBS];
bit dat_capture[NUM_HUBS];
bit dat_updated[NUM_HUBS];
bit dat_gap[NUM_HUBS];
longint dat_capture_cycle[NUM_HUBS];
longint dat_first_shift[NUM_HUBS];
int unsigned dat_shifts[NUM_HUBS];
logic [LBM_MAX_BITS-1:0] dat_tdi_bits[NUM_HUBS];
logic [LBM_MAX_BITS-1:0] dat_tdo_bits[NUM_HUBS];

// domain pins of the last logic bist run, in cycles from its START_BIST update
longint run_start[NUM_HUBS] = '{default: -1};
longint run_shifts[NUM_HUBS][$];
longint run_pulses[NUM_HUBS][$];

// the signature recomputed from the chain outputs at the domain pins, apart from the model
logic [31:0] pin_misr[NUM_HUBS];
int unsigned run_length[NUM_HUBS];
logic [63:0] run_masked[NUM_HUBS];

function automatic logic [31:0] misr_step(logic [31:0] m, logic [31:0] d);
  return {m[30:0], 1'b0} ^ (m[31] ? 32'h0040_0007 : 32'h0) ^ d;
endfunction

function automatic logic [63:0] lbist_chain_so(int unsigned h);
  return (h == 1) ? 64'(chain_so1) : 64'(chain_so2);
endfunction

function automatic void lbist_pin_fail(int unsigned h, string what);
  if (lbist_pin_error[h]) return;
  lbist_pin_error[h] = 1'b1;
  fail($sformatf("companion of hub %0d, cycle %0d: %s", h, lbist_now[h], what));
endfunction

// the model follows a companion from here on; the companion holds its state since reset
function automatic void lbist_follow_start(int unsigned h, sbr_domain_pkg::sbr_domain_cfg cfg);
  domain_cfg[h] = cfg;
  lbist_ref[h] = new(lbist_chains(h), cfg);
  // the model's time starts here rather than at cycle 0, so that it does not step through the
  // whole bring-up, and its reset lies two cycles back, as the companion's is long past
  lbist_ref[h].now = lbist_now[h] - 3;
  lbist_ref[h].set_awake(domain_wake[h] === 1'b1, lbist_now[h] - 2);
  lbist_ref[h].reset(lbist_now[h] - 2);
  lbist_ref[h].advance(lbist_now[h]);
  lbist_ref[h].start_trace();
  pins_through[h] = lbist_now[h];
  wake_seen[h] = domain_wake[h] === 1'b1;
  abort_cycle[h] = -1;
  ctl_known[h] = '0;
  dat_open[h] = 1'b0;
  lbist_follow[h] = 1'b1;
endfunction

// a changed description goes to the domain model and to the reference model together
function automatic void domain_configure(int unsigned h);
  if (h == 1) domain1.configure(domain_cfg[h]);
  else domain2.configure(domain_cfg[h]);
  if (lbist_ref[h] != null) lbist_ref[h].domain.configure(domain_cfg[h]);
endfunction

// The power controllers drive i_pwr_good and i_wake_req just after a hub edge. A drive too close
// to an edge would leave open which edge samples it first, so it fails here.
function automatic void power_driven(int unsigned h, logic clk);
  realtime since = $realtime - power_rise_time[h];
  realtime margin = POWER_EDGE_MARGIN * hub_period_ns[h];
  if (lbist_now[h] == 0) return;
  if (since < margin || since > hub_period_ns[h] - margin)
    fail($sformatf("hub %0d: a power input changed %.3f ns after a hub edge, within %.3f ns of an edge",
                   h, since, margin));
  // the watcher counts a cycle at its falling edge
  power_drive_cycle[h] = lbist_now[h] + ((clk === 1'b1) ? 1 : 0);
endfunction

always @(posedge clk1) power_rise_time[1] = $realtime;
always @(posedge clk2) power_rise_time[2] = $realtime;
always @(pwr_good[1] or wake_req[1]) power_driven(1, clk1);
always @(pwr_good[2] or wake_req[2]) power_driven(2, clk2);

// A change driven in cycle f is first sampled at the edge that ends f (edge k) and leaves the
// second synchronizer stage at the next edge, so the domain's power state changes for the
// companion in cycle f + 2. A fall in test mode aborts in that cycle (cycle a).
function automatic void lbist_power_change(int unsigned h, longint t);
  longint f = power_drive_cycle[h];
  longint a;
  wake_seen[h] = domain_wake[h] === 1'b1;
  if (f != t) begin
    lbist_pin_fail(h, $sformatf("the domain's power state changed in cycle %0d, the power input drive was seen in cycle %0d",
                                t, f));
    f = t;
  end
  if (f + SYNC_STAGES <= lbist_ref[h].now) begin
    fail($sformatf("companion of hub %0d: the model had passed cycle %0d when the power input changed in cycle %0d",
                   h, lbist_ref[h].now, f));
    lbist_follow[h] = 1'b0;
    return;
  end
  a = lbist_ref[h].power_input(wake_seen[h], f);
  if (a != f + SYNC_STAGES)
    fail($sformatf("companion of hub %0d: the model puts the power change of cycle %0d in cycle %0d",
                   h, f, a));
  if (!wake_seen[h]) begin
    wake_fall_cycle[h] = f;
    abort_cycle[h] = a;
    abort_latency[h] = a + 1 - f;
  end
endfunction

function automatic void lbist_record_pins(int unsigned h, longint t);
  ring_flags[h][t%PIN_RING] = {
    lbist_test_mode[h], lbist_scan_en[h], lbist_clk_en[h], lbist_dat_busy[h]
  };
  ring_si[h][t%PIN_RING] = lbist_chain_si(h);
endfunction

// the pins toward the domain in the cycles around an abort: test mode still high in cycle a if
// the model had it, and every output toward the domain low in cycle a + 1
function automatic void lbist_check_abort(int unsigned h, lbm_outputs_t in_abort,
                                          lbm_outputs_t next);
  logic [3:0] pins_a = ring_flags[h][abort_cycle[h]%PIN_RING];
  logic [3:0] pins_next = ring_flags[h][(abort_cycle[h]+1)%PIN_RING];
  logic [63:0] si_next = ring_si[h][(abort_cycle[h]+1)%PIN_RING];
  if (!in_abort.test_mode || next.test_mode) return;
  aborts_checked[h]++;
  if (pins_a[3] !== 1'b1 || pins_next[3:1] !== 3'b000 || si_next !== '0)
    lbist_pin_fail(h, $sformatf(
                   "power input fell in cycle %0d, so the abort acts in cycle %0d: test_mode %b in that cycle, test_mode %b scan_en %b clk_en %b chain_si %h in the next, expected 1 and 0 0 0 0",
                   wake_fall_cycle[h], abort_cycle[h], pins_a[3], pins_next[3], pins_next[2],
                   pins_next[1], si_next));
endfunction

// pins of every cycle up to t that the model has reached, against the model's outputs
function automatic void lbist_compare_pins(int unsigned h, longint t);
  lbm_lbist m = lbist_ref[h];
  logic [63:0] width_mask = (lbist_chains(h) == 64) ? '1 : (64'(1) << lbist_chains(h)) - 1;
  longint last = (m.now < t) ? m.now : t;
  for (longint c = pins_through[h] + 1; c <= last; c++) begin
    lbm_outputs_t o;
    logic [3:0] pins = ring_flags[h][c%PIN_RING];
    logic [63:0] si = ring_si[h][c%PIN_RING] & width_mask;
    if (t - c >= PIN_RING || !m.trace.exists(c)) begin
      lbist_pin_fail(h, $sformatf("no pins or no model outputs kept for cycle %0d", c));
      break;
    end
    o = m.trace[c];
    if (c == abort_cycle[h] + 1) lbist_check_abort(h, last_outputs[h], o);
    last_outputs[h] = o;
    pins_compared[h]++;
    if (pins !== {o.test_mode, o.scan_en, o.clk_en, o.dat_busy} || si !== (o.chain_si & width_mask))
      lbist_pin_fail(h, $sformatf(
                     "cycle %0d pins test_mode %b scan_en %b clk_en %b dat_busy %b chain_si %h, model %b %b %b %b %h (%0d cycles after the last start)",
                     c,
                     pins[3],
                     pins[2],
                     pins[1],
                     pins[0],
                     si,
                     o.test_mode,
                     o.scan_en,
                     o.clk_en,
                     o.dat_busy,
                     o.chain_si & width_mask,
                     c - run_start[h]
                     ));
  end
  for (longint c = pins_through[h] + 1; c <= last; c++) m.trace.delete(c);
  if (last > pins_through[h]) pins_through[h] = last;
endfunction

// a data commit cut short by a power abort, given to the model with the shifts it had
function automatic void lbist_data_cut(int unsigned h, longint t);
  longint first = (dat_shifts[h] > 0) ? dat_first_shift[h] : dat_capture_cycle[h] + 1;
  if (dat_gap[h] || (dat_capture[h] && dat_capture_cycle[h] != first - 1)) begin
    fail($sformatf("companion of hub %0d: a data commit cut in cycle %0d had its capture or shifts apart",
                   h, t));
    lbist_follow[h] = 1'b0;
    return;
  end
  if (dat_shifts[h] == 0 && !dat_capture[h]) return;
  lbist_ref[h].data_commit(dat_tdi_bits[h], dat_shifts[h], dat_capture[h], first + dat_shifts[h],
                           1'b0);
endfunction

function automatic void lbist_watch(int unsigned h, logic rst_n);
  longint t;
  lbist_now[h]++;
  t = lbist_now[h];
  lbist_observe(h, rst_n, t);
  if (lbist_follow[h]) lbist_compare_pins(h, t);
endfunction

function automatic void lbist_observe(int unsigned h, logic rst_n, longint t);
  logic [MAX_SEGS-1:0] sel = seg_sel_of(h);
  logic sel_ctl = sel[lbist_ctl_seg(h)];
  logic sel_dat = sel[lbist_dat_seg(h)];
  lbist_reset_age[h] = (rst_n === 1'b1) ? 0 : lbist_reset_age[h] + 1;
  lbist_record_pins(h, t);

  // outputs low from the second cycle of reset, the data segment busy high
  if (lbist_reset_age[h] >= 2) begin
    if (lbist_test_mode[h] !== 1'b0 || lbist_scan_en[h] !== 1'b0 || lbist_clk_en[h] !== 1'b0 ||
        lbist_chain_si(h) !== '0 || lbist_dat_busy[h] !== 1'b1 || lbist_ctl_tdo[h] !== 1'b0 ||
        lbist_dat_tdo[h] !== 1'b0)
      lbist_pin_fail(h, "an output not at its reset value in reset");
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
    if (lbist_clk_en[h] === 1'b1 && lbist_scan_en[h] === 1'b1) begin
      // group 0 loads the chains with the MISR off; every later shift unloads into it
      if (run_shifts[h].size() >= run_length[h]) begin
        logic [63:0] kept = lbist_chain_so(h) & ~run_masked[h];
        pin_misr[h] = misr_step(pin_misr[h], kept[31:0] ^ kept[63:32]);
      end
      run_shifts[h].push_back(t - run_start[h]);
    end
    if (lbist_clk_en[h] === 1'b1 && lbist_scan_en[h] !== 1'b1)
      run_pulses[h].push_back(t - run_start[h]);
  end

  if (!lbist_follow[h]) return;

  // power changes, timed from the drive of the power input
  if (domain_wake[h] !== wake_seen[h]) lbist_power_change(h, t);
  if (!lbist_follow[h]) return;

  // reset held through this cycle's edge
  if (rst_n !== 1'b1) begin
    lbist_ref[h].reset(t);
    ctl_known[h] = '0;
    dat_open[h] = 1'b0;
    return;
  end

  // data commits are taken whole at their update pulse
  if (sel_dat === 1'b1) begin
    if (!dat_open[h]) begin
      dat_open[h] = 1'b1;
      dat_taken[h] = !lbist_ref[h].dat_busy;
      dat_capture[h] = 1'b0;
      dat_updated[h] = 1'b0;
      dat_gap[h] = 1'b0;
      dat_capture_cycle[h] = -1;
      dat_first_shift[h] = -1;
      dat_shifts[h] = 0;
      dat_tdi_bits[h] = '0;
      dat_tdo_bits[h] = '0;
    end
    if (seg_capture[h] === 1'b1) begin
      dat_capture[h] = 1'b1;
      dat_capture_cycle[h] = t;
    end
    if (seg_shift[h] === 1'b1 && dat_shifts[h] < LBM_MAX_BITS) begin
      if (dat_shifts[h] == 0) dat_first_shift[h] = t;
      else if (t != dat_first_shift[h] + dat_shifts[h]) dat_gap[h] = 1'b1;
      dat_tdi_bits[h][dat_shifts[h]] = seg_tdi[h];
      dat_tdo_bits[h][dat_shifts[h]] = lbist_dat_tdo[h];
      dat_shifts[h]++;
    end
    if (seg_update[h] === 1'b1 && dat_taken[h]) begin
      dat_updated[h] = 1'b1;
      lbist_ref[h].data_commit(dat_tdi_bits[h], dat_shifts[h], dat_capture[h], t);
    end
    if (dat_taken[h]) return;
  end else begin
    // a commit without an update pulse ends only by a power abort
    if (dat_open[h] && dat_taken[h] && !dat_updated[h]) lbist_data_cut(h, t);
    dat_open[h] = 1'b0;
  end

  if (lbist_ref[h].now < t) lbist_ref[h].advance(t);

  // control register: capture from the model, shift, act at the update edge
  if (sel_ctl === 1'b1) begin
    if (seg_capture[h] === 1'b1) begin
      ctl_expected[h] = lbist_ref[h].capture(t);
      ctl_shadow[h] = ctl_expected[h];
      // signature bits that depend on an unknown cell are not compared
      ctl_known[h] = '1;
      if (lbist_ref[h].read_field == LBM_FIELD_SIGNATURE) ctl_known[h][31:0] = ~lbist_ref[h].signature_unknown;
    end
    if (seg_shift[h] === 1'b1) begin
      if (ctl_known[h][0] && lbist_ctl_tdo[h] !== ctl_shadow[h][0] && !ctl_error[h]) begin
        ctl_error[h] = 1'b1;
        fail($sformatf("companion of hub %0d: control segment out %b, model %b; captured word %010h expected",
                       h, lbist_ctl_tdo[h], ctl_shadow[h][0], ctl_expected[h]));
      end
      if (ctl_known[h][0]) bits_compared[h]++;
      ctl_shadow[h] = {seg_tdi[h], ctl_shadow[h][CTL_BITS-1:1]};
      ctl_known[h] = {1'b1, ctl_known[h][CTL_BITS-1:1]};
    end
    if (seg_update[h] === 1'b1) begin
      ctl_state_at_update[h] = lbist_ref[h].state;
      ctl_result[h] = lbist_ref[h].update(ctl_shadow[h], t);
      ctl_update_cycle[h] = t;
      ctl_updates[h]++;
      if (ctl_shadow[h][38:36] == LBM_OP_START_BIST && ctl_result[h] == LBM_RESULT_OK) begin
        run_start[h] = t;
        pin_misr[h] = '0;
        run_length[h] = lbist_ref[h].fields.length;
        run_masked[h] = {lbist_ref[h].fields.mask_hi, lbist_ref[h].fields.mask_lo};
        for (int i = lbist_chains(h); i < 64; i++) run_masked[h][i] = 1'b1;
        run_shifts[h].delete();
        run_pulses[h].delete();
      end
    end
  end
endfunction

always @(negedge clk1) lbist_watch(1, rst1_n);
always @(negedge clk2) lbist_watch(2, rst2_n);

// The control and run tasks are called from many places. Each call hands its arguments to one
// serving process, as the apb tasks do, so that the open simulator compiles each body once.
bit ctl_req = 1'b0;
int unsigned ctl_req_hub;
logic [CTL_BITS-1:0] ctl_req_word;
string ctl_req_what;
logic [CTL_BITS-1:0] ctl_req_captured;
bit ctl_req_ok;

task automatic lbist_ctl(int unsigned h, logic [CTL_BITS-1:0] word, string what,
                         output logic [CTL_BITS-1:0] captured, output bit ok);
  while (ctl_req) @(ctl_req);
  ctl_req_hub = h;
  ctl_req_word = word;
  ctl_req_what = what;
  ctl_req = 1'b1;
  while (ctl_req) @(ctl_req);
  captured = ctl_req_captured;
  ok = ctl_req_ok;
endtask

initial begin
  forever begin
    while (!ctl_req) @(ctl_req);
    serve_ctl(ctl_req_hub, ctl_req_word, ctl_req_what, ctl_req_captured, ctl_req_ok);
    ctl_req = 1'b0;
  end
end

// control words through packets: a load of one chunk, a commit of 40 bits with capture and a
// read of the captured chunk; the captured word is what the hub read from the segment, and the
// commit monitor has checked it against the model bit by bit
task automatic serve_ctl(int unsigned h, logic [CTL_BITS-1:0] word, string what,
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
  cfg.clear_slow_path();
  return cfg;
endfunction

function automatic void lbist_begin(int unsigned h, int unsigned length, int unsigned seed);
  lbist_follow_start(h, domain_draw(h, length, seed));
  domain_configure(h);
  if (h == 1) domain1.clear_counters();
  else domain2.clear_counters();
  note($sformatf("companion of hub %0d: %0d chains of up to %0d cells, table %0d", h,
                 lbist_chains(h), length, seed));
endfunction

// the domain wakes through its power controller, and the hub boots its memories meanwhile
task automatic domain_boot(int unsigned h);
  mem_boot(h, "boot for the companion");
endtask

task automatic domain_sleep(int unsigned h);
  mem_sleep(h);
endtask

// the domain saw no scan enable change on a clock edge, no clock outside test mode and no shift
// while held in reset
function automatic void check_domain_counters(int unsigned h, string what);
  int unsigned changes = (h == 1) ? domain1.scan_en_changes_clocked :
      domain2.scan_en_changes_clocked;
  int unsigned outside = (h == 1) ? domain1.clk_en_outside_test : domain2.clk_en_outside_test;
  int unsigned held = (h == 1) ? domain1.shifts_in_reset : domain2.shifts_in_reset;
  if (changes != 0 || outside != 0 || held != 0)
    fail($sformatf("%s: hub %0d domain saw %0d clocked scan enable changes, %0d clocks outside test mode, %0d shifts in reset",
                   what, h, changes, outside, held));
endfunction

// The wrap-up checks every segment of every hub in loops that the open simulator unrolls, so
// the tests hand it to a serving process.
bit wrap_req = 1'b0;
string wrap_what;
string wrap_state;

task automatic lbist_wrap_up(string what);
  while (wrap_req) @(wrap_req);
  wrap_what = what;
  wrap_state = process::self().get_randstate();
  wrap_req = 1'b1;
  while (wrap_req) @(wrap_req);
  process::self().set_randstate(wrap_state);
endtask

task automatic serve_lbist_wrap_up(string what);
  shift_wrap_up(what);
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS; h++) begin
    if (lbist_follow[h]) check_domain_counters(h, what);
    if (lbist_follow[h])
      note($sformatf("%s: companion of hub %0d took %0d control updates; %0d cycles of its pins, %0d power aborts and %0d captured bits compared with the model",
                     what, h, ctl_updates[h], pins_compared[h], aborts_checked[h],
                     bits_compared[h]));
  end
endtask


// fields of a logic bist run, written where they differ from what the companion holds

lbm_config_t lbist_written[NUM_HUBS];

function automatic lbm_config_t reset_fields();
  lbm_config_t fields;
  fields.seed = 1;
  fields.patterns = 1;
  fields.length = 32;
  fields.pulses = 2;
  fields.interval = 1;
  fields.settle = 1;
  fields.rate = 1;
  fields.warmup = 32;
  fields.mask_lo = '0;
  fields.mask_hi = '0;
  return fields;
endfunction

function automatic lbm_config_t run_fields(int unsigned patterns, int unsigned length,
                                           int unsigned pulses = 2, int unsigned interval = 1,
                                           int unsigned settle = 2, int unsigned rate = 1,
                                           logic [31:0] seed = 32'h1357_9bdf);
  lbm_config_t fields = reset_fields();
  fields.seed = seed;
  fields.patterns = patterns;
  fields.length = length;
  fields.pulses = pulses;
  fields.interval = interval;
  fields.settle = settle;
  fields.rate = rate;
  fields.mask_lo = '0;
  fields.mask_hi = '0;
  return fields;
endfunction


task automatic lbist_set_fields(int unsigned h, lbm_config_t fields);
  logic [CTL_BITS-1:0] captured;
  logic [7:0] status;
  lbm_config_t now = lbist_written[h];
  if (fields.seed != now.seed) lbist_write(h, LBM_FIELD_SEED, fields.seed, captured);
  if (fields.patterns != now.patterns)
    lbist_write(h, LBM_FIELD_PATTERNS, fields.patterns, captured);
  if (fields.length != now.length) lbist_write(h, LBM_FIELD_LENGTH, fields.length, captured);
  if (fields.pulses != now.pulses) lbist_write(h, LBM_FIELD_PULSES, fields.pulses, captured);
  if (fields.interval != now.interval)
    lbist_write(h, LBM_FIELD_INTERVAL, fields.interval, captured);
  if (fields.settle != now.settle) lbist_write(h, LBM_FIELD_SETTLE, fields.settle, captured);
  if (fields.rate != now.rate) lbist_write(h, LBM_FIELD_RATE, fields.rate, captured);
  if (fields.warmup != now.warmup) lbist_write(h, LBM_FIELD_WARMUP, fields.warmup, captured);
  if (fields.mask_lo != now.mask_lo) lbist_write(h, LBM_FIELD_MASK_LO, fields.mask_lo, captured);
  if (fields.mask_hi != now.mask_hi) lbist_write(h, LBM_FIELD_MASK_HI, fields.mask_hi, captured);
  lbist_written[h] = fields;
  lbist_status(h, status);
  if (status_result(status) != LBM_RESULT_OK && status_result(status) != LBM_RESULT_NONE)
    fail($sformatf("hub %0d companion: last field write gave %s", h,
                   lbist_result_name(status_result(status))));
endtask

// the specification's run time from the update cycle of START_BIST to the first cycle of DONE
function automatic longint run_time(lbm_config_t fields);
  longint p = fields.patterns;
  longint l = fields.length;
  return (p + 1) * (l - 1) * fields.rate +
      p * (2 * fields.settle + (fields.pulses - 1) * fields.interval + 5) + 5;
endfunction

// an undisturbed run of a fresh model on this description, for signatures to compare against
function automatic logic [31:0] predict_signature(int unsigned h,
                                                  sbr_domain_pkg::sbr_domain_cfg cfg,
                                                  lbm_config_t fields, output logic [31:0] unknown);
  lbm_lbist m = new(lbist_chains(h), cfg);
  logic [31:0] values[10] = '{fields.seed, fields.patterns, fields.length, fields.pulses,
                              fields.interval, fields.settle, fields.rate, fields.warmup,
                              fields.mask_lo, fields.mask_hi};
  longint t = 0;
  m.reset(t);
  m.set_awake(1'b1, t + 2);
  for (int f = 0; f < 10; f++) begin
    t += 64;
    if (f == LBM_FIELD_MASK_HI && lbist_chains(h) <= 32) continue;
    void'(m.update(ctl_word(LBM_OP_WRITE, f, values[f]), t));
  end
  m.run_bist(t + 64);
  unknown = m.signature_unknown;
  return m.signature;
endfunction

// a whole run: start, wait for its last chain shift, read the signature
task automatic lbist_start(int unsigned h, string what);
  logic [CTL_BITS-1:0] captured;
  lbist_op(h, LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, captured);
  if (ctl_result[h] != LBM_RESULT_OK || run_start[h] != ctl_update_cycle[h])
    fail($sformatf("%s: hub %0d companion did not take START_BIST (%s)", what, h,
                   lbist_result_name(ctl_result[h])));
endtask

task automatic wait_run_end(int unsigned h, lbm_config_t fields, string what);
  longint limit = 4 * run_time(fields) + 20_000;
  longint from = lbist_now[h];
  int unsigned shifts = (fields.patterns + 1) * fields.length;
  while (run_shifts[h].size() < shifts && lbist_now[h] - from < limit) @(posedge clk_ref);
  ref_cycles(16);
  if (run_shifts[h].size() != shifts)
    fail($sformatf("%s: hub %0d companion gave %0d chain shifts, expected %0d", what, h,
                   run_shifts[h].size(), shifts));
endtask

// chain shifts and capture pulses at the domain pins against the specification's schedule
function automatic longint check_schedule(int unsigned h, lbm_config_t fields, string what);
  longint c = 3;
  longint expect_shifts[$];
  longint expect_pulses[$];
  longint window = 2 * fields.settle + (fields.pulses - 1) * fields.interval + 5;
  for (int p = 0; p <= fields.patterns; p++) begin
    for (int k = 0; k < fields.length; k++) expect_shifts.push_back(c + k * fields.rate);
    if (p < fields.patterns) begin
      longint a = c + (fields.length - 1) * fields.rate + 1;
      for (int k = 0; k < fields.pulses; k++)
        expect_pulses.push_back(a + 1 + fields.settle + k * fields.interval);
    end
    c += (fields.length - 1) * fields.rate + window;
  end
  if (run_shifts[h] != expect_shifts) begin
    int unsigned k = 0;
    while (k < run_shifts[h].size() && k < expect_shifts.size() &&
           run_shifts[h][k] == expect_shifts[k])
      k++;
    fail($sformatf("%s: hub %0d chain shift %0d in cycle v + %0d, expected v + %0d (%0d shifts)", what,
                   h, k, (k < run_shifts[h].size()) ? run_shifts[h][k] : -1,
                   (k < expect_shifts.size()) ? expect_shifts[k] : -1, run_shifts[h].size()));
  end
  if (run_pulses[h] != expect_pulses) begin
    int unsigned k = 0;
    while (k < run_pulses[h].size() && k < expect_pulses.size() &&
           run_pulses[h][k] == expect_pulses[k])
      k++;
    fail($sformatf("%s: hub %0d capture pulse %0d in cycle v + %0d, expected v + %0d (%0d pulses)", what,
                   h, k, (k < run_pulses[h].size()) ? run_pulses[h][k] : -1,
                   (k < expect_pulses.size()) ? expect_pulses[k] : -1, run_pulses[h].size()));
  end
  return (run_shifts[h].size() > 0) ? run_shifts[h][$] + 2 : -1;
endfunction

// signature read through the control segment, against the model that followed the run
task automatic check_signature(int unsigned h, string what, output logic [31:0] signature);
  logic [7:0] status;
  lbist_read(h, LBM_FIELD_SIGNATURE, signature, status);
  if (lbist_ref[h].signature_unknown != 0) begin
    fail($sformatf("%s: hub %0d model signature has unknown bits %08h", what, h,
                   lbist_ref[h].signature_unknown));
  end else if (signature !== lbist_ref[h].signature) begin
    fail($sformatf("%s: hub %0d signature %08h, model %08h", what, h, signature,
                   lbist_ref[h].signature));
  end
  if (!$isunknown(pin_misr[h]) && signature !== pin_misr[h])
    fail($sformatf("%s: hub %0d signature %08h, %08h from the chain outputs at the domain pins",
                   what, h, signature, pin_misr[h]));
endtask

bit run_req = 1'b0;
int unsigned run_req_hub;
lbm_config_t run_req_fields;
string run_req_what;
logic [31:0] run_req_signature;
longint run_req_cycles;

task automatic lbist_run(int unsigned h, lbm_config_t fields, string what,
                         output logic [31:0] signature, output longint cycles);
  while (run_req) @(run_req);
  run_req_hub = h;
  run_req_fields = fields;
  run_req_what = what;
  run_req = 1'b1;
  while (run_req) @(run_req);
  signature = run_req_signature;
  cycles = run_req_cycles;
endtask

initial begin
  forever begin
    while (!run_req) @(run_req);
    serve_run(run_req_hub, run_req_fields, run_req_what, run_req_signature, run_req_cycles);
    run_req = 1'b0;
  end
end

// a run from its start to its signature, with the schedule checked; returns the signature
task automatic serve_run(int unsigned h, lbm_config_t fields, string what,
                         output logic [31:0] signature, output longint cycles);
  logic [7:0] status;
  logic [31:0] count;
  lbist_set_fields(h, fields);
  lbist_start(h, what);
  wait_run_end(h, fields, what);
  cycles = check_schedule(h, fields, what);
  if (cycles != run_time(fields))
    fail($sformatf("%s: hub %0d run took %0d cycles, specification %0d", what, h, cycles,
                   run_time(fields)));
  if (lbist_ref[h].run_cycles != run_time(fields))
    fail($sformatf("%s: hub %0d model run time %0d, specification %0d", what, h,
                   lbist_ref[h].run_cycles, run_time(fields)));
  check_signature(h, what, signature);
  lbist_read(h, LBM_FIELD_PATTERN_COUNT, count, status);
  expect_status(h, status, LBM_STATE_DONE, LBM_RESULT_OK, what);
  if (count != fields.patterns)
    fail($sformatf("%s: hub %0d PATTERN_COUNT %0d after the run, expected %0d", what, h, count,
                   fields.patterns));
  if (lbist_test_mode[h] !== 1'b1)
    fail($sformatf("%s: hub %0d test mode not held in DONE", what, h));
endtask

task automatic lbist_exit(int unsigned h, string what);
  logic [CTL_BITS-1:0] captured;
  logic [7:0] status;
  lbist_op(h, LBM_OP_EXIT, LBM_FIELD_STATUS, captured);
  lbist_status(h, status);
  expect_status(h, status, LBM_STATE_IDLE, LBM_RESULT_OK, what);
  if (h == 1 ? !domain1.held_reset : !domain2.held_reset)
    fail($sformatf("%s: hub %0d domain not held in reset after test mode fell", what, h));
endtask

function automatic bit domain_held(int unsigned h);
  return (h == 1) ? domain1.held_reset : domain2.held_reset;
endfunction

// a faulty cell whose effect reaches the signature, by trial on fresh models
function automatic bit find_fault(int unsigned h, lbm_config_t fields,
                                  sbr_domain_pkg::fault_e kind, int unsigned extra,
                                  output int unsigned chain, output int unsigned position,
                                  output logic [31:0] good, output logic [31:0] faulty);
  sbr_domain_pkg::sbr_domain_cfg cfg = domain_cfg[h];
  logic [31:0] unknown;
  good = predict_signature(h, cfg, fields, unknown);
  for (int k = 0; k < 24; k++) begin
    chain = (k * 13 + 3) % lbist_chains(h);
    position = (k * 5 + 1) % cfg.get_length(chain);
    cfg.set_fault(chain, position, kind, extra);
    faulty = predict_signature(h, cfg, fields, unknown);
    cfg.clear_faults();
    if (faulty != good && unknown == 0) return 1'b1;
  end
  return 1'b0;
endfunction

// tests

// one control word whose capture must show the value of the field named before and the
// state and result the op before left
task automatic ctl_expect(int unsigned h, int unsigned op, int unsigned field, logic [31:0] value,
                          logic [31:0] expect_value, int unsigned expect_state,
                          int unsigned expect_result, string what);
  logic [CTL_BITS-1:0] captured;
  lbist_ctl_checked(h, ctl_word(op, field, value), what, captured);
  if (captured[31:0] !== expect_value)
    fail($sformatf("%s: hub %0d companion captured %08h, expected %08h", what, h, captured[31:0],
                   expect_value));
  expect_status(h, captured[CTL_BITS-1:32], expect_state, expect_result, what);
endtask

// reset values, writes read back, refused values, absent and read-only fields, unassigned ops
task automatic test_lbist_fields();
  logic [31:0] reset_value[16] = '{1, 1, 32, 2, 1, 1, 1, 32, 0, 0, 0, 0, 0, 0, 0, 0};
  mem_setup();
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS; h++) lbist_begin(h, 16, h);

  // asleep: reset values, and a write refused
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS && !failed; h++) begin
    ctl_expect(h, LBM_OP_NOP, 0, 0, reset_value[LBM_FIELD_SEED], LBM_STATE_IDLE, LBM_RESULT_NONE,
               "first capture after reset");
    for (int f = 1; f < 16; f++)
      ctl_expect(h, LBM_OP_NOP, f, 0, reset_value[f - 1], LBM_STATE_IDLE, LBM_RESULT_NONE,
                 $sformatf("reset value of field %0d", f - 1));
    ctl_expect(h, LBM_OP_WRITE, LBM_FIELD_PATTERNS, 7, reset_value[15], LBM_STATE_IDLE,
               LBM_RESULT_NONE, "reset value of field 15");
    ctl_expect(h, LBM_OP_NOP, LBM_FIELD_PATTERNS, 0, 1, LBM_STATE_IDLE, LBM_RESULT_NO_POWER,
               "write while asleep");
  end
  fork
    domain_boot(1);
    domain_boot(2);
  join

  // legal and illegal values of every writable field
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS && !failed; h++) begin
    logic [31:0] legal[10] = '{32'hdead_beef, 65_535, 4096, 4, 8, 7, 8, 255, 32'h8000_0001,
                               32'h0000_0080};
    logic [31:0] illegal[10] = '{0, 0, 4097, 5, 3, 8, 5, 256, 0, 32'h0000_0100};
    int unsigned high_field = (lbist_chains(h) > 32) ? 10 : 9;
    int unsigned last_result = LBM_RESULT_NO_POWER;
    logic [31:0] last_value = 1;
    for (int f = 0; f < high_field; f++) begin
      ctl_expect(h, LBM_OP_WRITE, f, legal[f], last_value, LBM_STATE_IDLE, last_result,
                 $sformatf("write of %08h to field %0d", legal[f], f));
      last_value  = legal[f];
      last_result = LBM_RESULT_OK;
      if (f == LBM_FIELD_MASK_LO) continue;
      ctl_expect(h, LBM_OP_WRITE, f, illegal[f], last_value, LBM_STATE_IDLE, last_result,
                 $sformatf("write of %08h to field %0d", illegal[f], f));
      last_result = LBM_RESULT_RANGE;
    end
    ctl_expect(h, LBM_OP_WRITE, LBM_FIELD_PATTERNS, 1, last_value, LBM_STATE_IDLE, last_result,
               "the field written last");
    ctl_expect(h, LBM_OP_WRITE, LBM_FIELD_LENGTH, 1, 1, LBM_STATE_IDLE, LBM_RESULT_OK,
               "PATTERNS of 1");
    ctl_expect(h, LBM_OP_WRITE, LBM_FIELD_SETTLE, 0, 1, LBM_STATE_IDLE, LBM_RESULT_OK,
               "LENGTH of 1");
    ctl_expect(h, LBM_OP_WRITE, LBM_FIELD_WARMUP, 0, 0, LBM_STATE_IDLE, LBM_RESULT_OK,
               "SETTLE of 0");
    ctl_expect(h, LBM_OP_WRITE, LBM_FIELD_PATTERNS, 32'h0001_0000, 0, LBM_STATE_IDLE,
               LBM_RESULT_OK, "WARMUP of 0");
    // read-only and absent fields, written and read back
    begin
      logic [31:0] previous = 1;
      string what = "PATTERNS of 65,536";
      for (int f = high_field; f < 16; f++) begin
        ctl_expect(h, LBM_OP_WRITE, f, 1, previous, LBM_STATE_IDLE, LBM_RESULT_RANGE, what);
        // STATUS holds the status byte in its low bits
        previous = (f == LBM_FIELD_STATUS) ?
            {24'h0, 1'b0, 4'(LBM_RESULT_RANGE), 3'(LBM_STATE_IDLE)} : 32'h0;
        what = $sformatf("write to field %0d", f);
      end
      // unassigned ops, then STOP and EXIT outside a run
      ctl_expect(h, 6, LBM_FIELD_STATUS, 0, previous, LBM_STATE_IDLE, LBM_RESULT_RANGE, what);
    end
    ctl_expect(h, 7, LBM_FIELD_STATUS, 0, {24'h0, 1'b0, 4'(LBM_RESULT_BAD_OP), 3'(LBM_STATE_IDLE)},
               LBM_STATE_IDLE, LBM_RESULT_BAD_OP, "op 6");
    ctl_expect(h, LBM_OP_STOP, LBM_FIELD_STATUS, 0,
               {24'h0, 1'b0, 4'(LBM_RESULT_BAD_OP), 3'(LBM_STATE_IDLE)}, LBM_STATE_IDLE,
               LBM_RESULT_BAD_OP, "op 7");
    ctl_expect(h, LBM_OP_EXIT, LBM_FIELD_STATUS, 0,
               {24'h0, 1'b0, 4'(LBM_RESULT_OK), 3'(LBM_STATE_IDLE)}, LBM_STATE_IDLE, LBM_RESULT_OK,
               "STOP in IDLE");
    ctl_expect(h, LBM_OP_NOP, LBM_FIELD_SEED, 0,
               {24'h0, 1'b0, 4'(LBM_RESULT_OK), 3'(LBM_STATE_IDLE)}, LBM_STATE_IDLE, LBM_RESULT_OK,
               "EXIT in IDLE");
    if (lbist_test_mode[h] !== 1'b0) fail($sformatf("hub %0d test mode after EXIT in IDLE", h));
  end
  lbist_wrap_up("fields");
endtask

// no fault: the signature of every companion equals the model's, on the specification's schedule
task automatic test_lbist_signature();
  logic [31:0] signature[NUM_HUBS];
  longint cycles;
  mem_setup();
  fork
    domain_boot(1);
    domain_boot(2);
  join
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS; h++) begin
    lbist_begin(h, 24, 10 + h);
    lbist_written[h] = reset_fields();
  end
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS && !failed; h++) begin
    lbm_config_t fields = run_fields(6, 24, 2, 1, 2, 1, 32'h0bad_cafe + h);
    logic [31:0] unknown;
    logic [31:0] predicted = predict_signature(h, domain_cfg[h], fields, unknown);
    lbist_run(h, fields, $sformatf("hub %0d run", h), signature[h], cycles);
    if (signature[h] !== predicted)
      fail($sformatf("hub %0d signature %08h, fresh model %08h", h, signature[h], predicted));
    note($sformatf("hub %0d: signature %08h after %0d patterns of %0d shifts", h, signature[h],
                   fields.patterns, fields.length));
    lbist_exit(h, $sformatf("hub %0d", h));
  end
  lbist_wrap_up("signature");
endtask

// a stuck-at and a slow-to-rise fault each give the model's faulty signature on both companions
task automatic test_lbist_faults();
  mem_setup();
  fork
    domain_boot(1);
    domain_boot(2);
  join
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS; h++) begin
    lbist_begin(h, 20, 20 + h);
    lbist_written[h] = reset_fields();
  end
  for (int h = FIRST_LBIST_HUB; h < NUM_HUBS && !failed; h++) begin
    lbm_config_t fields = run_fields(8, 20, 2, 1, 2, 1, 32'h2468_ace1 + h);
    sbr_domain_pkg::fault_e kinds[2] = '{(h == 1) ? sbr_domain_pkg::FAULT_SA0 :
                                         sbr_domain_pkg::FAULT_SA1, sbr_domain_pkg::FAULT_STR};
    logic [31:0] good_run;
    longint cycles;
    lbist_run(h, fields, $sformatf("hub %0d without a fault", h), good_run, cycles);
    foreach (kinds[i]) begin
      int unsigned chain;
      int unsigned position;
      logic [31:0] good;
      logic [31:0] faulty;
      logic [31:0] signature;
      string what = $sformatf("hub %0d %s", h, kinds[i].name());
      if (!find_fault(h, fields, kinds[i], 1, chain, position, good, faulty)) begin
        fail($sformatf("%s: no cell found whose fault the model sees in the signature", what));
        continue;
      end
      if (good !== good_run) fail($sformatf("%s: run without a fault %08h, fresh model %08h", what,
                                           good_run, good));
      domain_cfg[h].set_fault(chain, position, kinds[i], 1);
      domain_configure(h);
      lbist_run(h, fields, $sformatf("%s on chain %0d cell %0d", what, chain, position), signature,
                cycles);
      if (signature === good_run)
        fail($sformatf("%s: signature %08h unchanged by the fault", what, signature));
      if (signature !== faulty)
        fail($sformatf("%s: signature %08h, fresh model %08h", what, signature, faulty));
      note($sformatf("%s on chain %0d cell %0d: signature %08h, without the fault %08h", what,
                     chain, position, signature, good_run));
      domain_cfg[h].clear_faults();
      domain_configure(h);
    end
  end
  lbist_wrap_up("faults");
endtask

// a slow-to-rise fault is caught with two capture pulses and missed with one
task automatic test_lbist_delay_pulses();
  localparam int unsigned HUB = 1;
  int unsigned chain;
  int unsigned position;
  logic [31:0] good;
  logic [31:0] faulty;
  logic [31:0] unknown;
  logic [31:0] signature;
  longint cycles;
  lbm_config_t two = run_fields(8, 20, 2, 1, 2, 1, 32'h7531_fdb9);
  lbm_config_t one = run_fields(8, 20, 1, 1, 2, 1, 32'h7531_fdb9);
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 20, 31);
  lbist_written[HUB] = reset_fields();
  if (!find_fault(HUB, two, sbr_domain_pkg::FAULT_STR, 1, chain, position, good, faulty)) begin
    fail("delay: no slow-to-rise cell found that two pulses catch");
    return;
  end
  domain_cfg[HUB].set_fault(chain, position, sbr_domain_pkg::FAULT_STR, 1);
  domain_configure(HUB);
  note($sformatf("delay: slow-to-rise on chain %0d cell %0d", chain, position));
  lbist_run(HUB, two, "delay fault, two pulses", signature, cycles);
  if (signature === good) fail($sformatf("delay: two pulses missed the fault (%08h)", signature));
  domain_cfg[HUB].clear_faults();
  good = predict_signature(HUB, domain_cfg[HUB], one, unknown);
  domain_cfg[HUB].set_fault(chain, position, sbr_domain_pkg::FAULT_STR, 1);
  lbist_run(HUB, one, "delay fault, one pulse", signature, cycles);
  if (signature !== good)
    fail($sformatf("delay: one pulse gave %08h, the good signature with one pulse is %08h",
                   signature, good));
  lbist_wrap_up("delay pulses");
endtask

// every shift rate gives the same signature, and the run time grows with the rate as specified
task automatic test_lbist_rates();
  localparam int unsigned HUB = 1;
  int unsigned rates[4] = '{1, 2, 4, 8};
  logic [31:0] first;
  longint base;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 16, 41);
  lbist_written[HUB] = reset_fields();
  foreach (rates[i]) begin
    lbm_config_t fields = run_fields(5, 16, 2, 1, 2, rates[i], 32'h0f0f_1234);
    logic [31:0] signature;
    longint cycles;
    lbist_run(HUB, fields, $sformatf("rate %0d", rates[i]), signature, cycles);
    if (i == 0) begin
      first = signature;
      base  = cycles;
    end else begin
      if (signature !== first)
        fail($sformatf("rate %0d: signature %08h, at rate 1 %08h", rates[i], signature, first));
      if (cycles - base != longint'(fields.patterns + 1) * (fields.length - 1) * (rates[i] - 1))
        fail($sformatf("rate %0d: %0d cycles, %0d at rate 1", rates[i], cycles, base));
    end
    $display("lbist rate: hub %0d, P %0d, L %0d, R %0d: %0d cycles, formula %0d, signature %08h",
             HUB, fields.patterns, fields.length, rates[i], cycles, run_time(fields), signature);
  end
  lbist_wrap_up("rates");
endtask

// LB1: a two-cycle path passes at interval 2 and fails at interval 1; a one-cycle path with a
// delay fault is still caught at interval 2
task automatic test_lbist_lb1();
  localparam int unsigned HUB = 2;
  lbm_config_t fast = run_fields(8, 20, 2, 1, 2, 1, 32'h5a5a_0f0f);
  lbm_config_t slow = run_fields(8, 20, 2, 2, 2, 1, 32'h5a5a_0f0f);
  logic [31:0] unknown;
  logic [31:0] signature;
  longint cycles;
  int unsigned found = 0;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 20, 51);
  lbist_written[HUB] = reset_fields();

  // a two-cycle path that interval 1 gets wrong
  for (int k = 0; k < 32 && found == 0; k++) begin
    int unsigned chain = (k * 11 + 2) % lbist_chains(HUB);
    int unsigned position = (k * 3) % domain_cfg[HUB].get_length(chain);
    logic [31:0] good = predict_signature(HUB, domain_cfg[HUB], fast, unknown);
    logic [31:0] bad;
    domain_cfg[HUB].set_slow_path(chain, position, 0);
    bad = predict_signature(HUB, domain_cfg[HUB], fast, unknown);
    if (bad != good && unknown == 0) found = 1;
    else domain_cfg[HUB].clear_slow_path();
  end
  if (found == 0) begin
    fail("lb1: no two-cycle path found that interval 1 gets wrong");
    return;
  end
  domain_configure(HUB);
  note($sformatf("lb1: two-cycle path into chain %0d cell %0d", domain_cfg[HUB].slow_chain,
                 domain_cfg[HUB].slow_cell));

  // interval 2 passes: the signature of a domain whose paths all settle in one cycle
  begin
    logic [31:0] good;
    domain_cfg[HUB].has_slow_path = 1'b0;
    good = predict_signature(HUB, domain_cfg[HUB], slow, unknown);
    domain_cfg[HUB].has_slow_path = 1'b1;
    lbist_run(HUB, slow, "lb1 interval 2", signature, cycles);
    if (signature !== good)
      fail($sformatf("lb1: interval 2 gave %08h, good signature %08h", signature, good));
  end

  // interval 1 fails
  begin
    logic [31:0] good;
    domain_cfg[HUB].has_slow_path = 1'b0;
    good = predict_signature(HUB, domain_cfg[HUB], fast, unknown);
    domain_cfg[HUB].has_slow_path = 1'b1;
    lbist_run(HUB, fast, "lb1 interval 1", signature, cycles);
    if (signature === good)
      fail($sformatf("lb1: interval 1 gave the good signature %08h", signature));
  end

  // a delay fault on a one-cycle path, caught at interval 2
  begin
    int unsigned chain;
    int unsigned position;
    logic [31:0] good;
    logic [31:0] faulty;
    if (!find_fault(HUB, slow, sbr_domain_pkg::FAULT_STR, 2, chain, position, good, faulty)) begin
      fail("lb1: no slow-to-rise cell found that interval 2 catches");
    end else begin
      domain_cfg[HUB].set_fault(chain, position, sbr_domain_pkg::FAULT_STR, 2);
      domain_configure(HUB);
      lbist_run(HUB, slow, "lb1 delay fault at interval 2", signature, cycles);
      if (signature === good)
        fail($sformatf("lb1: delay fault on chain %0d cell %0d missed at interval 2", chain, position));
    end
  end
  lbist_wrap_up("lb1");
endtask

// cells outside the chain take none of its cells as a source, so that masking the chain keeps
// an unknown value in it out of the signature
function automatic void isolate_chain(sbr_domain_pkg::sbr_domain_cfg cfg, int unsigned chain);
  for (int c = 0; c < cfg.num_chains; c++) begin
    if (c == chain) continue;
    for (int q = 0; q < cfg.get_length(c); q++) begin
      int unsigned y = cfg.index(c, q);
      int unsigned source_chain[3];
      int unsigned source_position[3];
      bit moved = 1'b0;
      for (int k = 0; k < 3; k++) begin
        int unsigned s = cfg.source_of(y, k);
        source_chain[k] = cfg.chain_of(s);
        source_position[k] = s - cfg.offset[source_chain[k]];
        if (k < cfg.sources[y] && source_chain[k] == chain) begin
          source_chain[k] = c;
          source_position[k] = q;
          moved = 1'b1;
        end
      end
      if (moved) cfg.set_function(c, q, cfg.func[y], source_chain, source_position, cfg.sources[y]);
    end
  end
endfunction

// LB4: an unknown source above chain 31 of the 40-chain companion, masked through MASK_HI
task automatic test_lbist_mask_hi();
  localparam int unsigned HUB = 2;
  localparam int unsigned CHAIN = 35;
  lbm_config_t fields = run_fields(6, 16, 2, 1, 2, 1, 32'h3c3c_a5a5);
  logic [31:0] signature;
  logic [7:0] status;
  longint cycles;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 16, 61);
  lbist_written[HUB] = reset_fields();
  isolate_chain(domain_cfg[HUB], CHAIN);
  domain_cfg[HUB].set_fault(CHAIN, domain_cfg[HUB].get_length(CHAIN) / 2, sbr_domain_pkg::FAULT_X);
  domain_configure(HUB);

  // unmasked, the model declares the signature unknown and nothing is compared
  lbist_set_fields(HUB, fields);
  lbist_start(HUB, "lb4 unmasked");
  wait_run_end(HUB, fields, "lb4 unmasked");
  void'(check_schedule(HUB, fields, "lb4 unmasked"));
  lbist_read(HUB, LBM_FIELD_SIGNATURE, signature, status);
  expect_status(HUB, status, LBM_STATE_DONE, LBM_RESULT_OK, "lb4 unmasked");
  if (lbist_ref[HUB].signature_unknown == 0)
    fail("lb4: the model claims a known signature with an unknown source unmasked");
  else
    note($sformatf("lb4 unmasked: signature %08h read, model unknown in bits %08h, not compared",
                   signature, lbist_ref[HUB].signature_unknown));

  // masked through MASK_HI
  fields.mask_hi = 32'(1) << (CHAIN - 32);
  lbist_run(HUB, fields, "lb4 masked", signature, cycles);
  note($sformatf("lb4 masked: signature %08h", signature));
  lbist_wrap_up("lb4");
endtask

// STATUS and PATTERN_COUNT read during a run leave its signature alone
task automatic test_lbist_status_run();
  localparam int unsigned HUB = 2;
  lbm_config_t fields = run_fields(1000, 24, 2, 1, 2, 8, 32'h1111_2222);
  logic [31:0] predicted;
  logic [31:0] unknown;
  logic [31:0] signature;
  logic [31:0] count;
  logic [31:0] last_count = 0;
  logic [7:0] status;
  longint cycles;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 24, 71);
  lbist_written[HUB] = reset_fields();
  predicted = predict_signature(HUB, domain_cfg[HUB], fields, unknown);
  lbist_set_fields(HUB, fields);
  lbist_start(HUB, "status run");
  for (int k = 0; k < 3; k++) begin
    lbist_status(HUB, status);
    if (status_state(status) != LBM_STATE_BIST && status_state(status) != LBM_STATE_WINDOW)
      fail($sformatf("status run: companion %s during the run",
                     lbist_state_name(status_state(status))));
    lbist_read(HUB, LBM_FIELD_PATTERN_COUNT, count, status);
    note($sformatf("status run: PATTERN_COUNT %0d, %s", count, lbist_state_name(status_state(status))));
    if (count < last_count || count > fields.patterns)
      fail($sformatf("status run: PATTERN_COUNT %0d after %0d", count, last_count));
    last_count = count;
  end
  if (last_count == 0 || last_count >= fields.patterns)
    fail($sformatf("status run: the reads did not fall inside the run (count %0d)", last_count));
  wait_run_end(HUB, fields, "status run");
  cycles = check_schedule(HUB, fields, "status run");
  if (cycles != run_time(fields))
    fail($sformatf("status run: %0d cycles, specification %0d", cycles, run_time(fields)));
  check_signature(HUB, "status run", signature);
  if (signature !== predicted)
    fail($sformatf("status run: signature %08h, undisturbed run of the model %08h", signature,
                   predicted));
  lbist_wrap_up("status run");
endtask

// STOP in mid-shift and in mid-window, then EXIT in mid-run
task automatic stop_case(int unsigned h, lbm_config_t fields, int unsigned want_state, string what);
  logic [CTL_BITS-1:0] captured;
  logic [31:0] signature;
  logic [31:0] count;
  logic [7:0] status;
  int unsigned shifts;
  for (int attempt = 0; attempt < 6; attempt++) begin
    lbist_set_fields(h, fields);
    lbist_start(h, what);
    ref_cycles(200 + 97 * attempt);
    lbist_op(h, LBM_OP_STOP, LBM_FIELD_SIGNATURE, captured);
    if (ctl_state_at_update[h] == want_state) break;
    note($sformatf("%s: STOP met %s, again", what, lbist_state_name(ctl_state_at_update[h])));
  end
  if (ctl_state_at_update[h] != want_state) begin
    fail($sformatf("%s: STOP never met %s", what, lbist_state_name(want_state)));
    return;
  end
  shifts = run_shifts[h].size();
  lbist_read(h, LBM_FIELD_PATTERN_COUNT, count, status);
  expect_status(h, status, LBM_STATE_STOPPED, LBM_RESULT_OK, what);
  if (run_shifts[h].size() != shifts || run_shifts[h][$] > ctl_update_cycle[h] - run_start[h])
    fail($sformatf("%s: chain shifts after the STOP", what));
  if (run_pulses[h].size() > 0 && run_pulses[h][$] > ctl_update_cycle[h] - run_start[h])
    fail($sformatf("%s: capture pulse after the STOP", what));
  if (lbist_test_mode[h] !== 1'b1) fail($sformatf("%s: test mode not held after STOP", what));
  check_signature(h, what, signature);
  note($sformatf("%s: STOP %0d cycles into the run, %0d chain shifts, PATTERN_COUNT %0d, signature %08h",
                 what, ctl_update_cycle[h] - run_start[h], shifts, count, signature));
endtask

task automatic test_lbist_stop();
  localparam int unsigned HUB = 1;
  logic [CTL_BITS-1:0] captured;
  logic [7:0] status;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 48, 81);
  lbist_written[HUB] = reset_fields();
  // long shift groups, then long windows
  stop_case(HUB, run_fields(400, 48, 2, 1, 1, 8, 32'h0000_beef), LBM_STATE_BIST, "stop mid-shift");
  stop_case(HUB, run_fields(4000, 4, 4, 8, 7, 1, 32'h0000_feed), LBM_STATE_WINDOW,
            "stop mid-window");
  // EXIT in mid-run drops test mode and holds the domain in reset
  lbist_set_fields(HUB, run_fields(400, 48, 2, 1, 1, 8, 32'h0000_face));
  lbist_start(HUB, "exit");
  ref_cycles(500);
  lbist_exit(HUB, "exit in mid-run");
  if (run_shifts[HUB].size() > 0 && run_shifts[HUB][$] > ctl_update_cycle[HUB] - run_start[HUB])
    fail("exit: chain shifts after EXIT");
  lbist_wrap_up("stop");
endtask

// refusals: starts and writes while asleep, while running, and START_SCAN past 4,096 bits
task automatic test_lbist_refusals();
  localparam int unsigned HUB = 2;
  logic [CTL_BITS-1:0] captured;
  logic [31:0] value;
  logic [31:0] signature;
  logic [7:0] status;
  lbm_config_t fields = run_fields(1000, 24, 2, 1, 2, 8, 32'h4242_4242);
  mem_setup();
  lbist_begin(HUB, 24, 91);
  lbist_written[HUB] = reset_fields();

  // asleep
  lbist_op(HUB, LBM_OP_START_BIST, LBM_FIELD_STATUS, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, LBM_STATE_IDLE, LBM_RESULT_NO_POWER, "START_BIST asleep");
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, LBM_STATE_IDLE, LBM_RESULT_NO_POWER, "START_SCAN asleep");
  if (lbist_test_mode[HUB] !== 1'b0) fail("refusals: test mode after a start while asleep");
  domain_boot(HUB);

  // START_SCAN past the commit limit, then at it
  lbist_write(HUB, LBM_FIELD_LENGTH, 4096 - 32 - LBM_DEPTH + 1, captured);
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, LBM_STATE_IDLE, LBM_RESULT_LENGTH, "START_SCAN with W + L + D 4,097");
  lbist_write(HUB, LBM_FIELD_LENGTH, 4096, captured);
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, LBM_STATE_IDLE, LBM_RESULT_LENGTH, "START_SCAN with L 4,096");
  lbist_write(HUB, LBM_FIELD_LENGTH, 4096 - 32 - LBM_DEPTH, captured);
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_STATUS, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, LBM_STATE_SCAN, LBM_RESULT_OK, "START_SCAN with W + L + D 4,096");
  lbist_op(HUB, LBM_OP_STOP, LBM_FIELD_STATUS, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, LBM_STATE_STOPPED, LBM_RESULT_OK, "STOP of compressed mode");
  lbist_written[HUB].length = 4096 - 32 - LBM_DEPTH;

  // while running
  lbist_set_fields(HUB, fields);
  lbist_start(HUB, "refusals");
  lbist_op(HUB, LBM_OP_START_BIST, LBM_FIELD_STATUS, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, status_state(status) == LBM_STATE_WINDOW ? LBM_STATE_WINDOW :
                LBM_STATE_BIST, LBM_RESULT_BUSY, "START_BIST while running");
  lbist_write(HUB, LBM_FIELD_PATTERNS, 3, captured);
  lbist_status(HUB, status);
  expect_status(HUB, status, status_state(status) == LBM_STATE_WINDOW ? LBM_STATE_WINDOW :
                LBM_STATE_BIST, LBM_RESULT_BUSY, "WRITE while running");
  lbist_op(HUB, LBM_OP_START_SCAN, LBM_FIELD_PATTERNS, captured);
  lbist_read(HUB, LBM_FIELD_PATTERNS, value, status);
  expect_status(HUB, status, status_state(status) == LBM_STATE_WINDOW ? LBM_STATE_WINDOW :
                LBM_STATE_BIST, LBM_RESULT_BUSY, "START_SCAN while running");
  if (value !== fields.patterns)
    fail($sformatf("refusals: PATTERNS %0d after a refused write", value));
  wait_run_end(HUB, fields, "refusals");
  void'(check_schedule(HUB, fields, "refusals"));
  check_signature(HUB, "refusals", signature);
  lbist_wrap_up("refusals");
endtask

// power-off request and power-good drop, in mid-shift and in mid-window
task automatic power_case(int unsigned h, bit by_good, bit in_window, string what);
  lbm_config_t fields = run_fields(2000, 24, 4, 8, 7, 4, 32'h600d_0000 + 2 * by_good + in_window);
  logic [31:0] signature;
  logic [31:0] count;
  logic [7:0] status;
  int unsigned checked = aborts_checked[h];
  int unsigned waited = 0;
  domain_boot(h);
  lbist_set_fields(h, fields);
  lbist_start(h, what);
  // a few patterns in, then the cycle the run is in the wanted part
  while (run_pulses[h].size() < 8 && waited < 200_000) begin
    @(posedge clk_ref);
    waited++;
  end
  if (in_window) while (lbist_scan_en[h] !== 1'b0) @(posedge clk_ref);
  else
    while (!(lbist_scan_en[h] === 1'b1 && run_shifts[h].size() % fields.length > 4))
      @(posedge clk_ref);
  if (by_good) drive_power(h, 1'b0);
  else if (h == 1) power1.set_wake(1'b0);
  else power2.set_wake(1'b0);
  if (in_window ? lbist_scan_en[h] !== 1'b0 : lbist_scan_en[h] !== 1'b1)
    fail($sformatf("%s: the power input fell outside the wanted part of the run", what));
  ref_cycles(4 * ABORT_CYCLES_BOUND);
  note($sformatf("%s: power input fell %0d cycles into the run, %s", what,
                 wake_fall_cycle[h] - run_start[h],
                 in_window ? "in a window" : "in a shift group"));
  if (aborts_checked[h] != checked + 1)
    fail($sformatf("%s: no abort of test mode in cycle %0d", what, abort_cycle[h]));
  model_step(STEP_OFF, h);
  check_mem_errors(h);
  if (by_good) begin
    if (h == 1) power1.set_wake(1'b0);
    else power2.set_wake(1'b0);
    ref_cycles(16);
    drive_power(h, 1'b1);
  end
  lbist_read(h, LBM_FIELD_PATTERN_COUNT, count, status);
  expect_status(h, status, LBM_STATE_ABORTED, LBM_RESULT_OK, what);
  if (!domain_held(h)) fail($sformatf("%s: domain not held in reset after the abort", what));
  lbist_read(h, LBM_FIELD_SIGNATURE, signature, status);
  if (signature !== pin_misr[h])
    fail($sformatf("%s: SIGNATURE %08h, %08h from the chain shifts that reached the domain", what,
                   signature, pin_misr[h]));
  note($sformatf("%s: PATTERN_COUNT %0d and SIGNATURE %08h held, test mode fell %0d cycles after the power input",
                 what, count, signature, abort_latency[h]));
endtask

task automatic test_lbist_power_off();
  localparam int unsigned HUB = 2;
  logic [31:0] signature;
  logic [31:0] value;
  logic [7:0] status;
  longint cycles;
  int unsigned checked;
  mem_setup();
  lbist_begin(HUB, 24, 101);
  lbist_written[HUB] = reset_fields();

  // a fall in IDLE changes nothing
  domain_boot(HUB);
  lbist_write(HUB, LBM_FIELD_PATTERNS, 5, signature);
  domain_sleep(HUB);
  lbist_read(HUB, LBM_FIELD_PATTERNS, value, status);
  expect_status(HUB, status, LBM_STATE_IDLE, LBM_RESULT_OK, "power-off request in IDLE");
  if (value !== 32'd5) fail($sformatf("power-off in IDLE: PATTERNS %0d, written 5", value));
  lbist_written[HUB].patterns = 5;

  // a fall in DONE, test mode still held, aborts
  domain_boot(HUB);
  lbist_run(HUB, run_fields(3, 24, 2, 1, 2, 1, 32'h0d0e_0001), "run before a power-off in DONE",
            signature, cycles);
  checked = aborts_checked[HUB];
  domain_sleep(HUB);
  lbist_read(HUB, LBM_FIELD_SIGNATURE, value, status);
  expect_status(HUB, status, LBM_STATE_ABORTED, LBM_RESULT_OK, "power-off request in DONE");
  if (value !== signature)
    fail($sformatf("power-off in DONE: SIGNATURE %08h, before %08h", value, signature));
  if (aborts_checked[HUB] != checked + 1)
    fail($sformatf("power-off in DONE: no abort of test mode in cycle %0d", abort_cycle[HUB]));

  power_case(HUB, 1'b0, 1'b0, "power-off request in mid-shift");
  power_case(HUB, 1'b0, 1'b1, "power-off request in mid-window");
  power_case(HUB, 1'b1, 1'b0, "power good drop in mid-shift");
  power_case(HUB, 1'b1, 1'b1, "power good drop in mid-window");
  lbist_wrap_up("power-off");
endtask

// LB2: a reset of the hub with its companion in mid-run
task automatic test_lbist_reset();
  localparam int unsigned HUB = 2;
  lbm_config_t fields = run_fields(200, 24, 2, 1, 2, 4, 32'h0ddb_a11);
  logic [31:0] signature;
  logic [31:0] value;
  logic [7:0] status;
  longint cycles;
  bit ok;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 24, 111);
  lbist_written[HUB] = reset_fields();
  lbist_set_fields(HUB, fields);
  lbist_start(HUB, "reset");
  while (run_shifts[HUB].size() < 3 * fields.length) @(posedge clk_ref);

  reset_hub_begin(HUB);
  repeat (NEIGHBOUR_RESET_CYCLES) hub_edge(HUB);
  if (!domain_held(HUB)) fail("reset: domain not held in reset during the hub reset");
  reset_hub_end(HUB);
  mem_reset_view(HUB);
  power_rerun_start(HUB);
  predict_boot_step(HUB);
  model_step(STEP_STARTED, HUB);
  wait_links_after_reset(HUB, ok);
  power_wait_ready(HUB, 3 * boot_bound(HUB), ok);
  if (!ok) fail("reset: no memory ready after the reset");
  else check_completed(HUB, "boot after a reset during logic bist");
  if (!domain_held(HUB)) fail("reset: domain let out of reset before its next wake");
  for (int c = 0; c < lbist_chains(HUB); c++) begin
    if (domain2.get_chain(c) !== '0) begin
      fail($sformatf("reset: chain %0d of the held domain holds %h", c, domain2.get_chain(c)));
      break;
    end
  end

  // the companion is back at its reset values
  lbist_written[HUB] = reset_fields();
  lbist_read(HUB, LBM_FIELD_PATTERNS, value, status);
  expect_status(HUB, status, LBM_STATE_IDLE, LBM_RESULT_NONE, "after the reset");
  if (value !== 32'd1) fail($sformatf("reset: PATTERNS %0d after the reset", value));

  // the next wake releases the domain and a run from the start passes
  domain_sleep(HUB);
  domain_boot(HUB);
  if (domain_held(HUB)) fail("reset: domain still held after its next wake");
  lbist_run(HUB, fields, "run after the reset", signature, cycles);
  lbist_wrap_up("reset");
endtask

// runs at the limits of the fields: one shift per group, one pulse with no settle, the slowest
// window and rate, a chain length above every chain, masked chains; STOP in DONE changes nothing
task automatic test_lbist_limits();
  localparam int unsigned HUB = 1;
  logic [31:0] signature;
  logic [31:0] value;
  logic [7:0] status;
  logic [CTL_BITS-1:0] captured;
  longint cycles;
  lbm_config_t fields;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 1, 131);
  lbist_written[HUB] = reset_fields();
  lbist_run(HUB, run_fields(1, 1, 1, 1, 0, 1, 32'h0000_0001), "P 1, L 1, N 1, S 0", signature,
            cycles);
  lbist_run(HUB, run_fields(2, 1, 4, 8, 7, 8, 32'hffff_ffff), "L 1, N 4, I 8, S 7, R 8", signature,
            cycles);
  domain_cfg[HUB] = domain_draw(HUB, 8, 132);
  domain_configure(HUB);
  lbist_run(HUB, run_fields(4, 12, 3, 4, 5, 2, 32'h8000_0000), "L 12 over chains of 8", signature,
            cycles);
  fields = run_fields(4, 8, 2, 1, 1, 1, 32'h1234_5678);
  fields.mask_lo = 32'h8421_00ff;
  lbist_run(HUB, fields, "MASK_LO", signature, cycles);
  lbist_op(HUB, LBM_OP_STOP, LBM_FIELD_SIGNATURE, captured);
  lbist_read(HUB, LBM_FIELD_SIGNATURE, value, status);
  expect_status(HUB, status, LBM_STATE_DONE, LBM_RESULT_OK, "STOP in DONE");
  if (value !== signature)
    fail($sformatf("STOP in DONE: SIGNATURE %08h, before %08h", value, signature));
  lbist_wrap_up("limits");
endtask

// one run measured against the specification's run time
task automatic test_lbist_run_time();
  localparam int unsigned HUB = 2;
  lbm_config_t fields = run_fields(20, 32, 2, 2, 3, 2, 32'hc0ff_ee11);
  logic [31:0] signature;
  longint cycles;
  mem_setup();
  domain_boot(HUB);
  lbist_begin(HUB, 32, 121);
  lbist_written[HUB] = reset_fields();
  lbist_run(HUB, fields, "run time", signature, cycles);
  $display("lbist run time: %0d chains, P %0d, L %0d, R %0d, N %0d, I %0d, S %0d: %0d cycles from the START_BIST update to DONE, specification %0d",
           lbist_chains(HUB), fields.patterns, fields.length, fields.rate, fields.pulses,
           fields.interval, fields.settle, cycles, run_time(fields));
  lbist_wrap_up("run time");
endtask

// test selection, one process per test as for the shift tests

string lbist_selected = "";
bit lbist_started = 1'b0;
bit lbist_finished = 1'b0;

function automatic bit is_lbist_test(string name);
  case (name)
    "lbist_fields",
    "lbist_signature",
    "lbist_faults",
    "lbist_delay_pulses",
    "lbist_rates",
    "lbist_lb1",
    "lbist_mask_hi",
    "lbist_status_run",
    "lbist_stop",
    "lbist_refusals",
    "lbist_power_off",
    "lbist_reset",
    "lbist_limits",
    "lbist_run_time": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_lbist_test(string name, output bit found);
  found = is_lbist_test(name);
  if (!found) return;
  for (int h = 0; h < NUM_HUBS; h++) lbist_written[h] = reset_fields();
  lbist_selected = name;
  lbist_started = 1'b1;
  while (!lbist_finished) @(lbist_finished);
  for (int h = 0; h < NUM_HUBS; h++) check_mem_errors(h);
endtask

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_fields") begin
    test_lbist_fields();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_signature") begin
    test_lbist_signature();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_faults") begin
    test_lbist_faults();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_delay_pulses") begin
    test_lbist_delay_pulses();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_rates") begin
    test_lbist_rates();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_lb1") begin
    test_lbist_lb1();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_mask_hi") begin
    test_lbist_mask_hi();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_status_run") begin
    test_lbist_status_run();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_stop") begin
    test_lbist_stop();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_refusals") begin
    test_lbist_refusals();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_power_off") begin
    test_lbist_power_off();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_reset") begin
    test_lbist_reset();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_run_time") begin
    test_lbist_run_time();
    lbist_finished = 1'b1;
  end
end

initial begin
  while (!lbist_started) @(lbist_started);
  if (lbist_selected == "lbist_limits") begin
    test_lbist_limits();
    lbist_finished = 1'b1;
  end
end
