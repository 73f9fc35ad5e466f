// directed and random cases of tb_sbr_link_port, selected by +test=NAME

function automatic bit is_test(string name);
  return test_name == name;
endfunction

function automatic bit test_starts(string prefix);
  return test_name.len() >= prefix.len() && test_name.substr(0, prefix.len() - 1) == prefix;
endfunction

task automatic configure_test();
  if (test_starts("link_random")) begin
    gap_prob[0] = 0.3;
    gap_prob[1] = 0.3;
    set_ready(READY_RANDOM, 0.6);
    u_wire_ab.set_jitter_ns(0.5 * period[0]);
    u_wire_ba.set_jitter_ns(0.5 * period[1]);
    watchdog_cycles = 2_000_000;
  end else if (test_starts("link_noise")) begin
    clean_mode  = 1'b0;
    gap_prob[0] = 0.1;
    gap_prob[1] = 0.1;
    set_ready(READY_RANDOM, 0.8);
    u_wire_ab.set_jitter_ns(0.5 * period[0]);
    u_wire_ba.set_jitter_ns(0.5 * period[1]);
    watchdog_cycles = 3_000_000;
  end else if (test_starts("link_resync16")) begin
    check_resync16 = 1'b1;
    set_ready(READY_RANDOM, 0.8);
    watchdog_cycles = 1_500_000;
  end else if (test_starts("link_lock_loss") || test_starts("link_reset") ||
               test_starts("link_down_held")) begin
    clean_mode = 1'b0;
    set_ready(READY_RANDOM, 0.8);
    watchdog_cycles = 1_000_000;
  end else if (test_starts("link_perf")) begin
    watchdog_cycles = 1_000_000;
  end else begin
    wire_delay_ns   = 160.0;
    watchdog_cycles = 1_000_000;
  end
  if (is_test("link_train")) wire_delay_ns = 3.0;
endtask

task automatic run_test();
  if (is_test("link_train")) test_train();
  else if (test_starts("link_random")) test_random();
  else if (is_test("link_resync16")) test_resync16();
  else if (is_test("link_frame_flit")) test_frame_flit();
  else if (is_test("link_frame_symbol")) test_frame_symbol();
  else if (is_test("link_frame_length")) test_frame_length();
  else if (is_test("link_token_pre")) test_token_loss(0);
  else if (is_test("link_token_mid")) test_token_loss(1);
  else if (is_test("link_token_post")) test_token_loss(2);
  else if (is_test("link_lost_marker")) test_lost_marker();
  else if (is_test("link_lost_rack")) test_lost_rack();
  else if (is_test("link_stale_rack")) test_stale_rack();
  else if (is_test("link_xon_lost")) test_xon_lost();
  else if (is_test("link_xoff_boundary")) test_xoff_boundary();
  else if (is_test("link_forged_token")) test_forged_token();
  else if (is_test("link_lock_loss")) test_lock_loss();
  else if (is_test("link_down_held")) test_down_held();
  else if (is_test("link_reset_a")) test_reset(0, 400);
  else if (is_test("link_reset_b")) test_reset(1, 400);
  else if (is_test("link_reset_short_a")) test_reset(0, 20);
  else if (is_test("link_reset_short_b")) test_reset(1, 20);
  else if (is_test("link_reset_one_a")) test_reset(0, 1);
  else if (is_test("link_reset_one_b")) test_reset(1, 1);
  else if (is_test("link_reset_two")) test_reset(0, 2);
  else if (is_test("link_reset_three")) test_reset(1, 3);
  else if (is_test("link_reset_pulses_a")) test_reset_pulses(0);
  else if (is_test("link_reset_pulses_b")) test_reset_pulses(1);
  else if (test_starts("link_noise")) test_noise();
  else if (test_starts("link_perf")) test_perf();
  else if (is_test("link_model_c1")) test_model_c1();
  else if (is_test("link_model_c2")) test_model_c2();
  else if (is_test("link_model_c3")) test_model_c3();
  else fail($sformatf("unknown test %s", test_name));
endtask

// training from reset
task automatic test_train();
  real start_t;
  start_t = $realtime;
  wait_up(4000, "training");
  $display("link UP after %0d cycles, markers %0d and %0d",
           int'(($realtime - start_t) / period[0]), markers[0], markers[1]);
  cycles(300);
  for (int p = 0; p < 2; p++) begin
    if (state[p].credits != BUF_DEPTH)
      fail($sformatf("port %0d credits %0d after training", p, state[p].credits));
    if (markers[p] == 0) fail($sformatf("port %0d trained without a resync marker", p));
    if (racks[1-p] == 0) fail($sformatf("port %0d trained without a RACK", p));
  end
  final_checks(0, 0);
endtask

// random clean traffic in both directions
task automatic test_random();
  wait_up(6000, "training");
  gen_random(0, 120, 10, 10);
  gen_random(1, 120, 10, 10);
  expected_stomps[0] = count_stomps(0);
  expected_stomps[1] = count_stomps(1);
  wait_sent(0, 1_500_000);
  wait_sent(1, 1_500_000);
  expected_stomps[0] = count_stomps(0);
  expected_stomps[1] = count_stomps(1);
  final_checks(0, 0);
endtask

// a marker after every 16th packet and credits back at rest
task automatic test_resync16();
  int first_markers[2];
  wait_up(6000, "training");
  cycles(200);
  first_markers[0] = markers[0];
  first_markers[1] = markers[1];
  for (int p = 0; p < 2; p++) begin
    for (int i = 0; i < 4 * RESYNC_PACKETS; i++) begin
      int length;
      length = int'(urand(p) % 4);
      gen_packet(p, length, (i % 7 == 3) ? END_STOMP : END_GOOD, 0);
    end
  end
  wait_sent(0, 1_000_000);
  wait_sent(1, 1_000_000);
  expected_stomps[0] = count_stomps(0);
  expected_stomps[1] = count_stomps(1);
  final_checks(0, 0);
  for (int p = 0; p < 2; p++) begin
    $display("port %0d sent %0d markers for %0d packets", p, markers[p] - first_markers[p],
             4 * RESYNC_PACKETS);
    if (markers[p] - first_markers[p] != 4)
      fail($sformatf(
           "port %0d sent %0d markers for 64 packets, 4 expected", p, markers[p] - first_markers[p]
           ));
  end
endtask

// expects the far end to ask for a resync and both senders to resync
task automatic expect_error_recovery(int line, int rreq_before, int markers_before[2]);
  int count;
  count = 0;
  while (count < 3000) begin
    cycles(1);
    count++;
    if (!state[1-line].rx_locked) begin
      fail($sformatf("port %0d receive side dropped to DOWN after a framing error", 1 - line));
      break;
    end
  end
  cycles(3000 - count);
  if (rreqs[1-line] == rreq_before)
    fail($sformatf("port %0d sent no RREQ after a framing error", 1 - line));
  if (markers[line] == markers_before[line])
    fail($sformatf("port %0d did not resync after RREQ", line));
  if (markers[1-line] == markers_before[1-line])
    fail($sformatf("port %0d did not resync after a framing error on its receive wire", 1 - line));
endtask

task automatic wait_bit_arm(int line);
  int count;
  count = 0;
  while (!bit_arm_hit[line]) begin
    cycles(1);
    count++;
    if (count > 200_000) begin
      fail("armed data bit never sent");
      return;
    end
  end
endtask

// half-bit flip inside a payload flit
task automatic test_frame_flit();
  int rreq_before;
  int markers_before[2];
  wait_up(6000, "training");
  for (int i = 0; i < 6; i++) gen_packet(0, 6, END_GOOD, 0);
  gen_random(1, 6, 0, 0);
  bit_arm_serial[0] = 2;
  bit_arm_flit[0] = 3;
  bit_arm_bit[0] = 10;
  bit_arm_halves[0] = 1;
  pkt_break[0][2] = 3;
  bit_arm[0] = 1'b1;
  wait_bit_arm(0);
  disarm(0, 1'b1);
  rreq_before = rreqs[1];
  markers_before = markers;
  expect_error_recovery(0, rreq_before, markers_before);
  final_checks(0, 1);
endtask

// a TOKEN inside a flit with one half-bit flipped
task automatic test_frame_symbol();
  int rreq_before;
  int markers_before[2];
  wait_up(6000, "training");
  for (int i = 0; i < 8; i++) begin
    gen_packet(0, 8, END_GOOD, 0);
    gen_packet(1, 8, END_GOOD, 0);
  end
  cycles(3000);
  rreq_before = rreqs[1];
  markers_before = markers;
  arm_symbol(0, ARM_FLIP_HALF, SYM_TOKEN, 0, 9, 1, $realtime);
  wait_arm(0, 200_000, "frame_symbol");
  if (arm_hit_serial[0] >= 0) pkt_break[0][arm_hit_serial[0]] = arm_hit_flit[0];
  disarm(0, 1'b1);
  disarm(1, 1'b0);
  expect_error_recovery(0, rreq_before, markers_before);
  final_checks(0, 1);
endtask

// header length field turned into 9 by a whole-bit flip
task automatic test_frame_length();
  int rreq_before;
  int markers_before[2];
  wait_up(6000, "training");
  gen_packet(0, 2, END_GOOD, 0);
  gen_packet(0, 1, END_GOOD, 0);
  gen_packet(0, 3, END_GOOD, 0);
  gen_packet(0, 0, END_GOOD, 0);
  pkt_break[0][1] = 1;
  pkt_no_trace_ok[0][1] = 1'b1;
  bit_arm_serial[0] = 1;
  bit_arm_flit[0] = 0;
  bit_arm_bit[0] = 23;
  bit_arm_halves[0] = 2;
  bit_arm[0] = 1'b1;
  rreq_before = rreqs[1];
  markers_before = markers;
  wait_bit_arm(0);
  disarm(0, 1'b1);
  expect_error_recovery(0, rreq_before, markers_before);
  final_checks(0, 1);
endtask

task automatic read_at(int port, real delay_ns);
  fork
    begin
      #(delay_ns);
      read_budget[port] = 1;
    end
  join_none
endtask

// a TOKEN lost around a resync: 0 before the marker, 1 crossing it, 2 right after the RACK
task automatic test_token_loss(int when);
  real end_t;
  real decode_t;
  real read_t;
  int  racks_before;
  wait_up(6000, "training");
  for (int i = 0; i < RESYNC_PACKETS - 1; i++) gen_packet(0, 0, END_GOOD, 0);
  wait_sent(0, 200_000);
  wait_quiet(100_000);
  ready_mode[1] = READY_HOLD;
  gen_packet(0, 1, END_GOOD, 0);
  if (when == 0) begin
    while (!(lp_serial[0] == RESYNC_PACKETS - 1 && lp_index[0] >= 1)) cycles(1);
    read_t = $realtime + wire_delay_ns + 20.0 * period[1];
  end else begin
    while (wire_packets_ended[0] < RESYNC_PACKETS) cycles(1);
    end_t = last_flit_end_t[0] + 64.0 * period[0];
    decode_t = end_t + wire_delay_ns + 64.0 * period[0] + 10.0 * period[1];
    // A TOKEN waits up to one symbol time behind the IDLE on the wire, and one
    // still owed at the decode is dropped, so the crossing read comes more than
    // a symbol time ahead of the decode.
    read_t = (when == 1) ? decode_t - 100.0 * period[1] : decode_t + 40.0 * period[1];
  end
  arm_symbol(1, ARM_REPLACE, SYM_TOKEN, SYM_IDLE, 0, 0, read_t);
  read_at(1, read_t - $realtime);
  racks_before = racks[1];
  wait_arm(1, 20_000, "token loss");
  $display("token lost: started at B %0f, marker at A %0f to %0f, RACK at B %0f",
           arm_hit_start_t[1], last_marker_start_t[0], last_marker_end_t[0], last_rack_end_t[1]);
  if (when == 2) begin
    if (arm_hit_start_t[1] < last_rack_end_t[1] - 64.0 * period[1] || racks[1] == racks_before)
      fail("the lost TOKEN did not follow the RACK");
    deficit[0] = 1;
  end
  cycles(3000);
  if (when == 1) begin
    if (racks[1] == racks_before || arm_hit_start_t[1] >= last_rack_end_t[1] - 64.0 * period[1])
      fail("the lost TOKEN did not leave ahead of the RACK");
    if (arm_hit_start_t[1] + wire_delay_ns + 64.0 * period[1] <= last_marker_start_t[0])
      fail("the lost TOKEN arrived before the marker left");
  end
  if (when == 2) begin
    // the lost credit stays lost until the next resync
    ready_mode[1] = READY_ALWAYS;
    cycles(1000);
    if (state[0].credits != BUF_DEPTH - 1)
      fail($sformatf("credits %0d after a TOKEN lost behind the RACK, 3 expected", state[0].credits
           ));
    racks_before = racks[1];
    for (int i = 0; i < RESYNC_PACKETS; i++) gen_packet(0, 0, END_GOOD, 0);
    while (racks[1] == racks_before) cycles(1);
    deficit[0] = 0;
  end
  final_checks(0, 0);
endtask

// marker replaced by IDLE: a new marker with the other id after the time-out
task automatic check_retry(real lost_t, int lost_id, int markers_before);
  int count;
  count = 0;
  while (markers[0] == markers_before) begin
    cycles(1);
    count++;
    if (count > 4 * RESYNC_TIMEOUT) begin
      fail("no new marker after a lost resync");
      return;
    end
  end
  $display("new marker %0d cycles after the lost one, id %0d then %0d",
           int'((last_marker_start_t[0] - lost_t) / period[0]), lost_id, marker_id[0]);
  if (marker_id[0] == lost_id) fail("the new marker kept the id");
  if (last_marker_start_t[0] - lost_t < RESYNC_TIMEOUT * period[0])
    fail("new marker before the time-out");
  if (last_marker_start_t[0] - lost_t > (RESYNC_TIMEOUT + 400) * period[0])
    fail("new marker long after the time-out");
endtask

task automatic test_lost_marker();
  int markers_before;
  int lost_id;
  wait_up(6000, "training");
  cycles(500);
  gen_random(0, 40, 0, 0);
  markers_before = markers[0];
  arm_symbol(0, ARM_REPLACE, -2, SYM_IDLE, 0, 0, $realtime);
  wait_arm(0, 400_000, "lost marker");
  lost_id = marker_id[0];
  check_retry(arm_hit_start_t[0], lost_id, markers_before + 1);
  final_checks(0, 0);
endtask

task automatic test_lost_rack();
  int markers_before;
  wait_up(6000, "training");
  cycles(500);
  gen_random(0, 40, 0, 0);
  arm_symbol(1, ARM_REPLACE, -3, SYM_IDLE, 0, 0, $realtime);
  wait_arm(1, 400_000, "lost RACK");
  markers_before = markers[0];
  check_retry(last_marker_start_t[0], marker_id[0], markers_before);
  final_checks(0, 0);
endtask

// RACK with the other id in place of the real one, then a stale RACK during the retry
task automatic test_stale_rack();
  int  markers_before;
  int  old_id;
  real retry_t;
  wait_up(6000, "training");
  cycles(500);
  gen_random(0, 40, 0, 0);
  arm_symbol(1, ARM_REPLACE, -3, -1, 0, 0, $realtime);
  wait_arm(1, 400_000, "stale RACK");
  markers_before = markers[0];
  old_id = marker_id[0];
  check_retry(last_marker_start_t[0], old_id, markers_before);
  retry_t = last_marker_end_t[0];
  markers_before = markers[0];
  arm_symbol(1, ARM_REPLACE, -1, int'(sym_rack(old_id[0], '0)), 0, 0, retry_t - wire_delay_ns);
  wait_arm(1, 20_000, "stale RACK during retry");
  cycles(RESYNC_TIMEOUT + 600);
  if (markers[0] != markers_before && wire_packets_ended[0] % RESYNC_PACKETS != 0)
    note($sformatf("%0d markers after the stale RACK", markers[0] - markers_before));
  final_checks(0, 0);
endtask

// XOFF while a packet is on the wire: the packet ends, no START until XON
task automatic test_xoff_boundary();
  real arrival_t;
  real xon_t;
  int  starts_before;
  int  ends_before;
  wait_up(6000, "training");
  for (int i = 0; i < 12; i++) gen_packet(0, 8, END_GOOD, 0);
  while (!(lp_in_packet[0] && lp_index[0] == 3)) cycles(1);
  ends_before = int'(wire_packets_ended[0]);
  @(posedge clk[1]);
  stop_req[1] <= 1'b1;
  while (xoffs[1] == 0) cycles(1);
  arrival_t = last_xoff_end_t[1] + wire_delay_ns + 16.0 * period[0];
  while (wire_packets_ended[0] == ends_before) cycles(1);
  if (aborts[0] != 0) fail("packet in progress ended with ABORT after XOFF");
  if (last_flit_end_t[0] - arrival_t > 8.0 * 330.0 * period[0])
    fail("packet in progress stalled after XOFF");
  starts_before = starts[0];
  cycles(2000);
  if (starts[0] != starts_before) fail("START sent while XOFF held");
  @(posedge clk[1]);
  stop_req[1] <= 1'b0;
  while (xons[1] == 0) cycles(1);
  xon_t = last_xon_end_t[1] + wire_delay_ns;
  while (starts[0] == starts_before) cycles(1);
  $display("START %0d cycles after XON arrived", int'((last_start_t[0] - xon_t) / period[0]));
  if (last_start_t[0] - xon_t > 160.0 * period[0]) fail("slow restart after XON");
  final_checks(0, 0);
endtask

// XON lost: the lease runs out 1,024 cycles after the last XOFF
task automatic test_xon_lost();
  real last_t;
  real arrival_t;
  int  starts_before;
  int  xoff_before;
  wait_up(6000, "training");
  for (int i = 0; i < 16; i++) gen_packet(0, 2, END_GOOD, 0);
  cycles(1000);
  @(posedge clk[1]);
  stop_req[1] <= 1'b1;
  while (xoffs[1] == 0) cycles(1);
  while ($realtime < last_xoff_end_t[1] + wire_delay_ns + 100.0 * period[0]) cycles(1);
  while (lp_in_packet[0]) cycles(1);
  starts_before = starts[0];
  xoff_before = xoffs[1];
  last_t = last_xoff_start_t[1];
  repeat (6) begin
    while (xoffs[1] == xoff_before) cycles(1);
    xoff_before = xoffs[1];
    $display("XOFF repeat after %0d cycles", int'((last_xoff_start_t[1] - last_t) / period[1]));
    if (last_xoff_start_t[1] - last_t > (XOFF_REPEAT + 72) * period[1] ||
        last_xoff_start_t[1] - last_t < (XOFF_REPEAT - 72) * period[1])
      fail("XOFF not repeated every 256 cycles");
    last_t = last_xoff_start_t[1];
  end
  if (starts[0] != starts_before) fail("START sent while XOFF held");
  arm_symbol(1, ARM_REPLACE, SYM_XON, SYM_IDLE, 0, 0, $realtime);
  @(posedge clk[1]);
  stop_req[1] <= 1'b0;
  wait_arm(1, 2000, "lost XON");
  arrival_t = last_xoff_end_t[1] + wire_delay_ns;
  while (starts[0] == starts_before) cycles(1);
  $display("START %0d cycles after the last XOFF arrived",
           int'((last_start_t[0] - arrival_t) / period[0]));
  if (last_start_t[0] - arrival_t < (XOFF_LEASE - 4) * period[0]) fail("lease ended early");
  if (last_start_t[0] - arrival_t > (XOFF_LEASE + 140) * period[0]) fail("lease ended late");
  final_checks(0, 0);
endtask

// forged TOKEN: saturates at rest, overfills the buffer under backpressure
task automatic test_forged_token();
  int serial;
  int count;
  wait_up(6000, "training");
  cycles(500);
  arm_symbol(1, ARM_REPLACE, -1, SYM_TOKEN, 0, 0, $realtime);
  wait_arm(1, 5000, "forged TOKEN at rest");
  cycles(400);
  if (state[0].credits != BUF_DEPTH)
    fail($sformatf("credits %0d after a forged TOKEN at rest", state[0].credits));
  ready_mode[1] = READY_HOLD;
  gen_packet(0, 8, END_GOOD, 0);
  gen_packet(0, 2, END_GOOD, 0);
  gen_packet(0, 0, END_GOOD, 0);
  serial = 0;
  count  = 0;
  while (!(wire_flits[0] == BUF_DEPTH && state[0].credits == 0)) begin
    cycles(1);
    count++;
    if (count > 20_000) begin
      fail("sender did not run out of credits");
      break;
    end
  end
  cycles(400);
  pkt_break[0][serial] = BUF_DEPTH;
  arm_symbol(1, ARM_REPLACE, -1, SYM_TOKEN, 0, 0, $realtime);
  wait_arm(1, 5000, "forged TOKEN");
  disarm(0, 1'b1);
  cycles(3000);
  $display("flits on the wire %0d, B framing errors %0d", wire_flits[0], counters[1].frame_errors);
  if (wire_flits[0] <= BUF_DEPTH) fail("no flit sent on the forged credit");
  ready_mode[1] = READY_ALWAYS;
  final_checks(0, 1);
endtask

// A to B wire cut past the lock time-out
task automatic test_lock_loss();
  real cut_t;
  real down_t;
  int  count;
  wait_up(6000, "training");
  gen_random(0, 60, 5, 5);
  gen_random(1, 60, 5, 5);
  cycles(6000);
  @(posedge clk[1]);
  cut_t = $realtime;
  wire_cut(0, 1'b1);
  count = 0;
  while (state[1].rx_locked) begin
    @(posedge clk[1]);
    count++;
    if (count > 1000) begin
      fail("B stayed locked on a cut wire");
      break;
    end
  end
  down_t = $realtime;
  $display("B lost lock %0d cycles after the cut",
           int'((down_t - cut_t - wire_delay_ns) / period[1]));
  if (down_t - cut_t - wire_delay_ns < (DOWN_BIT_TIMES * CYCLES_PER_BIT - 80) * period[1] ||
      down_t - cut_t - wire_delay_ns > (DOWN_BIT_TIMES * CYCLES_PER_BIT + 100) * period[1])
    fail("lock lost outside 32 bit times of a dead wire");
  repeat (3) @(posedge clk[1]);
  if (state[1].tx_up) fail("B send side UP with its receive side DOWN");
  cycles(600);
  wire_cut(0, 1'b0);
  wait_up(8000, "retraining");
  final_checks(-1, -1);
  $display("delivered after the cut: %0d and %0d good packets", delivered_good[0],
           delivered_good[1]);
endtask

// B loses lock while it sends a flit and reads four flits of A at that moment,
// so four TOKENs go into the rest of that flit
task automatic test_down_held();
  int count;
  wait_up(6000, "training");
  ready_mode[1] = READY_HOLD;
  for (int round = 0; round < 8; round++) begin
    gen_packet(0, BUF_DEPTH - 2, END_GOOD, 0);
    count = 0;
    while (wire_packets_ended[0] < round + 1 && count < 20_000) begin
      cycles(1);
      count++;
    end
    gen_packet(1, MAX_PAYLOAD, END_GOOD, 0);
    count = 0;
    while (!(lp_in_packet[1] && lp_index[1] == 0 && lp_bits[1] == 1) && count < 20_000) begin
      cycles(1);
      count++;
    end
    repeat (32 * round) @(posedge clk[1]);
    wire_cut(0, 1'b1);
    count = 0;
    while (state[1].rx_locked && count < 1000) begin
      @(posedge clk[1]);
      count++;
    end
    if (state[1].rx_locked) fail("B stayed locked on a cut wire");
    read_budget[1] = BUF_DEPTH;
    cycles(600);
    wire_cut(0, 1'b0);
    wait_up(8000, "retraining");
  end
  final_checks(-1, -1);
endtask

// port state after its last reset edge
function automatic void check_reset_state(int port);
  if (state[port] !== '0)
    fail($sformatf("port %0d after reset: rx_locked %b tx_up %b credits %0d", port,
                   state[port].rx_locked, state[port].tx_up, state[port].credits));
  if (counters[port] !== '0) fail($sformatf("port %0d counters not cleared by reset", port));
  if (tx_line[port] !== 1'b0) fail($sformatf("port %0d drives its wire after reset", port));
  if (rx_valid[port] !== 1'b0) fail($sformatf("port %0d offers a received flit after reset", port));
endfunction

// reset of one end in mid-traffic, with a flit offered in the first cycle after reset
task automatic test_reset(int port, int length);
  real reset_t;
  real down_t;
  int  count;
  int  accepted;
  wait_up(6000, "training");
  gen_random(0, 50, 5, 5);
  gen_random(1, 50, 5, 5);
  cycles(5000);
  while (!(lp_in_packet[port] && lp_index[port] >= 1)) cycles(1);
  allow_line_errors[port] = 1'b1;
  @(posedge clk[port]);
  reset_t = $realtime;
  rst_n[port] <= 1'b0;
  if (length > 2) repeat (length - 2) @(posedge clk[port]);
  gate_on_up[port] = 1'b0;
  repeat ((length > 2) ? 2 : length) @(posedge clk[port]);
  rx_packet[1-port].delete();
  rx_packet_t[1-port].delete();
  rst_n[port] <= 1'b1;
  #(0.01);
  if (!tx_valid[port]) fail("no flit offered at reset release");
  accepted = offer_index[port];
  if (length <= 3) check_reset_state(port);
  @(posedge clk[port]);
  #(0.01);
  if (length <= 3 && offer_index[port] == accepted)
    fail("flit offered in the first cycle after reset not taken");
  @(posedge clk[port]);
  #(0.01);
  if (offer_index[port] == accepted) fail("flit offered in the first cycle after reset not taken");
  gate_on_up[port] = 1'b1;
  if (length > DOWN_BIT_TIMES * CYCLES_PER_BIT) begin
    down_t = last_far_unlock_t[1-port];
    if (down_t < reset_t) fail("far end stayed locked while this end was in reset");
    else begin
      $display("far end lost lock %0d cycles after the reset",
               int'((down_t - reset_t) / period[0]));
      if (down_t - reset_t > (DOWN_BIT_TIMES * CYCLES_PER_BIT + 100) * period[0] + wire_delay_ns)
        fail("far end lost lock late");
    end
  end
  wait_up(8000, "retraining after reset");
  allow_line_errors[port] = 1'b0;
  final_checks(-1, -1);
endtask

// 64 one-cycle resets of a sending port, the gap after each one cycle longer
// than the last, so that the reset edges fall at every cycle of a symbol
// A reset cuts the symbol on the wire, and the monitor can decode the cut
// half-bits as a data bit or as a repeated marker, so those two line checks
// are off on this line while the resets run.
task automatic test_reset_pulses(int port);
  wait_up(6000, "training");
  gen_random(0, 30, 5, 5);
  gen_random(1, 30, 5, 5);
  cycles(2000);
  while (!(lp_in_packet[port] && lp_index[port] >= 1)) cycles(1);
  allow_line_errors[port] = 1'b1;
  allow_cut_symbols[port] = 1'b1;
  for (int i = 0; i < 64; i++) begin
    @(posedge clk[port]);
    rst_n[port] <= 1'b0;
    @(posedge clk[port]);
    rst_n[port] <= 1'b1;
    #(0.01);
    check_reset_state(port);
    repeat (200 + i) @(posedge clk[port]);
  end
  rx_packet[1-port].delete();
  rx_packet_t[1-port].delete();
  wait_up(8000, "retraining after the resets");
  allow_line_errors[port] = 1'b0;
  allow_cut_symbols[port] = 1'b0;
  final_checks(-1, -1);
endtask

// random traffic through half-bit flips at 1e-4, then 16 clean packets
task automatic test_noise();
  int first_new[2];
  wait_up(6000, "training");
  wire_noise(1.0e-4);
  gen_random(0, 120, 5, 5);
  gen_random(1, 120, 5, 5);
  wait_sent(0, 2_000_000);
  wait_sent(1, 2_000_000);
  cycles(600);
  wire_noise(0.0);
  cycles(3000);
  $display("noise done: flips %0d and %0d, framing errors %0d and %0d, crc errors %0d and %0d",
           u_wire_ab.flips, u_wire_ba.flips, counters[0].frame_errors, counters[1].frame_errors,
           counters[0].crc_errors, counters[1].crc_errors);
  first_new[0] = pkt_first[0].size();
  first_new[1] = pkt_first[1].size();
  gen_random(0, RESYNC_PACKETS, 0, 0);
  gen_random(1, RESYNC_PACKETS, 0, 0);
  final_checks(-1, -1);
  for (int p = 0; p < 2; p++) begin
    if (last_good[p] != first_new[p] + RESYNC_PACKETS - 1)
      fail($sformatf(
           "dir %0d: last good packet %0d after the noise, %0d expected",
           p,
           last_good[p],
           first_new[p] + RESYNC_PACKETS - 1
           ));
  end
endtask

// credit round trip and busy fraction with back-to-back packets
task automatic test_perf();
  real land_t;
  longint busy0;
  longint total0;
  real fraction;
  wait_up(6000, "training");
  for (int i = 0; i < 48; i++) gen_packet(0, 8, END_GOOD, 0);
  while (wire_flits[0] == 0) cycles(1);
  land_t = last_flit_end_t[0] + wire_delay_ns;
  while ($realtime < land_t) cycles(1);
  busy0  = u_mon_ab.halves_busy;
  total0 = u_mon_ab.halves_total;
  wait_sent(0, 1_000_000);
  while (lp_in_packet[0]) cycles(1);
  fraction = real'(u_mon_ab.halves_busy - busy0) / real'(u_mon_ab.halves_total - total0);
  $display("FIGURE offset %0d%%: link busy %0.2f%% after the first flit landed", offset_percent,
           100.0 * fraction);
  if (round_trip_count > 0)
    $display(
        "FIGURE offset %0d%%: credit round trip %0.1f cycles mean, %0.1f to %0.1f over %0d flits",
        offset_percent,
        round_trip_sum / round_trip_count,
        round_trip_min,
        round_trip_max,
        round_trip_count
    );
  if (fraction < 0.95) fail($sformatf("link busy %0.2f%%, 95%% required", 100.0 * fraction));
  if (round_trip_count == 0) fail("no credit round trip measured");
  else if (round_trip_max >= 512.0) fail("credit round trip not under two flit times");
  final_checks(0, 0);
endtask

// C1 of the protocol models: a marker given up on DOWN and its late RACK
task automatic test_model_c1();
  int old_id;
  int markers_before;
  int count;
  wait_up(6000, "training");
  for (int i = 0; i < RESYNC_PACKETS - 1; i++) gen_packet(0, 0, END_GOOD, 0);
  wait_sent(0, 200_000);
  wait_quiet(100_000);
  ready_mode[1] = READY_HOLD;
  arm_symbol(1, ARM_REPLACE, -3, SYM_IDLE, 0, 0, $realtime);
  markers_before = markers[0];
  gen_packet(0, 0, END_GOOD, 0);
  gen_packet(0, 0, END_GOOD, 0);
  wait_arm(1, 20_000, "C1 RACK");
  // drop the receive wire so that DOWN comes after the packet and before the retry
  while (wire_packets_ended[0] < RESYNC_PACKETS + 1) cycles(1);
  wire_cut(1, 1'b1);
  $display("wire cut %0d cycles after the marker",
           int'(($realtime - last_marker_start_t[0]) / period[0]));
  count = 0;
  while (state[0].tx_up) begin
    cycles(1);
    count++;
    if (count > 1000) begin
      fail("A send side stayed UP with its receive wire dead");
      break;
    end
  end
  old_id = marker_id[0];
  cycles(50);
  wire_cut(1, 1'b0);
  markers_before = markers[0];
  count = 0;
  while (markers[0] == markers_before) begin
    cycles(1);
    count++;
    if (count > 4000) begin
      fail("no training marker after relock");
      break;
    end
  end
  $display("marker before DOWN id %0d, training marker id %0d", old_id, marker_id[0]);
  if (marker_id[0] == old_id) fail("training marker after DOWN kept the id of the marker given up");
  // the late RACK of the first marker, arriving after the new marker left
  arm_symbol(1, ARM_REPLACE, -1, int'(sym_rack(old_id[0], 3'(BUF_DEPTH))), 0, 0,
             last_marker_end_t[0] - wire_delay_ns);
  wait_arm(1, 20_000, "C1 late RACK");
  wait_up(6000, "C1 retraining");
  cycles(2000);
  $display("A credits %0d with 4 flits held at B", state[0].credits);
  if (state[0].credits != 0)
    fail($sformatf("A credits %0d with the B buffer full", state[0].credits));
  ready_mode[1] = READY_ALWAYS;
  final_checks(1, 0);
endtask

// C2: a slot read in the cycle the marker is decoded, swept over the cycles around it
task automatic test_model_c2();
  real marker_end_t;
  wait_up(6000, "training");
  ready_mode[1] = READY_HOLD;
  for (int k = -12; k <= 12; k++) begin
    int ends;
    int markers_before;
    ends = int'(wire_packets_ended[0]);
    gen_packet(0, 1, END_GOOD, 0);
    while (wire_packets_ended[0] == ends) cycles(1);
    cycles(400);
    read_budget[1] = 1;
    cycles(400);
    markers_before = markers[0];
    arm_symbol(1, ARM_REPLACE, -1, SYM_RREQ, 0, 0, $realtime);
    wait_arm(1, 5000, "C2 RREQ");
    while (markers[0] == markers_before) cycles(1);
    marker_end_t = last_marker_end_t[0];
    read_at(1, marker_end_t + wire_delay_ns + k * period[1] - $realtime);
    cycles(2500);
    if (state[0].credits != BUF_DEPTH - 1)
      fail($sformatf(
           "read %0d cycles from the marker end: credits %0d with one flit held, RACK free %0d",
           k,
           state[0].credits,
           last_rack_free[1]
           ));
    read_budget[1] = 1;
    cycles(600);
  end
  ready_mode[1] = READY_ALWAYS;
  final_checks(0, 0);
endtask

// C3: the RACK held back until a flit sent after the marker has arrived
task automatic test_model_c3();
  int markers_before;
  int flits_at_marker;
  int held;
  int free;
  wait_up(6000, "training");
  ready_mode[1] = READY_HOLD;
  gen_packet(0, 0, END_GOOD, 0);
  while (wire_packets_ended[0] == 0) cycles(1);
  cycles(400);
  markers_before = markers[0];
  arm_symbol(1, ARM_REPLACE, -1, SYM_RREQ, 0, 0, $realtime);
  wait_arm(1, 5000, "C3 RREQ");
  gen_packet(0, 0, END_GOOD, 0);
  while (markers[0] == markers_before) cycles(1);
  flits_at_marker = int'(marker_flits[0]);
  held = flits_at_marker - int'(real_reads[0] + o_adjust[0]);
  free = BUF_DEPTH - held;
  arm_symbol(1, ARM_REPLACE, -3, SYM_IDLE, 0, 0, $realtime);
  wait_arm(1, 5000, "C3 real RACK");
  while (wire_flits[0] < flits_at_marker + 1) cycles(1);
  while ($realtime < last_flit_end_t[0] + wire_delay_ns + 40.0 * period[1]) cycles(1);
  $display("marker with %0d flits held, %0d flits started after it, forged RACK(%0d,%0d)", held,
           int'(wire_flit_starts[0]) - flits_at_marker, marker_id[0], free);
  arm_symbol(1, ARM_REPLACE, -1, int'(sym_rack(marker_id[0][0], 3'(free))), 0, 0, $realtime);
  wait_arm(1, 5000, "C3 late RACK");
  cycles(2000);
  held = int'(wire_flits[0] - real_reads[0] - o_adjust[0]);
  $display("A credits %0d with %0d flits held at B", state[0].credits, held);
  if (state[0].credits + held != BUF_DEPTH)
    fail($sformatf("A credits %0d with %0d flits held after a late RACK", state[0].credits, held));
  ready_mode[1] = READY_ALWAYS;
  final_checks(0, 0);
endtask
