// shift path tests of the chain testbench

localparam int unsigned STOP_QUIET_CYCLES = 64;
localparam int unsigned COMMIT_TIMEOUT = 40_000;
localparam int unsigned SHIFT_RSP_TIMEOUT = 60_000;
localparam real BUSY_TARGET = 0.95;

// capture values of the segments, mirrored in the model

function automatic logic [SEG_MAX_BITS-1:0] capture_pattern(int unsigned h, int unsigned s,
                                                            int unsigned salt);
  logic [SEG_MAX_BITS-1:0] value;
  int unsigned state = 32'h1234_5678 ^ (h << 24) ^ (s << 12) ^ salt;
  for (int w = 0; w < SEG_MAX_BITS / 32; w++) begin
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    value[w*32+:32] = state;
  end
  return value;
endfunction

function automatic int unsigned hub_segs(int unsigned h);
  case (h)
    0: return HUB0_SEGS;
    1: return HUB1_SEGS;
    default: return HUB2_SEGS;
  endcase
endfunction

initial begin
  /*verilator unroll_disable*/
  for (int h = 0; h < NUM_HUBS; h++) begin
    /*verilator unroll_disable*/
    for (int s = 0; s < hub_segs(h); s++) seg_load_capture(h, s, capture_pattern(h, s, 0));
  end
end

function automatic void shift_model_setup();
  for (int h = 0; h < NUM_HUBS; h++) begin
    for (int s = 0; s < hub_segs(h); s++) begin
      model_seg_config(h, s, segment_bits(h, s), seg_capture_value[h][s]);
    end
  end
endfunction

function automatic void set_capture_value(int unsigned h, int unsigned s, int unsigned salt);
  seg_load_capture(h, s, capture_pattern(h, s, salt));
  sbr_model_pkg::seg_capture_value[h][s] = seg_capture_value[h][s];
endfunction

// commit monitor, one per hub, on the falling edge so that every pin has settled

longint unsigned seg_hub_cycle[NUM_HUBS] = '{default: 0};
bit seg_active[NUM_HUBS] = '{default: 1'b0};
int unsigned seg_index[NUM_HUBS];
int unsigned seg_cap_count[NUM_HUBS];
int unsigned seg_shift_count[NUM_HUBS];
int unsigned seg_update_count[NUM_HUBS];
logic [SEG_MAX_BITS-1:0] seg_tdi_bits[NUM_HUBS];
logic [SEG_MAX_BITS-1:0] seg_tdo_bits[NUM_HUBS];
bit seg_stop_pending[NUM_HUBS] = '{default: 1'b0};
longint unsigned seg_stop_cycle[NUM_HUBS];
int unsigned seg_stop_latency[NUM_HUBS] = '{default: 0};
bit seg_reset_resync[NUM_HUBS] = '{default: 1'b0};
int unsigned seg_done_count[NUM_HUBS] = '{default: 0};
int unsigned seg_abort_count[NUM_HUBS] = '{default: 0};
int unsigned seg_reset_count[NUM_HUBS] = '{default: 0};
bit noise_armed[NUM_HUBS] = '{default: 1'b0};
word_t noise_commit[NUM_HUBS][$];
bit noise_executed[NUM_HUBS] = '{default: 1'b0};

function automatic logic [MAX_SEGS-1:0] seg_sel_of(int unsigned h);
  case (h)
    0: return MAX_SEGS'(seg_sel0);
    1: return MAX_SEGS'(seg_sel1);
    default: return MAX_SEGS'(seg_sel2);
  endcase
endfunction

function automatic logic seg_tdo_of(int unsigned h, int unsigned s);
  case (h)
    0: return seg_tdo0[s];
    1: return seg_tdo1[s];
    default: return seg_tdo2[s];
  endcase
endfunction

function automatic logic [SEG_MAX_BITS-1:0] seg_mask(int unsigned h, int unsigned s);
  return (SEG_MAX_BITS'(1) << segment_bits(h, s)) - 1;
endfunction

// the segment's own state goes into the model where the specification leaves it open
function automatic void seg_resync(int unsigned h, int unsigned s);
  if (is_lbist_segment(h, s)) return;
  model_seg_set_shift_reg(h, s, seg_shift_hw(h, s));
endfunction

function automatic void seg_check_state(int unsigned h, int unsigned s, string what);
  logic [SEG_MAX_BITS-1:0] mask = seg_mask(h, s);
  if (seg_conflicts_hw(h, s) != 0) begin
    fail($sformatf("hub %0d segment %0d: capture, shift or update together on one edge", h, s));
  end
  // a companion segment has no state in the segment model
  if (is_lbist_segment(h, s)) return;
  if (seg_updates_hw(h, s) != seg_updates[h][s]) begin
    fail($sformatf("hub %0d segment %0d %s: %0d updates, model %0d", h, s, what,
                   seg_updates_hw(h, s), seg_updates[h][s]));
  end
  if (((seg_update_hw(h, s) ^ seg_update_reg[h][s]) & mask) != 0) begin
    fail($sformatf("hub %0d segment %0d %s: update register differs from the model", h, s,
                   what));
  end
endfunction

function automatic void seg_finish(int unsigned h);
  int unsigned s = seg_index[h];
  int unsigned bank = commit_bank[h];
  seg_active[h] = 1'b0;
  if (seg_stop_pending[h]) begin
    seg_stop_pending[h] = 1'b0;
    seg_stop_latency[h] = int'(seg_hub_cycle[h] - seg_stop_cycle[h]);
    if (seg_update_count[h] != 0) fail($sformatf("hub %0d: update pulse after the stop", h));
    if (seg_stop_latency[h] > STOP_QUIET_CYCLES) begin
      fail($sformatf("hub %0d: segment select fell %0d cycles after the stop, bound %0d", h,
                     seg_stop_latency[h], STOP_QUIET_CYCLES));
    end
    model_commit_aborted(h);
    seg_resync(h, s);
    seg_abort_count[h]++;
  end else begin
    if (seg_cap_count[h] != 32'(commit_capture[h]))
      fail($sformatf("hub %0d segment %0d: %0d capture pulses, expected %0d", h, s,
                     seg_cap_count[h], commit_capture[h]));
    if (seg_shift_count[h] != commit_length[h])
      fail($sformatf("hub %0d segment %0d: %0d shift cycles, expected %0d", h, s,
                     seg_shift_count[h], commit_length[h]));
    if (seg_update_count[h] != 1)
      fail($sformatf("hub %0d segment %0d: %0d update pulses, expected 1", h, s,
                     seg_update_count[h]));
    for (int k = 0; k < seg_shift_count[h] && k < commit_length[h]; k++) begin
      if (seg_tdi_bits[h][k] !== model_bank_bit(h, bank, k)) begin
        fail($sformatf("hub %0d segment %0d: tdi in shift cycle %0d is %b, bank %0d bit is %b",
                       h, s, k, seg_tdi_bits[h][k], bank, model_bank_bit(h, bank, k)));
        break;
      end
    end
    if (is_lbist_segment(h, s)) begin
      bit captured[$];
      for (int k = 0; k < commit_length[h]; k++) captured.push_back(seg_tdo_bits[h][k]);
      model_commit_done(h, captured);
    end else begin
      model_commit_complete(h);
    end
    seg_check_state(h, s, "after a commit");
    seg_done_count[h]++;
  end
  seg_commit_open[h] = 1'b0;
endfunction

function automatic void seg_watch(int unsigned h, logic rst_n, int unsigned age);
  logic [MAX_SEGS-1:0] sel = seg_sel_of(h);
  logic capture = seg_capture[h];
  logic shift = seg_shift[h];
  logic update = seg_update[h];
  int unsigned selected = $countones(sel);
  seg_hub_cycle[h]++;

  // reset
  if (rst_n !== 1'b1) begin
    if (age >= 2 && (sel !== '0 || capture !== 1'b0 || shift !== 1'b0 || update !== 1'b0))
      pin_check(h, 1'b0, "segment interface not low in reset");
    if (seg_active[h]) begin
      seg_active[h] = 1'b0;
      seg_reset_resync[h] = 1'b1;
      seg_stop_pending[h] = 1'b0;
      seg_reset_count[h]++;
    end
    if (seg_reset_resync[h] && age >= 2) begin
      seg_resync(h, seg_index[h]);
      seg_reset_resync[h] = 1'b0;
    end
    seg_commit_open[h] = 1'b0;
    return;
  end

  // idle
  if (!seg_active[h]) begin
    if (selected == 0) begin
      if (capture === 1'b1 || shift === 1'b1 || update === 1'b1)
        fail($sformatf("hub %0d: segment capture, shift or update with no select", h));
      return;
    end
    // under noise the model takes a commit once, when its segment starts moving
    if (!commit_busy[h] && noise_armed[h] && !noise_executed[h]) begin
      word_t rsp[$];
      model_command_at(h, noise_commit[h], 1'b1, rsp);
      noise_executed[h] = 1'b1;
    end
    if (!commit_busy[h]) begin
      fail($sformatf("hub %0d: segment select %h without an accepted commit", h, sel));
      return;
    end
    if (selected != 1 || sel[commit_segment[h]] !== 1'b1)
      fail($sformatf("hub %0d: segment select %h, expected segment %0d alone", h, sel,
                     commit_segment[h]));
    seg_active[h] = 1'b1;
    seg_index[h] = commit_segment[h];
    seg_cap_count[h] = 0;
    seg_shift_count[h] = 0;
    seg_update_count[h] = 0;
    seg_tdi_bits[h] = '0;
    seg_tdo_bits[h] = '0;
  end

  // end of a commit
  if (selected == 0) begin
    if (capture === 1'b1 || shift === 1'b1 || update === 1'b1)
      fail($sformatf("hub %0d: segment capture, shift or update with no select", h));
    seg_finish(h);
    return;
  end

  // steps of a commit
  if (sel !== (MAX_SEGS'(1) << seg_index[h]))
    fail($sformatf("hub %0d: segment select changed to %h during a commit", h, sel));
  if ((capture === 1'b1) + (shift === 1'b1) + (update === 1'b1) > 1)
    fail($sformatf("hub %0d: two segment operations in one cycle", h));
  if (capture === 1'b1) begin
    if (seg_shift_count[h] != 0 || seg_update_count[h] != 0)
      fail($sformatf("hub %0d: capture after shift or update", h));
    seg_cap_count[h]++;
  end
  if (shift === 1'b1) begin
    if (seg_update_count[h] != 0) fail($sformatf("hub %0d: shift after update", h));
    if (seg_shift_count[h] < SEG_MAX_BITS) begin
      seg_tdi_bits[h][seg_shift_count[h]] = seg_tdi[h];
      seg_tdo_bits[h][seg_shift_count[h]] = seg_tdo_of(h, seg_index[h]);
    end
    seg_shift_count[h]++;
  end
  if (update === 1'b1) begin
    if (seg_shift_count[h] != commit_length[h] && !seg_stop_pending[h])
      fail($sformatf("hub %0d: update after %0d shifts, expected %0d", h, seg_shift_count[h],
                     commit_length[h]));
    seg_update_count[h]++;
  end
endfunction

always @(negedge clk0) seg_watch(0, rst0_n, reset_age[0]);
always @(negedge clk1) seg_watch(1, rst1_n, reset_age[1]);
always @(negedge clk2) seg_watch(2, rst2_n, reset_age[2]);

// shift commands

function automatic void load_cmd(output word_t cmd[$], input int unsigned hop,
                                 int unsigned bank, int unsigned chunk, word_t data[$],
                                 int unsigned seq = 0);
  build_cmd(cmd, hop, OP_SHIFT_LOAD, seq, (bank << ARG_BANK_BIT) | chunk, data);
endfunction

function automatic void commit_cmd(output word_t cmd[$], input int unsigned hop,
                                   int unsigned seg, int unsigned bank, bit capture,
                                   int unsigned length, int unsigned seq);
  build_cmd(cmd, hop, OP_SHIFT_COMMIT, seq,
            seg | (bank << ARG_COMMIT_BANK_BIT) | (32'(capture) << ARG_CAPTURE_BIT),
            '{32'(length)});
endfunction

function automatic void sread_cmd(output word_t cmd[$], input int unsigned hop,
                                  int unsigned bank, int unsigned chunk, int unsigned seq = 0);
  build_cmd(cmd, hop, OP_SHIFT_READ, seq, (bank << ARG_BANK_BIT) | chunk);
endfunction

function automatic void random_words(output word_t data[$]);
  data = {};
  for (int w = 0; w < WORDS_PER_CHUNK; w++) data.push_back($urandom);
endfunction

// expected answers per hub in command order, the model taking each command as it is sent

word_t sh_flat[NUM_HUBS][$];
int unsigned sh_len[NUM_HUBS][$];
string sh_what[NUM_HUBS][$];
int unsigned sh_codes[NUM_HUBS][16];

function automatic int unsigned target_hub(word_t cmd[$]);
  int unsigned hub;
  int unsigned hop_in;
  bit no_route;
  model_route(hdr_hop(cmd[0]), hub, no_route, hop_in);
  return hub;
endfunction

task automatic sh_send(string what, word_t cmd[$]);
  word_t rsp[$];
  int unsigned hub = target_hub(cmd);
  bit was_busy = commit_busy[hub];
  predict(cmd, 1'b1, hub, rsp);
  if (!was_busy && commit_busy[hub]) seg_commit_open[hub] = 1'b1;
  foreach (rsp[i]) sh_flat[hub].push_back(rsp[i]);
  sh_len[hub].push_back(rsp.size());
  sh_what[hub].push_back(what);
  sh_codes[hub][rsp[0][27:24]]++;
  send(cmd);
endtask

function automatic int unsigned sh_outstanding();
  int unsigned total = 0;
  for (int h = 0; h < NUM_HUBS; h++) total += sh_len[h].size();
  return total;
endfunction

task automatic sh_collect(string what, output bit got, input int unsigned timeout_cycles);
  word_t got_words[$];
  word_t expect_words[$];
  int unsigned status;
  int unsigned from = NUM_HUBS;
  string reason;
  string label;
  pop_rsp(got_words, status, got, timeout_cycles);
  if (!got) return;
  for (int h = 0; h < NUM_HUBS; h++) begin
    if (got_words.size() > 0 && got_words[0][31:28] == cfg_hub_id[h]) from = h;
  end
  if (from == NUM_HUBS || sh_len[from].size() == 0 || status != ST_GOOD) begin
    fail($sformatf("%s: unexpected response %s (status %0d)", what, show(got_words), status));
    return;
  end
  expect_words = {};
  for (int k = sh_len[from].pop_front(); k > 0; k--) expect_words.push_back(sh_flat[from].pop_front());
  label = sh_what[from].pop_front();
  if (!rsp_matches(expect_words, got_words, '1, reason)) begin
    fail($sformatf("%s: %s got %s, expected %s (%s)", what, label, show(got_words),
                   show(expect_words), reason));
  end
endtask

task automatic sh_drain(string what, int unsigned timeout_cycles = SHIFT_RSP_TIMEOUT);
  bit got;
  while (sh_outstanding() > 0) begin
    sh_collect(what, got, timeout_cycles);
    if (!got) begin
      for (int h = 0; h < NUM_HUBS; h++) begin
        if (sh_what[h].size() > 0)
          fail($sformatf("%s: no answer to %s (hub %0d, %0d missing)", what, sh_what[h][0], h,
                         sh_what[h].size()));
        sh_flat[h].delete();
        sh_len[h].delete();
        sh_what[h].delete();
      end
      return;
    end
  end
endtask

task automatic sh_do(string what, word_t cmd[$]);
  sh_send(what, cmd);
  sh_drain(what);
endtask

task automatic wait_commit(int unsigned h, string what, int unsigned timeout_cycles = COMMIT_TIMEOUT);
  int unsigned waited = 0;
  while ((commit_busy[h] || seg_active[h]) && waited < timeout_cycles) begin
    @(posedge clk_ref);
    waited++;
  end
  if (commit_busy[h] || seg_active[h]) begin
    fail($sformatf("%s: hub %0d commit not finished after %0d cycles (%0d shifts, %0d updates seen)",
                   what, h, timeout_cycles, seg_shift_count[h], seg_update_count[h]));
    // the model gives up on it so that the rest of the test still predicts
    model_commit_aborted(h);
    seg_active[h] = 1'b0;
    seg_commit_open[h] = 1'b0;
  end
endtask

// load the chunks a shift of this length needs
task automatic load_for(int unsigned h, int unsigned bank, int unsigned length, string what);
  word_t data[$];
  word_t cmd[$];
  for (int c = 0; c <= (length - 1) / 256; c++) begin
    random_words(data);
    load_cmd(cmd, h, bank, c, data, $urandom_range(255));
    sh_send($sformatf("%s load bank %0d chunk %0d", what, bank, c), cmd);
  end
endtask

task automatic commit_now(int unsigned h, int unsigned seg, int unsigned bank, bit capture,
                          int unsigned length, string what);
  word_t cmd[$];
  commit_cmd(cmd, h, seg, bank, capture, length, model_seq_expected(h));
  sh_send($sformatf("%s commit %0d bits of bank %0d to segment %0d", what, length, bank, seg),
          cmd);
endtask

task automatic read_chunk(int unsigned h, int unsigned bank, int unsigned chunk, string what);
  word_t cmd[$];
  sread_cmd(cmd, h, bank, chunk, $urandom_range(255));
  sh_send($sformatf("%s read bank %0d chunk %0d", what, bank, chunk), cmd);
endtask

// a whole shift: load, commit, wait for the end, read back the covered chunks
task automatic full_shift(int unsigned h, int unsigned seg, int unsigned bank, bit capture,
                          int unsigned length, string what, bit read_all = 1'b0);
  int unsigned last = (length - 1) / 256;
  load_for(h, bank, length, what);
  commit_now(h, seg, bank, capture, length, what);
  sh_drain(what);
  wait_commit(h, what);
  for (int c = 0; c <= last; c++) begin
    if (read_all || c == 0 || c == last) read_chunk(h, bank, c, what);
  end
  if (last + 1 < CHUNKS_PER_BANK) read_chunk(h, bank, last + 1, what);
  sh_drain(what);
endtask

// a segment of this length if the hub has one
function automatic int unsigned pick_segment(int unsigned h, int unsigned length,
                                             int unsigned fallback);
  int unsigned s;
  for (s = 0; s < hub_segs(h); s++) begin
    if (segment_bits(h, s) == length && !is_lbist_segment(h, s)) return s;
  end
  s = fallback % hub_segs(h);
  while (is_lbist_segment(h, s)) s = (s + 1) % hub_segs(h);
  return s;
endfunction

function automatic void check_all_segments(string what);
  for (int h = 0; h < NUM_HUBS; h++) begin
    for (int s = 0; s < hub_segs(h); s++) seg_check_state(h, s, what);
  end
endfunction

task automatic shift_wrap_up(string what);
  string codes = "";
  sh_drain(what);
  for (int c = 0; c < 16; c++) begin
    int unsigned total = 0;
    for (int h = 0; h < NUM_HUBS; h++) total += sh_codes[h][c];
    if (total > 0) codes = {codes, $sformatf(" %s %0d", code_name(c), total)};
  end
  note($sformatf("%s: answers predicted:%s; commits done %0d, aborted %0d, cut by reset %0d",
                 what, codes, seg_done_count[0] + seg_done_count[1] + seg_done_count[2],
                 seg_abort_count[0] + seg_abort_count[1] + seg_abort_count[2],
                 seg_reset_count[0] + seg_reset_count[1] + seg_reset_count[2]));
  for (int h = 0; h < NUM_HUBS; h++) begin
    if (commit_busy[h] || seg_active[h]) wait_commit(h, what);
  end
  check_all_segments(what);
  for (int h = 0; h < NUM_HUBS; h++) check_seq_state(h, what);
endtask

// tests

task automatic test_shift_single(int unsigned h);
  int unsigned lengths[] = '{1, 31, 32, 33, 255, 256, 257, 4095, 4096};
  foreach (lengths[i]) begin
    int unsigned n = lengths[i];
    int unsigned seg = pick_segment(h, n, i + 3);
    full_shift(h, seg, i % 2, (i % 3) != 1, n,
               $sformatf("hub %0d shift of %0d", h, n));
    if (failed) break;
  end
  // a shift into a segment of another length
  if (!failed) full_shift(h, hub_segs(h) - 1, 1, 1'b1, 300, $sformatf("hub %0d shift of 300", h));
  shift_wrap_up("single shifts");
endtask

task automatic test_shift_read_all();
  localparam int unsigned HUB = 1;
  full_shift(HUB, pick_segment(HUB, 4096, 0), 0, 1'b1, 4096, "bank 0 of 4096", 1'b1);
  full_shift(HUB, pick_segment(HUB, 257, 0), 1, 1'b1, 1000, "bank 1 of 1000", 1'b1);
  // chunks the shift did not cover lost their valid bits at the commit
  for (int c = 0; c < CHUNKS_PER_BANK; c++) read_chunk(HUB, 1, c, "bank 1 again");
  sh_drain("read every chunk");
  shift_wrap_up("read every chunk");
endtask

// loads of the next bank stream while the previous bank is shifted out
task automatic test_shift_sustained();
  localparam int unsigned HUB = 2;
  localparam int unsigned ROUNDS = 3;
  int unsigned seg = pick_segment(HUB, 4096, 0);
  real busy[3];
  int unsigned mon;
  string names[3] = '{"tester to hub 0", "hub 0 to hub 1", "hub 1 to hub 2"};
  note($sformatf("sustained: hop offset %0d ppm, hub periods %.4f %.4f %.4f ns", hop_ppm,
                 hub_period_ns[0], hub_period_ns[1], hub_period_ns[2]));
  mon_cmd.busy_arm();
  mon_dn0.busy_arm();
  mon_dn1.busy_arm();
  load_for(HUB, 0, 4096, "round 0");
  commit_now(HUB, seg, 0, 1'b1, 4096, "round 0");
  for (int r = 1; r < ROUNDS; r++) begin
    load_for(HUB, r % 2, 4096, $sformatf("round %0d", r));
    wait_commit(HUB, $sformatf("round %0d", r - 1), 200_000);
    commit_now(HUB, seg, r % 2, 1'b1, 4096, $sformatf("round %0d", r));
  end
  sh_drain("sustained");
  tester.wait_sent();
  ref_cycles(2000);
  busy[0] = mon_cmd.busy_fraction();
  busy[1] = mon_dn0.busy_fraction();
  busy[2] = mon_dn1.busy_fraction();
  mon_cmd.busy_stop();
  mon_dn0.busy_stop();
  mon_dn1.busy_stop();
  for (int k = 0; k < 3; k++) begin
    $display("busy: %s %.2f%% (hop offset %0d ppm)", names[k], 100.0 * busy[k], hop_ppm);
    if (k == 0) mon = mon_cmd.n_bad;
    else if (k == 1) mon = mon_dn0.n_bad;
    else mon = mon_dn1.n_bad;
    if (mon != 0) fail($sformatf("sustained: monitor of %s decoded %0d bad symbols", names[k], mon));
    if (busy[k] < BUSY_TARGET)
      fail($sformatf("sustained: link %s busy %.2f%%, bound %.0f%%", names[k], 100.0 * busy[k],
                     100.0 * BUSY_TARGET));
  end
  wait_commit(HUB, "last round");
  read_chunk(HUB, (ROUNDS - 1) % 2, 0, "sustained");
  read_chunk(HUB, (ROUNDS - 1) % 2, 15, "sustained");
  shift_wrap_up("sustained");
endtask

// back-to-back shifts to every hub, alternating banks, with no wait between them
task automatic test_shift_alternate();
  int unsigned rounds = 4;
  for (int r = 0; r < rounds && !failed; r++) begin
    for (int h = 0; h < NUM_HUBS; h++) begin
      int unsigned seg = (r * 5 + h) % hub_segs(h);
      if (r > 0) wait_commit(h, "alternate");
      load_for(h, r % 2, 512, $sformatf("hub %0d round %0d", h, r));
      commit_now(h, seg, r % 2, r[0], 512, $sformatf("hub %0d round %0d", h, r));
    end
  end
  sh_drain("alternate");
  for (int h = 0; h < NUM_HUBS; h++) begin
    wait_commit(h, "alternate");
    read_chunk(h, (rounds - 1) % 2, 1, "alternate");
  end
  shift_wrap_up("alternate");
endtask

// response codes of the three shift commands
task automatic test_shift_codes();
  localparam int unsigned HUB = 0;
  word_t cmd[$];
  word_t data[$];
  // nothing staged yet
  read_chunk(HUB, 0, 0, "fresh");
  commit_now(HUB, 0, 0, 1'b0, 1, "fresh");
  // range checks after the sequence check
  commit_now(HUB, HUB0_SEGS, 0, 1'b0, 1, "segment past NUM_SEGS");
  commit_now(HUB, 63, 0, 1'b0, 1, "segment 63");
  commit_now(HUB, 0, 0, 1'b0, 0, "length 0");
  commit_now(HUB, 0, 0, 1'b0, 4097, "length 4097");
  commit_cmd(cmd, HUB, 0, 0, 1'b0, 1, model_seq_expected(HUB) + 8'd4);
  sh_send("commit with a sequence gap", cmd);
  // wrong payload lengths
  random_words(data);
  build_cmd(cmd, HUB, OP_SHIFT_LOAD, 8'h11, 0, '{data[0], data[1]});
  sh_send("load with two words", cmd);
  build_cmd(cmd, HUB, OP_SHIFT_COMMIT, model_seq_expected(HUB), 0);
  sh_send("commit without payload", cmd);
  build_cmd(cmd, HUB, OP_SHIFT_READ, 8'h12, 0, '{32'h1});
  sh_send("read with a payload", cmd);
  sh_drain("codes");
  // NOT_READY for a missing chunk, then OK
  load_for(HUB, 0, 256, "one chunk");
  commit_now(HUB, 1, 0, 1'b1, 257, "needs two chunks");
  commit_now(HUB, 1, 0, 1'b1, 256, "one chunk");
  sh_drain("codes");
  wait_commit(HUB, "one chunk");
  // BUSY for loads and reads of the bank in commit and for a second commit
  full_shift(HUB, 7, 1, 1'b0, 4096, "setup bank 1");
  load_for(HUB, 1, 4096, "refill bank 1");
  sh_drain("refill");
  // each must reach the hub within the 4,096 shift cycles
  commit_now(HUB, 7, 1, 1'b1, 4096, "long");
  read_chunk(HUB, 1, 0, "bank in commit");
  commit_now(HUB, 6, 0, 1'b0, 256, "second commit");
  load_for(HUB, 1, 1, "bank in commit");
  sh_drain("busy");
  wait_commit(HUB, "busy");
  commit_now(HUB, 6, 0, 1'b0, 256, "bank 0 captured");
  read_chunk(HUB, 1, 15, "after the commit");
  read_chunk(HUB, 0, 0, "bank 0");
  // a load of a captured bank clears its other chunks
  load_for(HUB, 0, 1, "over captured data");
  read_chunk(HUB, 0, 0, "after a load");
  commit_now(HUB, 2, 0, 1'b0, 256, "bank 0 reloaded");
  sh_drain("codes");
  wait_commit(HUB, "codes");
  // no power
  drive_power(HUB, 1'b0);
  ref_cycles(200);
  load_for(HUB, 0, 1, "no power");
  commit_now(HUB, 2, 0, 1'b0, 1, "no power");
  sh_drain("no power");
  drive_power(HUB, 1'b1);
  ref_cycles(200);
  commit_now(HUB, 2, 0, 1'b0, 1, "power back");
  sh_drain("codes");
  shift_wrap_up("codes");
endtask

// a commit whose answer is broken on the wire is retried; the segment is updated once
task automatic test_shift_retry();
  for (int h = 0; h < NUM_HUBS && !failed; h++) begin
    word_t cmd[$];
    word_t got_words[$];
    int unsigned status;
    int unsigned starts;
    bit got;
    int unsigned seg = h + 1;
    load_for(h, 0, 4096, $sformatf("hub %0d", h));
    sh_drain("retry loads");
    commit_cmd(cmd, h, seg, 0, 1'b1, 4096, model_seq_expected(h));
    starts = mon_rsp.n_start;
    sh_send($sformatf("hub %0d commit", h), cmd);
    // flip a half-bit in the header of the answer on its way to the tester
    while (mon_rsp.n_start == starts) @(posedge clk_ref);
    #(20.0 * 4.0 * hub_period_ns[0]);
    wire_0t.flip_for_ns(4.0 * hub_period_ns[0]);
    pop_rsp(got_words, status, got, RSP_TIMEOUT);
    if (got && status == ST_GOOD)
      fail($sformatf("hub %0d: answer %s arrived good through a flipped half-bit", h,
                     show(got_words)));
    void'(sh_flat[h].pop_front());
    void'(sh_len[h].pop_front());
    void'(sh_what[h].pop_front());
    // the retry while the commit runs, and again after it ended
    sh_send($sformatf("hub %0d retry during the commit", h), cmd);
    sh_drain("retry");
    wait_commit(h, "retry");
    sh_send($sformatf("hub %0d retry after the commit", h), cmd);
    read_chunk(h, 0, 3, "retry");
    sh_drain("retry");
    seg_check_state(h, seg, "after retries");
  end
  shift_wrap_up("retry");
endtask

task automatic test_shift_hop_past_end();
  word_t cmd[$];
  word_t data[$];
  random_words(data);
  for (int hop = NUM_HUBS; hop < 16; hop++) begin
    case (hop % 3)
      0: load_cmd(cmd, hop, 0, hop % 16, data, hop);
      1: commit_cmd(cmd, hop, 0, 0, 1'b1, 32, model_seq_expected(LAST_HUB));
      default: sread_cmd(cmd, hop, 1, 0, hop);
    endcase
    sh_send($sformatf("shift command hop %0d", hop), cmd);
  end
  sh_drain("hop past end");
  // nothing was staged by them
  read_chunk(LAST_HUB, 0, 0, "after hop past end");
  commit_now(LAST_HUB, 0, 0, 1'b0, 1, "after hop past end");
  shift_wrap_up("hop past end");
endtask

// DR2: a load into the bank in commit is refused and the segment gets the staged pattern
task automatic test_shift_dr2();
  localparam int unsigned HUB = 2;
  int unsigned seg = pick_segment(HUB, 4096, 0);
  load_for(HUB, 0, 4096, "dr2");
  sh_drain("dr2 loads");
  commit_now(HUB, seg, 0, 1'b0, 4096, "dr2");
  // one load only, because a second one would arrive after the commit
  begin
    word_t data[$];
    word_t cmd[$];
    random_words(data);
    load_cmd(cmd, HUB, 0, 15, data, 15);
    sh_send("dr2 load of chunk 15 during the commit", cmd);
  end
  load_for(HUB, 1, 512, "dr2 other bank");
  sh_drain("dr2");
  wait_commit(HUB, "dr2");
  read_chunk(HUB, 0, 15, "dr2");
  commit_now(HUB, seg, 1, 1'b0, 512, "dr2 other bank");
  shift_wrap_up("dr2");
endtask

// DR3: a load of the same chunk must not overtake a read held behind another answer
task automatic test_shift_dr3();
  localparam int unsigned HUB = 0;
  full_shift(HUB, 4, 0, 1'b1, 256, "dr3 setup");
  full_shift(1, 3, 0, 1'b1, 256, "dr3 setup hub 1");
  tester.set_hold(1'b1);
  read_chunk(1, 0, 0, "dr3 long answer of hub 1");
  read_chunk(1, 0, 0, "dr3 second long answer of hub 1");
  read_chunk(HUB, 0, 0, "dr3 held read");
  load_for(HUB, 0, 1, "dr3 load of the same chunk");
  read_chunk(HUB, 0, 0, "dr3 read after the load");
  ref_cycles(6000);
  tester.set_hold(1'b0);
  sh_drain("dr3");
  commit_now(HUB, 4, 0, 1'b0, 256, "dr3 after");
  shift_wrap_up("dr3");
endtask

// DR4: a second commit while the engine is busy gets BUSY and its retry later succeeds
task automatic test_shift_dr4();
  localparam int unsigned HUB = 1;
  word_t second[$];
  load_for(HUB, 0, 4096, "dr4 bank 0");
  load_for(HUB, 1, 256, "dr4 bank 1");
  sh_drain("dr4 loads");
  commit_now(HUB, 0, 0, 1'b1, 4096, "dr4 first");
  commit_cmd(second, HUB, 5, 1, 1'b1, 256, model_seq_expected(HUB));
  sh_send("dr4 second while busy", second);
  sh_drain("dr4");
  wait_commit(HUB, "dr4 first");
  sh_send("dr4 second after the first", second);
  sh_drain("dr4");
  wait_commit(HUB, "dr4 second");
  sh_send("dr4 retry of the second", second);
  sh_drain("dr4");
  seg_check_state(HUB, 0, "dr4");
  seg_check_state(HUB, 5, "dr4");
  if (seg_updates_hw(HUB, 0) != 1 || seg_updates_hw(HUB, 5) != 1)
    fail($sformatf("dr4: update counts %0d and %0d, expected one each", seg_updates_hw(HUB, 0),
                   seg_updates_hw(HUB, 5)));
  shift_wrap_up("dr4");
endtask

// the power controller of each hub drives i_pwr_good
task automatic drive_power(int unsigned h, bit value);
  case (h)
    0: power0.set_power(value);
    1: power1.set_power(value);
    default: power2.set_power(value);
  endcase
  model_set_pwr_good(h, value);
endtask

// power-off by i_pwr_good in the middle of a commit
task automatic wait_shifting(int unsigned h, int unsigned shifts);
  int unsigned waited = 0;
  while (!(seg_active[h] && seg_shift_count[h] >= shifts) && waited < COMMIT_TIMEOUT) begin
    @(posedge clk_ref);
    waited++;
  end
endtask

task automatic power_stop(int unsigned h, int unsigned after_shifts, string what);
  wait_shifting(h, after_shifts);
  if (!seg_active[h]) begin
    fail($sformatf("%s: hub %0d commit not shifting", what, h));
    return;
  end
  seg_stop_pending[h] = 1'b1;
  drive_power(h, 1'b0);
  seg_stop_cycle[h] = seg_hub_cycle[h];
  wait_commit(h, what, 2000);
  note($sformatf("%s: segment interface quiet %0d hub cycles after the power-off request", what,
                 seg_stop_latency[h]));
endtask

task automatic power_restore(int unsigned h);
  drive_power(h, 1'b1);
  ref_cycles(200);
endtask

// DR5 commit part: no update, quiet within 64 cycles, ABORTED until the bank is loaded again
task automatic test_shift_dr5();
  for (int h = 0; h < NUM_HUBS && !failed; h++) begin
    int unsigned seg = pick_segment(h, 4096, 0);
    int unsigned updates_before;
    load_for(h, 1, 4096, $sformatf("dr5 hub %0d", h));
    sh_drain("dr5 loads");
    updates_before = seg_updates_hw(h, seg);
    commit_now(h, seg, 1, 1'b1, 4096, $sformatf("dr5 hub %0d", h));
    sh_drain("dr5 commit");
    power_stop(h, 1000 + 500 * h, $sformatf("dr5 hub %0d", h));
    if (seg_updates_hw(h, seg) != updates_before)
      fail($sformatf("dr5: hub %0d segment updated by an aborted commit", h));
    read_chunk(h, 1, 0, "dr5 aborted bank");
    commit_now(h, seg, 1, 1'b0, 1, "dr5 without power");
    sh_drain("dr5");
    power_restore(h);
    read_chunk(h, 1, 3, "dr5 aborted bank with power");
    load_for(h, 1, 1, "dr5 reload");
    read_chunk(h, 1, 0, "dr5 after a load");
    sh_drain("dr5");
    full_shift(h, seg, 1, 1'b1, 64, "dr5 after");
  end
  shift_wrap_up("dr5");
endtask

// DR5 with the wake request: its falling edge stops a commit of a powered, ready domain
task automatic test_shift_dr5_wake();
  localparam int unsigned HUB = 0;
  int unsigned seg = pick_segment(HUB, 4096, 0);
  int unsigned updates_before;
  bit ok;
  power0.set_wake(1'b1);
  power0.wait_ready(400_000, ok);
  if (!ok) begin
    fail("dr5 wake: o_mem_ready not high after the wake request");
    return;
  end
  load_for(HUB, 0, 4096, "dr5 wake");
  sh_drain("dr5 wake loads");
  updates_before = seg_updates_hw(HUB, seg);
  commit_now(HUB, seg, 0, 1'b1, 4096, "dr5 wake");
  sh_drain("dr5 wake commit");
  wait_shifting(HUB, 2500);
  if (!seg_active[HUB]) begin
    fail("dr5 wake: commit not shifting");
    return;
  end
  seg_stop_pending[HUB] = 1'b1;
  power0.set_wake(1'b0);
  seg_stop_cycle[HUB] = seg_hub_cycle[HUB];
  wait_commit(HUB, "dr5 wake", 2000);
  note($sformatf("dr5 wake: segment interface quiet %0d hub cycles after the wake request fell",
                 seg_stop_latency[HUB]));
  if (seg_updates_hw(HUB, seg) != updates_before)
    fail("dr5 wake: segment updated by an aborted commit");
  read_chunk(HUB, 0, 0, "dr5 wake aborted bank");
  sh_drain("dr5 wake");
  full_shift(HUB, seg, 1, 1'b1, 100, "dr5 wake other bank");
  shift_wrap_up("dr5 wake");
endtask

// R1: a second commit with one chunk missing is refused, also after an aborted commit
task automatic test_shift_r1();
  localparam int unsigned HUB = 2;
  word_t data[$];
  word_t cmd[$];
  full_shift(HUB, 8, 0, 1'b0, 1024, "r1 first");
  for (int c = 0; c < 4; c++) begin
    if (c == 2) continue;
    random_words(data);
    load_cmd(cmd, HUB, 0, c, data, c);
    sh_send($sformatf("r1 reload chunk %0d", c), cmd);
  end
  commit_now(HUB, 8, 0, 1'b0, 1024, "r1 chunk 2 missing");
  sh_drain("r1");
  load_for(HUB, 0, 4096, "r1 full");
  sh_drain("r1");
  commit_now(HUB, 8, 0, 1'b1, 4096, "r1 to abort");
  sh_drain("r1");
  power_stop(HUB, 2000, "r1");
  power_restore(HUB);
  for (int c = 0; c < 16; c++) begin
    if (c == 9) continue;
    random_words(data);
    load_cmd(cmd, HUB, 0, c, data, c);
    sh_send($sformatf("r1 reload chunk %0d after the abort", c), cmd);
  end
  commit_now(HUB, 8, 0, 1'b0, 4096, "r1 chunk 9 missing after the abort");
  sh_drain("r1");
  shift_wrap_up("r1");
endtask

// R2: a bad load naming a bank with unread capture data leaves that data readable
task automatic test_shift_r2();
  localparam int unsigned HUB = 1;
  word_t data[$];
  word_t cmd[$];
  full_shift(HUB, 2, 1, 1'b1, 512, "r2 setup");
  random_words(data);
  load_cmd(cmd, HUB, 1, 0, data, 1);
  expect_silence("r2 load with a bad crc", cmd, MODE_BAD_CRC);
  model_count(0, PORT_UP, 0);
  if (HUB > 0) model_count(1, PORT_UP, 1);
  load_cmd(cmd, HUB, 1, 1, data, 2);
  expect_silence("r2 aborted load", cmd, MODE_ABORT);
  read_chunk(HUB, 1, 0, "r2 capture data");
  read_chunk(HUB, 1, 1, "r2 capture data");
  sh_drain("r2");
  check_counters(0, "r2");
  check_counters(1, "r2");
  shift_wrap_up("r2");
endtask

// L1: loads held behind XOFF on the hub's upstream send side arrive whole
task automatic test_shift_l1();
  localparam int unsigned HUB = 1;
  int unsigned seg = pick_segment(HUB, 257, 0);
  word_t cmd[$];
  write_cmd(cmd, 0, REG_LINK_CTRL, 32'h2, model_seq_expected(0));
  sh_do("l1 downstream stop of hub 0", cmd);
  ref_cycles(300);
  load_for(HUB, 0, 512, "l1 held");
  ref_cycles(8000);
  if (rx_len.size() != 0) fail("l1: hub 1 answered while hub 0 held its downstream stop");
  write_cmd(cmd, 0, REG_LINK_CTRL, 32'h0, model_seq_expected(0));
  sh_send("l1 release", cmd);
  sh_drain("l1 loads");
  commit_now(HUB, seg, 0, 1'b1, 512, "l1");
  sh_drain("l1");
  wait_commit(HUB, "l1");
  read_chunk(HUB, 0, 0, "l1");
  read_chunk(HUB, 0, 1, "l1");
  shift_wrap_up("l1");
endtask

// a hub reset alone in the middle of a shift, then a shift command as soon as it can arrive
task automatic test_shift_reset(int unsigned h);
  int unsigned seg = pick_segment(h, 4096, 0);
  word_t cmd[$];
  bit ok;
  longint unsigned released;
  load_for(h, 0, 4096, "reset");
  sh_drain("reset loads");
  commit_cmd(cmd, h, seg, 0, 1'b1, 4096, model_seq_expected(h));
  sh_send("commit before the reset", cmd);
  sh_drain("reset commit");
  wait_shifting(h, 1500);
  if (!seg_active[h]) fail($sformatf("reset: hub %0d commit not shifting", h));
  reset_hub_begin(h);
  repeat (NEIGHBOUR_RESET_CYCLES) hub_edge(h);
  reset_hub_end(h);
  released = ref_cycle;
  if (seg_updates_hw(h, seg) != seg_updates[h][seg])
    fail($sformatf("reset: hub %0d segment updated by a commit cut by reset", h));
  // the first shift command the links let through
  forever begin
    logic [31:0] data_prev;
    logic [31:0] data_hub;
    bit err;
    bit prev_up;
    apb_read(h, REG_LINK_STATUS, data_hub, err);
    if (h == 0) prev_up = tester.link_up();
    else begin
      apb_read(h - 1, REG_LINK_STATUS, data_prev, err);
      prev_up = data_prev[9];
    end
    if (prev_up && data_hub[1]) break;
    if (ref_cycle - released > LINK_TIMEOUT) begin
      fail($sformatf("reset: hub %0d links not up again", h));
      break;
    end
  end
  model_links_up((h == 0) ? 0 : h - 1);
  model_links_up(h);
  read_chunk(h, 0, 0, "first command after reset");
  sh_drain("after reset");
  wait_links_after_reset(h, ok);
  sh_send("commit retried across the reset", cmd);
  load_for(h, 1, 300, "after reset");
  commit_now(h, seg, 1, 1'b1, 300, "after reset");
  sh_drain("after reset");
  wait_commit(h, "after reset");
  read_chunk(h, 1, 1, "after reset");
  shift_wrap_up("reset");
endtask

// bit flips on every wire during sustained shifts, with retries until an acceptable answer
localparam int unsigned NOISE_ATTEMPT_CYCLES = 16_000;
localparam int unsigned NOISE_MAX_ATTEMPTS = 12;


task automatic set_all_flips(real rate);
  wire_0t.set_half_bit_ns(4.0 * hub_period_ns[0]);
  wire_01.set_half_bit_ns(4.0 * hub_period_ns[0]);
  wire_10.set_half_bit_ns(4.0 * hub_period_ns[1]);
  wire_12.set_half_bit_ns(4.0 * hub_period_ns[1]);
  wire_21.set_half_bit_ns(4.0 * hub_period_ns[2]);
  wire_0t.set_flip_rate(rate);
  wire_01.set_flip_rate(rate);
  wire_10.set_flip_rate(rate);
  wire_12.set_flip_rate(rate);
  wire_21.set_flip_rate(rate);
endtask

// one idempotent command until a good answer that the model accepts
task automatic noise_until(int unsigned h, word_t cmd[$], string what);
  word_t expect_words[$];
  word_t got_words[$];
  int unsigned hub;
  int unsigned status;
  bit got;
  string reason;
  predict(cmd, 1'b1, hub, expect_words);
  for (int a = 0; a < NOISE_MAX_ATTEMPTS; a++) begin
    longint unsigned sent = ref_cycle;
    send(cmd);
    while (ref_cycle - sent < NOISE_ATTEMPT_CYCLES) begin
      pop_rsp(got_words, status, got, NOISE_ATTEMPT_CYCLES - (ref_cycle - sent));
      if (!got) break;
      if (status != ST_GOOD) continue;
      if (rsp_matches(expect_words, got_words, '1, reason)) return;
      // late duplicates of earlier answers are all OK
      if (got_words[0][27:24] == RSP_OK) continue;
      fail($sformatf("%s: answer %s, expected %s (%s)", what, show(got_words), show(expect_words),
                     reason));
      return;
    end
  end
  fail($sformatf("%s: no good answer after %0d attempts", what, NOISE_MAX_ATTEMPTS));
endtask

// every chunk back to back, then again for the chunks without a good answer
task automatic noise_load_bank(int unsigned h, int unsigned bank, int unsigned chunks,
                               string what);
  word_t cmd[CHUNKS_PER_BANK][$];
  word_t expect_words[$];
  bit pending[CHUNKS_PER_BANK];
  int unsigned left = chunks;
  int unsigned hub;
  for (int c = 0; c < chunks; c++) begin
    word_t data[$];
    random_words(data);
    load_cmd(cmd[c], h, bank, c, data, 16 * bank + c);
    predict(cmd[c], 1'b1, hub, expect_words);
    pending[c] = 1'b1;
  end
  for (int a = 0; a < NOISE_MAX_ATTEMPTS && left > 0 && !failed; a++) begin
    longint unsigned deadline;
    for (int c = 0; c < chunks; c++) begin
      if (pending[c]) send(cmd[c]);
    end
    deadline = ref_cycle + NOISE_ATTEMPT_CYCLES + 3000 * left;
    while (left > 0 && ref_cycle < deadline) begin
      word_t got_words[$];
      int unsigned status;
      bit got;
      pop_rsp(got_words, status, got, deadline - ref_cycle);
      if (!got) break;
      if (status != ST_GOOD) continue;
      if (got_words[0][27:24] != RSP_OK) begin
        fail($sformatf("%s: answer %s", what, show(got_words)));
        return;
      end
      // loads carry their bank and chunk in the sequence field
      if (got_words.size() == 1 && got_words[0][31:28] == cfg_hub_id[h] &&
          got_words[0][19:12] / 16 == bank && got_words[0][19:12] % 16 < chunks) begin
        int unsigned c = got_words[0][19:12] % 16;
        if (pending[c]) begin
          pending[c] = 1'b0;
          left--;
        end
      end
    end
  end
  if (left > 0) fail($sformatf("%s: %0d loads without a good answer", what, left));
endtask

// the commit until OK or its cached OK
task automatic noise_commit_until(int unsigned h, word_t cmd[$], string what);
  word_t got_words[$];
  int unsigned status;
  bit got;
  noise_commit[h] = cmd;
  noise_executed[h] = 1'b0;
  noise_armed[h] = 1'b1;
  seg_commit_open[h] = 1'b1;
  for (int a = 0; a < NOISE_MAX_ATTEMPTS; a++) begin
    longint unsigned sent = ref_cycle;
    send(cmd);
    while (ref_cycle - sent < NOISE_ATTEMPT_CYCLES) begin
      pop_rsp(got_words, status, got, NOISE_ATTEMPT_CYCLES - (ref_cycle - sent));
      if (!got) break;
      if (status != ST_GOOD) continue;
      if (got_words.size() == 1 && got_words[0][27:24] == RSP_OK &&
          got_words[0][31:28] == cfg_hub_id[h] && got_words[0][19:12] == hdr_seq(cmd[0])) begin
        wait_commit(h, what);
        noise_armed[h] = 1'b0;
        if (!noise_executed[h]) fail($sformatf("%s: OK without a shift", what));
        return;
      end
      if (got_words[0][27:24] == RSP_OK) continue;
      fail($sformatf("%s: answer %s", what, show(got_words)));
      noise_armed[h] = 1'b0;
      return;
    end
  end
  noise_armed[h] = 1'b0;
  fail($sformatf("%s: no OK after %0d attempts", what, NOISE_MAX_ATTEMPTS));
endtask

task automatic test_shift_noise(int unsigned seed);
  localparam int unsigned ROUNDS = 3;
  word_t cmd[$];
  word_t data[$];
  void'($urandom(seed));
  for (int h = 0; h < NUM_HUBS; h++) model_counters_unknown(h);
  wire_0t.set_seed(seed * 7 + 1);
  wire_01.set_seed(seed * 11 + 2);
  wire_10.set_seed(seed * 13 + 3);
  wire_12.set_seed(seed * 17 + 4);
  wire_21.set_seed(seed * 19 + 5);
  tester.set_noise(1.0e-4);
  set_all_flips(1.0e-4);
  for (int r = 0; r < ROUNDS && !failed; r++) begin
    for (int h = 0; h < NUM_HUBS && !failed; h++) begin
      int unsigned bank = (r + h) % 2;
      int unsigned length = (h == LAST_HUB) ? 4096 : 256 * (r + 1) + 7;
      int unsigned seg = (h == LAST_HUB) ? pick_segment(h, 4096, 0) : (r + 2 * h) % hub_segs(h);
      noise_load_bank(h, bank, (length - 1) / 256 + 1, $sformatf("noise hub %0d round %0d", h, r));
      commit_cmd(cmd, h, seg, bank, 1'b1, length, model_seq_expected(h));
      noise_commit_until(h, cmd, $sformatf("noise hub %0d commit round %0d", h, r));
      sread_cmd(cmd, h, bank, (length - 1) / 256, r);
      noise_until(h, cmd, $sformatf("noise hub %0d read", h));
    end
  end
  tester.set_noise(0.0);
  set_all_flips(0.0);
  // credits at rest after one resync interval of clean packets through every hop
  ref_cycles(4096);
  for (int k = 0; k < 16; k++) expect_ping(LAST_HUB);
  ref_cycles(4096);
  for (int h = 0; h < NUM_HUBS; h++) begin
    apb_check_read(h, REG_LINK_STATUS, "LINK_STATUS after 16 clean packets");
  end
  if (tester.credits != 4) fail($sformatf("noise: tester holds %0d credits at rest", tester.credits));
  note($sformatf("noise: tester counted %0d framing, %0d crc, %0d stomped, %0d resyncs",
                 tester.n_frame_errors, tester.n_crc_errors, tester.n_stomped,
                 tester.n_resyncs));
  note($sformatf("noise: wire flips %0d %0d %0d %0d %0d", wire_0t.flips, wire_01.flips,
                 wire_10.flips, wire_12.flips, wire_21.flips));
  shift_wrap_up("noise");
endtask

// random traffic on the command path, one command in flight per hub and one past the last hub

localparam int unsigned RANDOM_SLOTS = NUM_HUBS + 1;
localparam int unsigned RANDOM_COMMANDS = 240;
localparam int unsigned RANDOM_RSP_TIMEOUT = 60_000;
localparam int unsigned RANDOM_SETTLE_CYCLES = 20_000;

// how an answer was accepted
localparam int unsigned MATCH_NONE = 0;
localparam int unsigned MATCH_MODEL = 1;
localparam int unsigned MATCH_BUSY = 2;
localparam int unsigned MATCH_BEFORE_RESET = 3;
localparam int unsigned MATCH_NO_ROUTE = 4;

word_t random_cmd[RANDOM_SLOTS][$];
bit random_open[RANDOM_SLOTS] = '{default: 1'b0};
bit random_resend[RANDOM_SLOTS] = '{default: 1'b0};
bit random_saw_busy[RANDOM_SLOTS] = '{default: 1'b0};
bit random_uncertain[RANDOM_SLOTS] = '{default: 1'b0};
word_t random_before_reset[RANDOM_SLOTS][$];
logic [31:0] random_before_mask[RANDOM_SLOTS];
longint unsigned random_sent[RANDOM_SLOTS];
int unsigned random_reset_hub = NUM_HUBS;
int unsigned random_matches[5] = '{default: 0};
int unsigned random_codes[16] = '{default: 0};
int unsigned random_lost = 0;
int unsigned random_other_bad = 0;
int unsigned random_resent = 0;
int unsigned random_gave_up = 0;
int unsigned random_xoffs = 0;
bit random_trace = 1'b0;

initial random_trace = $test$plusargs("random_trace");

// a half-bit flip on the answer wire once the tester holds the header of a packet
bit lose_request = 1'b0;
int unsigned lose_flips = 0;

initial begin
  forever begin
    while (!lose_request) @(lose_request);
    lose_one_answer();
    lose_request = 1'b0;
  end
end

task automatic lose_one_answer();
  int unsigned waited = 0;
  while (!tester.header_in_progress() && waited < RANDOM_RSP_TIMEOUT) begin
    @(posedge clk_ref);
    waited++;
  end
  if (!tester.header_in_progress()) return;
  wire_0t.flip_for_ns(4.0 * hub_period_ns[0]);
  lose_flips++;
endtask

function automatic int unsigned random_target(int unsigned t);
  return (t < NUM_HUBS) ? t : NUM_HUBS;
endfunction

function automatic bit random_seq_free(int unsigned seq);
  for (int t = 0; t < RANDOM_SLOTS; t++) begin
    if (random_open[t] && hdr_seq(random_cmd[t][0]) == seq) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic int unsigned random_free_seq();
  int unsigned seq;
  do seq = $urandom_range(255); while (!random_seq_free(seq));
  return seq;
endfunction

function automatic int unsigned valid_prefix(int unsigned h, int unsigned bank);
  int unsigned n = 0;
  while (n < CHUNKS_PER_BANK && bank_valid[h][bank][n]) n++;
  return n;
endfunction

// the answer depends on whether the running commit has ended when the header is decoded
function automatic bit busy_dependent(int unsigned h, word_t cmd[$]);
  int unsigned opcode = hdr_opcode(cmd[0]);
  int unsigned arg = hdr_arg(cmd[0]);
  if (h >= NUM_HUBS || !commit_busy[h] || hdr_length(cmd[0]) != expected_length(opcode))
    return 1'b0;
  if (opcode == OP_SHIFT_COMMIT) return seq_t'(hdr_seq(cmd[0])) == seq_expected[h];
  if (opcode == OP_SHIFT_LOAD || opcode == OP_SHIFT_READ)
    return arg[ARG_BANK_BIT] == commit_bank[h];
  return 1'b0;
endfunction

function automatic int unsigned random_read_addr(int unsigned h);
  case ($urandom_range(9))
    0: return REG_ID;
    1: return REG_PARAM;
    2: return REG_SEQ_STATE;
    3: return REG_IRQ_ENABLE;
    4: return REG_BOOT_CTRL;
    5: return REG_MARCH_LEN;
    6: return REG_MARCH_ELEM0 + $urandom_range(7);
    7: return REG_RECORD0 + $urandom_range(cfg_num_mems[h] - 1);
    8: return REG_IRQ_STATUS;
    default: return 10'h3f0;
  endcase
endfunction

function automatic int unsigned random_write_addr(int unsigned h);
  case ($urandom_range(9))
    0, 1: return REG_IRQ_ENABLE;
    2: return REG_MARCH_LEN;
    3: return REG_BOOT_CTRL;
    4: return REG_IRQ_STATUS;
    5: return REG_RECORD0 + $urandom_range(cfg_num_mems[h] - 1);
    6: return REG_ID;
    7: return 10'h3f0;
    default: return REG_MARCH_ELEM0 + $urandom_range(7);
  endcase
endfunction

// mostly the expected number, sometimes the last executed one or a wrong one
function automatic int unsigned random_state_seq(int unsigned h);
  int unsigned pick = $urandom_range(99);
  if (pick < 6 && seq_replay_valid[h]) return seq_last[h];
  if (pick < 10) return seq_t'(seq_expected[h] + 8'd3);
  return seq_expected[h];
endfunction

function automatic void random_new(int unsigned t);
  word_t data[$];
  int unsigned pick = $urandom_range(99);
  int unsigned bank = $urandom_range(1);
  int unsigned seq;
  if (t == NUM_HUBS) begin
    int unsigned opcode = $urandom_range(6);
    data = {};
    for (int w = 0; w < expected_length(opcode); w++) data.push_back($urandom);
    build_cmd(random_cmd[t], $urandom_range(NUM_HUBS, 15), opcode, random_free_seq(),
              $urandom_range(4095), data);
    return;
  end
  if (pick >= 24 && pick < 38) begin
    // register write
    int unsigned addr = random_write_addr(t);
    logic [31:0] value = $urandom;
    if (addr == REG_BOOT_CTRL) value[BOOT_START_BIT] = 1'b0;
    seq = random_state_seq(t);
    if (random_seq_free(seq)) write_cmd(random_cmd[t], t, addr, value, seq);
    else ping_cmd(random_cmd[t], t, random_free_seq());
  end else if (pick >= 38 && pick < 63) begin
    // load, mostly the first chunk still missing
    int unsigned chunk = valid_prefix(t, bank);
    if (chunk >= CHUNKS_PER_BANK || $urandom_range(9) < 4) chunk = $urandom_range(15);
    random_words(data);
    load_cmd(random_cmd[t], t, bank, chunk, data, random_free_seq());
  end else if (pick >= 63 && pick < 83) begin
    // commit, mostly of a length the bank holds
    int unsigned prefix;
    int unsigned length;
    int unsigned segment;
    int unsigned range = $urandom_range(99);
    if (valid_prefix(t, 1 - bank) > valid_prefix(t, bank) && $urandom_range(9) < 7) bank = 1 - bank;
    prefix = bank_captured[t][bank] ? 0 : valid_prefix(t, bank);
    if (range < 4) length = 0;
    else if (range < 8) length = $urandom_range(MAX_SHIFT_BITS + 1, 8191);
    else if (prefix > 0 && range < 80) length = $urandom_range(1, 256 * prefix);
    else length = $urandom_range(1, MAX_SHIFT_BITS);
    segment = $urandom_range(cfg_num_segs[t] - 1);
    if (is_lbist_segment(t, segment)) segment -= 2;
    if (cfg_num_segs[t] < MAX_SEGS && $urandom_range(99) < 8)
      segment = $urandom_range(cfg_num_segs[t], MAX_SEGS - 1);
    seq = random_state_seq(t);
    if (random_seq_free(seq))
      commit_cmd(random_cmd[t], t, segment, bank, $urandom_range(1), length, seq);
    else ping_cmd(random_cmd[t], t, random_free_seq());
  end else if (pick >= 83) begin
    // read, mostly of a chunk with data
    int unsigned prefix = valid_prefix(t, bank);
    int unsigned chunk = (prefix > 0 && $urandom_range(9) < 6) ? $urandom_range(prefix - 1) :
        $urandom_range(15);
    sread_cmd(random_cmd[t], t, bank, chunk, random_free_seq());
  end else if (pick < 10) begin
    ping_cmd(random_cmd[t], t, random_free_seq());
  end else begin
    read_cmd(random_cmd[t], t, random_read_addr(t), random_free_seq());
  end
endfunction

task automatic random_send(int unsigned t, bit fresh);
  if (t < NUM_HUBS && hdr_opcode(random_cmd[t][0]) == OP_SHIFT_COMMIT) begin
    noise_commit[t] = random_cmd[t];
    if (fresh) noise_executed[t] = 1'b0;
    noise_armed[t] = 1'b1;
    seg_commit_open[t] = 1'b1;
  end
  random_saw_busy[t] = busy_dependent(t, random_cmd[t]);
  random_open[t] = 1'b1;
  random_sent[t] = ref_cycle;
  if (!fresh) random_resent++;
  if (random_trace) note($sformatf("random: send %s (slot %0d)", show(random_cmd[t]), t));
  send(random_cmd[t]);
endtask

function automatic void random_expect(int unsigned t, bit commit, output word_t rsp[$]);
  if (t < NUM_HUBS) model_command_at(t, random_cmd[t], commit, rsp);
  else
    rsp = {rsp_header(cfg_hub_id[LAST_HUB], RSP_NO_ROUTE, 0, hdr_seq(random_cmd[t][0]),
                      hdr_hop(random_cmd[t][0]) - LAST_HUB)};
endfunction

function automatic logic [31:0] random_mask(int unsigned t);
  logic [31:0] data;
  logic [31:0] mask;
  if (t >= NUM_HUBS || hdr_opcode(random_cmd[t][0]) != OP_REG_READ) return '1;
  void'(model_reg_read(t, hdr_arg(random_cmd[t][0]) & 12'h3ff, data, mask));
  return mask;
endfunction

// the slot a packet answers, by responder and echoed sequence number
function automatic int unsigned random_slot_of(word_t got[$]);
  if (got.size() == 0) return RANDOM_SLOTS;
  for (int t = 0; t < RANDOM_SLOTS; t++) begin
    bit from_hub;
    if (!random_open[t] || hdr_seq(random_cmd[t][0]) != got[0][19:12]) continue;
    from_hub = got[0][31:28] == cfg_hub_id[(t < NUM_HUBS) ? t : LAST_HUB];
    if (random_uncertain[t] && random_reset_hub > 0 && random_reset_hub < NUM_HUBS)
      from_hub |= got[0][31:28] == cfg_hub_id[random_reset_hub-1];
    if (from_hub) return t;
  end
  return RANDOM_SLOTS;
endfunction

function automatic int unsigned random_match(int unsigned t, word_t got[$], bit header_only,
                                             output string reason);
  word_t expect_words[$];
  word_t seen[$];
  int unsigned seq = hdr_seq(random_cmd[t][0]);
  int unsigned target = random_target(t);
  string unused;
  random_expect(t, 1'b0, expect_words);
  if (header_only) begin
    seen = {got[0]};
    expect_words = {expect_words[0]};
  end else begin
    seen = got;
  end
  // the reset hub's own answers were made before its reset
  if (!(random_uncertain[t] && target == random_reset_hub) &&
      rsp_matches(expect_words, seen, random_mask(t), reason))
    return MATCH_MODEL;
  if (random_saw_busy[t] && seen.size() == 1 &&
      seen[0] == rsp_header(cfg_hub_id[t], RSP_BUSY, 0, seq, 0))
    return MATCH_BUSY;
  if (random_uncertain[t]) begin
    if (random_before_reset[t].size() > 0) begin
      if (header_only) expect_words = {random_before_reset[t][0]};
      else expect_words = random_before_reset[t];
      if (rsp_matches(expect_words, seen, random_before_mask[t], unused)) return MATCH_BEFORE_RESET;
    end
    if (random_reset_hub > 0 && seen.size() == 1 &&
        seen[0] == rsp_header(cfg_hub_id[random_reset_hub-1], RSP_NO_ROUTE, 0, seq,
                              hdr_hop(random_cmd[t][0]) - (random_reset_hub - 1)))
      return MATCH_NO_ROUTE;
  end
  if (reason == "") reason = "no alternative fits";
  return MATCH_NONE;
endfunction

function automatic void random_close(int unsigned t);
  random_open[t] = 1'b0;
  random_resend[t] = 1'b0;
  random_uncertain[t] = 1'b0;
  random_before_reset[t] = {};
  if (t < NUM_HUBS && hdr_opcode(random_cmd[t][0]) == OP_SHIFT_COMMIT) begin
    noise_armed[t] = 1'b0;
    if (!commit_busy[t] && !seg_active[t]) seg_commit_open[t] = 1'b0;
  end
endfunction

function automatic void random_answer(int unsigned t, word_t got[$]);
  word_t expect_words[$];
  string reason = "";
  int unsigned kind = random_match(t, got, 1'b0, reason);
  random_matches[kind]++;
  if (kind == MATCH_NONE) begin
    random_expect(t, 1'b0, expect_words);
    fail($sformatf("random: hub %0d command %s got %s, expected %s%s (%s)", random_target(t),
                   show(random_cmd[t]), show(got), show(expect_words),
                   random_saw_busy[t] ? " or BUSY" : "", reason));
  end else begin
    random_codes[got[0][27:24]]++;
    if (kind == MATCH_MODEL) random_expect(t, 1'b1, expect_words);
  end
  random_close(t);
endfunction

// an answer broken on the way: the command ran, and it is sent again with the same number
function automatic void random_broken(int unsigned t, word_t got[$]);
  word_t expect_words[$];
  string reason = "";
  int unsigned kind = random_match(t, got, 1'b1, reason);
  random_lost++;
  if (kind == MATCH_NONE) begin
    random_expect(t, 1'b0, expect_words);
    fail($sformatf("random: hub %0d command %s got the broken header %08h, expected %08h%s",
                   random_target(t), show(random_cmd[t]), got[0], expect_words[0],
                   random_saw_busy[t] ? " or BUSY" : ""));
    random_close(t);
    return;
  end
  if (kind == MATCH_MODEL) random_expect(t, 1'b1, expect_words);
  if (!random_uncertain[t]) random_resend[t] = 1'b1;
endfunction

// a command that the tester cut short never arrived whole, so it is sent again with the same number.
// Commands in flight across a reset are sent again once the reset has settled.
function automatic void random_gave_up_check(logic [31:0] header);
  for (int t = 0; t < RANDOM_SLOTS; t++) begin
    if (random_open[t] && random_cmd[t][0] == header) begin
      random_gave_up++;
      if (random_trace)
        note($sformatf("random: tester gave up on %s (slot %0d)", show(random_cmd[t]), t));
      if (!random_uncertain[t]) random_resend[t] = 1'b1;
      return;
    end
  end
  fail($sformatf("random: the tester gave up on %08h, which is not in flight", header));
endfunction

// one hub reset with commands in flight; the ones at or behind it may be lost or NO_ROUTE
task automatic random_reset(int unsigned k);
  bit ok;
  tester.wait_sent();
  ref_cycles($urandom_range(400));
  for (int t = 0; t < RANDOM_SLOTS; t++) begin
    if (random_open[t] && random_target(t) >= k) begin
      random_uncertain[t] = 1'b1;
      random_resend[t] = 1'b0;
      if (t == k) begin
        random_expect(t, 1'b0, random_before_reset[t]);
        random_before_mask[t] = random_mask(t);
      end
    end
  end
  random_reset_hub = k;
  note($sformatf("random: hub %0d reset with %0d commands in flight", k,
                 int'(random_open[0]) + int'(random_open[1]) + int'(random_open[2]) +
                 int'(random_open[3])));
  reset_hub(k, NEIGHBOUR_RESET_CYCLES);
  noise_executed[k] = 1'b0;
  wait_links_after_reset(k, ok);
  for (int t = 0; t < RANDOM_SLOTS; t++) random_sent[t] = ref_cycle;
endtask

task automatic test_shift_random(int unsigned seed);
  int unsigned answered = 0;
  int unsigned reset_at;
  int unsigned reset_target;
  bit reset_done = 1'b0;
  bit xoff_on = 1'b0;
  longint unsigned xoff_until = 0;
  longint unsigned settle_until = 0;
  word_t got_words[$];
  word_t gave_up_header;
  int unsigned status;
  bit got;
  string codes = "";
  void'($urandom(seed));
  reset_at = RANDOM_COMMANDS / 3 + $urandom_range(RANDOM_COMMANDS / 3);
  reset_target = $urandom_range(LAST_HUB);
  random_reset_hub = NUM_HUBS;
  while (!failed) begin
    int unsigned open_count = 0;
    for (int t = 0; t < RANDOM_SLOTS; t++) open_count += int'(random_open[t]);

    while (tester.take_gave_up(gave_up_header)) random_gave_up_check(gave_up_header);

    // new commands, and commands whose answer was broken or that the tester gave up on
    for (int t = 0; t < RANDOM_SLOTS; t++) begin
      if (random_open[t]) begin
        if (random_resend[t]) begin
          random_resend[t] = 1'b0;
          random_send(t, 1'b0);
        end
      end else if (answered + open_count < RANDOM_COMMANDS &&
                   (t < NUM_HUBS || $urandom_range(3) == 0)) begin
        random_new(t);
        random_send(t, 1'b1);
        open_count++;
      end
    end
    if (open_count == 0 && answered >= RANDOM_COMMANDS) break;

    // one reset per seed, right after a round of sends
    if (!reset_done && answered >= reset_at) begin
      tester.set_stop(1'b0);
      xoff_on = 1'b0;
      random_reset(reset_target);
      reset_done = 1'b1;
      settle_until = ref_cycle + RANDOM_SETTLE_CYCLES;
    end
    if (random_reset_hub < NUM_HUBS && ref_cycle > settle_until) begin
      for (int t = 0; t < RANDOM_SLOTS; t++) begin
        if (random_uncertain[t]) begin
          random_uncertain[t] = 1'b0;
          random_before_reset[t] = {};
          if (random_open[t]) random_resend[t] = 1'b1;
        end
      end
      random_reset_hub = NUM_HUBS;
    end

    // stop requests from the tester and broken answers at random times
    if (xoff_on && ref_cycle >= xoff_until) begin
      tester.set_stop(1'b0);
      xoff_on = 1'b0;
    end else if (!xoff_on && $urandom_range(99) == 0) begin
      tester.set_stop(1'b1);
      xoff_on = 1'b1;
      xoff_until = ref_cycle + $urandom_range(300, 4000);
      random_xoffs++;
      if (random_trace) note($sformatf("random: stop request until cycle %0d", xoff_until));
    end
    if (!lose_request && random_reset_hub == NUM_HUBS && $urandom_range(999) < 6) begin
      if (random_trace) note("random: next answer broken");
      lose_request = 1'b1;
    end

    for (int t = 0; t < RANDOM_SLOTS; t++) begin
      if (random_open[t] && !random_uncertain[t] &&
          ref_cycle - random_sent[t] > RANDOM_RSP_TIMEOUT) begin
        fail($sformatf("random: no answer to %s (hub %0d) within %0d cycles; tester credits %0d, stopped %0d, %0d lock losses, %0d framing errors, %0d START and %0d END toward the tester",
                       show(random_cmd[t]), random_target(t), RANDOM_RSP_TIMEOUT,
                       tester.credits, tester.stopped, tester.n_lock_losses,
                       tester.n_frame_errors, mon_rsp.n_start, mon_rsp.n_end));
        random_close(t);
      end
    end

    pop_rsp(got_words, status, got, 256);
    if (!got) continue;
    if (random_trace) note($sformatf("random: got %s (status %0d)", show(got_words), status));
    begin
      int unsigned t = random_slot_of(got_words);
      if (status != ST_GOOD) begin
        if (t == RANDOM_SLOTS) random_other_bad++;
        else random_broken(t, got_words);
      end else if (t == RANDOM_SLOTS) begin
        fail($sformatf("random: answer %s fits no command in flight", show(got_words)));
      end else begin
        random_answer(t, got_words);
        answered++;
      end
    end
  end
  tester.set_stop(1'b0);
  wait (!lose_request);

  for (int c = 0; c < 16; c++) begin
    if (random_codes[c] > 0) codes = {codes, $sformatf(" %s %0d", code_name(c), random_codes[c])};
  end
  note($sformatf("random: %0d answers:%s", answered, codes));
  note($sformatf("random: %0d by the model, %0d BUSY across a commit end, %0d from before the reset, %0d NO_ROUTE for the reset",
                 random_matches[MATCH_MODEL], random_matches[MATCH_BUSY],
                 random_matches[MATCH_BEFORE_RESET], random_matches[MATCH_NO_ROUTE]));
  note($sformatf("random: %0d answers broken, %0d commands given up by the tester, %0d resent, %0d other bad packets, %0d stop requests, %0d flips",
                 random_lost, random_gave_up, random_resent, random_other_bad, random_xoffs,
                 lose_flips));
  note($sformatf("random: commits done %0d, aborted %0d, cut by reset %0d",
                 seg_done_count[0] + seg_done_count[1] + seg_done_count[2],
                 seg_abort_count[0] + seg_abort_count[1] + seg_abort_count[2],
                 seg_reset_count[0] + seg_reset_count[1] + seg_reset_count[2]));

  // final state against the model
  for (int h = 0; h < NUM_HUBS; h++) begin
    if (commit_busy[h] || seg_active[h]) wait_commit(h, "random");
  end
  check_all_segments("at the end of random traffic");
  for (int h = 0; h < NUM_HUBS; h++) begin
    check_seq_state(h, "at the end of random traffic");
    apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE at the end");
    apb_check_read(h, REG_MARCH_LEN, "MARCH_LEN at the end");
    apb_check_read(h, REG_BOOT_CTRL, "BOOT_CTRL at the end");
    for (int e = 0; e < 8; e++) apb_check_read(h, REG_MARCH_ELEM0 + e, "MARCH_ELEM at the end");
    for (int m = 0; m < cfg_num_mems[h]; m++) apb_check_read(h, REG_RECORD0 + m, "RECORD at the end");
  end
endtask

// a shift command on the receive wire in the first cycle after a short reset of its hub
task automatic first_cycle_send(int unsigned h, word_t cmd[$]);
  int unsigned waited = 0;
  int unsigned upstream_starts = (h == 2) ? mon_dn0.n_start : mon_cmd.n_start;
  int unsigned target_starts = (h == 0) ? mon_cmd.n_start : (h == 1) ? mon_dn0.n_start :
      mon_dn1.n_start;
  if (h == 0) reset_hub_begin(h);
  send(cmd);
  if (h > 0) begin
    // the hub before forwards once the header is in; its link must not see 32 quiet bit times
    while (((h == 2) ? mon_dn0.n_start : mon_cmd.n_start) == upstream_starts && waited < 4000) begin
      @(posedge clk_ref);
      waited++;
    end
    ref_cycles(250);
    reset_hub_begin(h);
  end
  waited = 0;
  while (((h == 0) ? mon_cmd.n_start : (h == 1) ? mon_dn0.n_start : mon_dn1.n_start) ==
         target_starts && waited < 4000) begin
    @(posedge clk_ref);
    waited++;
  end
  if (waited >= 4000) fail($sformatf("first cycle: no START toward hub %0d", h));
  reset_hub_end(h);
endtask

// the receive side is not locked in the first cycle after reset, so the command leaves no trace
task automatic test_shift_first_cycle();
  for (int h = 0; h < NUM_HUBS && !failed; h++) begin
    word_t data[$];
    word_t load[$];
    word_t commit[$];
    word_t got_words[$];
    int unsigned status;
    bit got;
    bit ok;
    random_words(data);
    load_cmd(load, h, 0, 0, data, 8'h51);
    commit_cmd(commit, h, 0, 0, 1'b1, 1, 0);
    for (int kind = 0; kind < 2 && !failed; kind++) begin
      if (kind == 0) first_cycle_send(h, load);
      else first_cycle_send(h, commit);
      pop_rsp(got_words, status, got, QUIET_CYCLES);
      if (got)
        fail($sformatf("first cycle: hub %0d answered %s (status %0d) to a packet that began with its reset",
                       h, show(got_words), status));
      wait_links_after_reset(h, ok);
      check_seq_state(h, "after the first cycle command");
      if (kind == 0) begin
        read_chunk(h, 0, 0, "first cycle load");
        commit_now(h, 0, 0, 1'b0, 1, "first cycle load");
        sh_send("first cycle load again", load);
      end else begin
        sh_send("first cycle commit again", commit);
      end
      sh_drain("first cycle");
    end
  end
  shift_wrap_up("first cycle");
endtask

// every test runs in a process of its own, because Verilator inlines each task into its caller
// and a single selecting process became one C++ function too large to compile
// the processes wait for a flag in an event control loop, because Verilator 5.052 writes a wait
// on a string compare as C++ that does not compile, and wakes a process blocked in wait() at
// every evaluation

string shift_selected = "";
bit shift_started = 1'b0;
bit shift_finished = 1'b0;

function automatic bit is_shift_test(string name);
  case (name)
    "shift_single_hub0",
    "shift_single_hub1",
    "shift_single_hub2",
    "shift_read_all",
    "shift_sustained",
    "shift_alternate",
    "shift_codes",
    "shift_retry",
    "shift_hop_past_end",
    "shift_dr2",
    "shift_dr3",
    "shift_dr4",
    "shift_dr5",
    "shift_dr5_wake",
    "shift_r1",
    "shift_r2",
    "shift_l1",
    "shift_reset_hub0",
    "shift_reset_hub1",
    "shift_reset_hub2",
    "shift_first_cycle": return 1'b1;
    default:
    return (name.len() > 12 && name.substr(0, 11) == "shift_noise_") ||
        (name.len() > 13 && name.substr(0, 12) == "shift_random_");
  endcase
endfunction

task automatic run_shift_test(string name, output bit found);
  shift_model_setup();
  found = is_shift_test(name);
  if (!found) return;
  shift_selected = name;
  shift_started = 1'b1;
  while (!shift_finished) @(shift_finished);
endtask

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_single_hub0") begin
    test_shift_single(0);
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_single_hub1") begin
    test_shift_single(1);
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_single_hub2") begin
    test_shift_single(2);
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_read_all") begin
    test_shift_read_all();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_sustained") begin
    test_shift_sustained();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_alternate") begin
    test_shift_alternate();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_codes") begin
    test_shift_codes();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_retry") begin
    test_shift_retry();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_hop_past_end") begin
    test_shift_hop_past_end();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_dr2") begin
    test_shift_dr2();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_dr3") begin
    test_shift_dr3();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_dr4") begin
    test_shift_dr4();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_dr5") begin
    test_shift_dr5();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_dr5_wake") begin
    test_shift_dr5_wake();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_r1") begin
    test_shift_r1();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_r2") begin
    test_shift_r2();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_l1") begin
    test_shift_l1();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_reset_hub0") begin
    test_shift_reset(0);
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_reset_hub1") begin
    test_shift_reset(1);
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_reset_hub2") begin
    test_shift_reset(2);
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected.len() > 12 && shift_selected.substr(0, 11) == "shift_noise_") begin
    test_shift_noise(shift_selected.substr(12, shift_selected.len() - 1).atoi());
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected == "shift_first_cycle") begin
    test_shift_first_cycle();
    shift_finished = 1'b1;
  end
end

initial begin
  while (!shift_started) @(shift_started);
  if (shift_selected.len() > 13 && shift_selected.substr(0, 12) == "shift_random_") begin
    test_shift_random(shift_selected.substr(13, shift_selected.len() - 1).atoi());
    shift_finished = 1'b1;
  end
end
