`timescale 1ns / 1ps

module tb_sbr_link_port;
  import sbr_pkg::*;

  localparam real NOMINAL_NS = 2.0833;
  localparam int unsigned HEAD_SERIAL_W = 20;

  localparam int EV_BIT = 0;
  localparam int EV_SYM = 1;
  localparam int EV_BAD = 2;

  localparam int END_GOOD = 0;
  localparam int END_STOMP = 1;
  localparam int END_ABORT = 2;

  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_HOLD = 2;

  localparam int ARM_NONE = 0;
  localparam int ARM_REPLACE = 1;
  localparam int ARM_FLIP_HALF = 2;

  // test configuration
  string test_name;
  int unsigned seed;
  int offset_percent;
  real period[2];
  real phase_ns[2];
  real wire_delay_ns;
  bit clocks_on = 1'b0;
  bit clean_mode = 1'b1;
  bit gate_on_up[2];
  bit hold_source[2];
  real gap_prob[2];
  int ready_mode[2];
  real ready_prob[2];
  bit check_resync16 = 1'b0;
  bit check_rack = 1'b1;
  bit trace = 1'b0;
  longint watchdog_cycles = 400_000;

  // results
  int errors = 0;
  string first_error = "";
  int notes = 0;

  // random streams: 0 and 1 sources, 2 and 3 sinks, 4 test
  int unsigned rng[5];

  // clocks, resets and ports
  logic clk[2];
  logic rst_n[2];
  logic tx_line[2];
  logic rx_line[2];
  flit_t tx_flit[2];
  logic tx_valid[2];
  logic tx_ready[2];
  flit_t rx_flit[2];
  logic rx_valid[2];
  logic rx_ready[2];
  logic stop_req[2];
  logic counters_clear[2];
  link_state_t state[2];
  link_counters_t counters[2];
  logic link_event[2];

  // sent packets, per source port
  flit_t gen_flits[2][$];
  int flit_packet[2][$];
  real accept_t[2][$];
  int pkt_first[2][$];
  int pkt_count[2][$];
  int pkt_end[2][$];
  bit pkt_live[2][$];
  int pkt_break[2][$];
  bit pkt_no_trace_ok[2][$];
  real pkt_abort_t[2][$];
  int offer_index[2];
  longint accepted_flits[2];

  // line parser state, per line (index is the sending port)
  bit lp_in_packet[2];
  int lp_bits[2];
  logic [31:0] lp_flit[2];
  int lp_index[2];
  int lp_length[2];
  logic [15:0] lp_crc[2];
  int lp_serial[2];
  bit lp_after_trailer[2];
  int lp_trailer[2];
  real lp_flit_start_t[2];
  int lp_last_serial[2];
  longint wire_flits[2];
  longint wire_flit_starts[2];
  longint wire_packets_ended[2];
  real last_flit_end_t[2];
  real last_token_end_t[2];
  real last_marker_end_t[2];
  real last_marker_start_t[2];
  real last_rack_end_t[2];
  real last_xoff_end_t[2];
  real last_xoff_start_t[2];
  real last_far_unlock_t[2];
  real last_xon_end_t[2];
  real last_start_t[2];
  real last_rreq_end_t[2];
  real last_abort_end_t[2];
  int tokens[2];
  int markers[2];
  int racks[2];
  int rreqs[2];
  int xoffs[2];
  int xons[2];
  int aborts[2];
  int starts[2];
  int bad_symbols[2];
  bit marker_out[2];
  int marker_id[2];
  int last_rack_id[2];
  int last_rack_free[2];
  longint marker_flits[2];
  longint marker_reads_low[2];
  longint marker_reads_high[2];
  bit need_marker[2];
  int previous_marker_id[2];
  real resync_trip_max[2];
  bit allow_line_errors[2];
  bit allow_cut_symbols[2];

  // symbol arming for splices and flips, per line
  int arm_action[2];
  int arm_match[2];
  int arm_with[2];
  real arm_after_t[2];
  int arm_in_flit[2];
  int arm_half[2];
  bit arm_hit[2];
  real arm_hit_start_t[2];
  int arm_hit_flit[2];
  int arm_hit_serial[2];

  // data bit flip arming: packet serial, flit index, bit
  bit bit_arm[2];
  int bit_arm_serial[2];
  int bit_arm_flit[2];
  int bit_arm_bit[2];
  int bit_arm_halves[2];
  bit bit_arm_hit[2];
  int read_budget[2];

  // receive side, per direction (index is the sending port)
  flit_t rx_packet[2][$];
  real rx_packet_t[2][$];
  int expect_next[2];
  int last_good[2];
  longint reads[2];
  longint real_reads[2];
  real last_read_t[2];
  int delivered_good[2];
  int delivered_bad[2];
  int delivered_lone[2];
  int expected_stomps[2];
  longint o_adjust[2];
  bit inv_armed[2];
  bit rebase_needed[2];
  longint quiet_checks[2];
  real off_since_t[2];
  int deficit[2];

  // counters and events
  longint counter_increments[2];
  longint event_pulses[2];
  link_counters_t counters_prev[2];

  // figures
  real round_trip_sum;
  real round_trip_max;
  real round_trip_min;
  int round_trip_count;
  real flit_start_times[$];
  int token_seen_for_rt;

  sbr_link_port u_port_a (
      .i_clk(clk[0]),
      .i_rst_n(rst_n[0]),
      .i_rx(rx_line[0]),
      .o_tx(tx_line[0]),
      .o_rx_flit(rx_flit[0]),
      .o_rx_valid(rx_valid[0]),
      .i_rx_ready(rx_ready[0]),
      .i_tx_flit(tx_flit[0]),
      .i_tx_valid(tx_valid[0]),
      .o_tx_ready(tx_ready[0]),
      .i_stop_req(stop_req[0]),
      .i_counters_clear(counters_clear[0]),
      .o_state(state[0]),
      .o_counters(counters[0]),
      .o_link_event(link_event[0])
  );

  sbr_link_port u_port_b (
      .i_clk(clk[1]),
      .i_rst_n(rst_n[1]),
      .i_rx(rx_line[1]),
      .o_tx(tx_line[1]),
      .o_rx_flit(rx_flit[1]),
      .o_rx_valid(rx_valid[1]),
      .i_rx_ready(rx_ready[1]),
      .i_tx_flit(tx_flit[1]),
      .i_tx_valid(tx_valid[1]),
      .o_tx_ready(tx_ready[1]),
      .i_stop_req(stop_req[1]),
      .i_counters_clear(counters_clear[1]),
      .o_state(state[1]),
      .o_counters(counters[1]),
      .o_link_event(link_event[1])
  );

  sbr_wire #(
      .SEED(11)
  ) u_wire_ab (
      .i_a(tx_line[0]),
      .o_b(rx_line[1])
  );

  sbr_wire #(
      .SEED(23)
  ) u_wire_ba (
      .i_a(tx_line[1]),
      .o_b(rx_line[0])
  );

  sbr_line_mon u_mon_ab (
      .i_clk (clk[0]),
      .i_line(tx_line[0])
  );

  sbr_line_mon u_mon_ba (
      .i_clk (clk[1]),
      .i_line(tx_line[1])
  );

  // helpers

  function automatic int unsigned urand(int stream);
    int unsigned x;
    x = rng[stream];
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng[stream] = x;
    return x;
  endfunction

  function automatic real ureal(int stream);
    return real'(urand(stream)) / 4294967296.0;
  endfunction

  int seen_errors[string];

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (seen_errors.exists(message)) begin
      seen_errors[message]++;
      return;
    end
    seen_errors[message] = 1;
    if (errors <= 60) $display("%0.1f ns ERROR %s", $realtime, message);
  endfunction

  function automatic void note(string message);
    notes++;
    $display("%0.1f ns NOTE %s", $realtime, message);
  endfunction

  function automatic logic [15:0] crc_step(logic [15:0] crc, logic data_bit);
    return {crc[14:0], 1'b0} ^ ((crc[15] ^ data_bit) ? CRC_POLY : 16'h0000);
  endfunction

  function automatic logic [63:0] symbol_halves(sym_info_t info);
    logic [63:0] halves;
    logic [ 5:0] code;
    code = sym_code(info);
    halves = '0;
    halves[0] = 1'b1;
    halves[1] = 1'b1;
    halves[2] = 1'b1;
    halves[3] = 1'b0;
    for (int i = 0; i < 6; i++) begin
      halves[4+2*i] = !code[i];
      halves[5+2*i] = code[i];
    end
    return halves;
  endfunction

  function automatic real cycle_ns(int port);
    return period[port];
  endfunction

  function automatic string sym_name(int info);
    case (info)
      SYM_IDLE: return "IDLE";
      SYM_START: return "START";
      SYM_END: return "END";
      SYM_ABORT: return "ABORT";
      SYM_RESYNC0: return "RESYNC0";
      SYM_RESYNC1: return "RESYNC1";
      SYM_TOKEN: return "TOKEN";
      SYM_RREQ: return "RREQ";
      SYM_XOFF: return "XOFF";
      SYM_XON: return "XON";
      default: return $sformatf("RACK(%0d,%0d)", (info >> RACK_ID_BIT) & 1, info & 7);
    endcase
  endfunction

  function automatic bit inserted_symbol(int info);
    return info == SYM_TOKEN || info == SYM_RREQ || info == SYM_XOFF || info == SYM_XON ||
        (info & 5'h10) != 0;
  endfunction

  task automatic wire_splice(int line, real start_ns, logic [63:0] halves, int unsigned count);
    if (line == 0) u_wire_ab.splice(start_ns, halves, count);
    else u_wire_ba.splice(start_ns, halves, count);
  endtask

  task automatic wire_flip(int line, real start_ns, real width_ns);
    if (line == 0) u_wire_ab.flip_at_ns(start_ns, width_ns);
    else u_wire_ba.flip_at_ns(start_ns, width_ns);
  endtask

  task automatic wire_cut(int line, bit value);
    if (line == 0) u_wire_ab.set_cut(value);
    else u_wire_ba.set_cut(value);
  endtask

  task automatic wire_noise(real rate);
    u_wire_ab.set_flip_rate(rate);
    u_wire_ba.set_flip_rate(rate);
  endtask

  // packet generation

  function automatic void gen_packet(int port, int length, int end_kind, int abort_after);
    int serial;
    int bodies;
    flit_t flit;
    serial = pkt_first[port].size();
    pkt_first[port].push_back(gen_flits[port].size());
    flit.kind = KIND_HEAD;
    flit.data = {4'(urand(port)), 4'(urand(port)), 4'(length), HEAD_SERIAL_W'(serial)};
    gen_flits[port].push_back(flit);
    flit_packet[port].push_back(serial);
    accept_t[port].push_back(0.0);
    bodies = (end_kind == END_ABORT) ? abort_after - 1 : length;
    for (int i = 0; i < bodies; i++) begin
      flit.kind = KIND_BODY;
      flit.data = urand(port);
      gen_flits[port].push_back(flit);
      flit_packet[port].push_back(serial);
      accept_t[port].push_back(0.0);
    end
    if (end_kind == END_GOOD) begin
      flit.kind = KIND_END_GOOD;
      flit.data = urand(port);
    end else begin
      flit.kind = KIND_END_BAD;
      flit.data = urand(port);
      flit.data[END_TRAILER_SEEN_BIT] = (end_kind == END_STOMP);
    end
    gen_flits[port].push_back(flit);
    flit_packet[port].push_back(serial);
    accept_t[port].push_back(0.0);
    pkt_count[port].push_back(bodies + 2);
    pkt_end[port].push_back(end_kind);
    pkt_live[port].push_back(1'b0);
    pkt_break[port].push_back(-1);
    pkt_no_trace_ok[port].push_back(1'b0);
    pkt_abort_t[port].push_back(0.0);
  endfunction

  function automatic void gen_random(int port, int count, int stomp_percent, int abort_percent);
    for (int i = 0; i < count; i++) begin
      int length;
      int pick;
      length = int'(urand(port) % (MAX_PAYLOAD + 1));
      pick   = int'(urand(port) % 100);
      if (pick < stomp_percent) gen_packet(port, length, END_STOMP, 0);
      else if (pick < stomp_percent + abort_percent)
        gen_packet(port, length, END_ABORT, 1 + int'(urand(port) % (length + 1)));
      else gen_packet(port, length, END_GOOD, 0);
    end
  endfunction

  // stream sources and sinks
  for (genvar p = 0; p < 2; p++) begin : g_port
    initial clk[p] = 1'b0;

    initial begin
      wait (clocks_on);
      #(phase_ns[p]);
      forever #(period[p] / 2.0) clk[p] = ~clk[p];
    end

    always @(posedge clk[p]) begin
      bit accepted;
      int index;
      accepted = tx_valid[p] && tx_ready[p];
      if (accepted) begin
        index = offer_index[p];
        accept_t[p][index] = $realtime;
        if (gen_flits[p][index].kind != KIND_END_BAD ||
            gen_flits[p][index].data[END_TRAILER_SEEN_BIT])
          accepted_flits[p]++;
        // A header is taken after its last bit, so one whose bits are on the
        // wire when the send side goes DOWN is still sent whole.
        if (gen_flits[p][index].kind == KIND_HEAD)
          pkt_live[p][flit_packet[p][index]] = state[p].tx_up ||
              (lp_in_packet[p] && lp_index[p] == 0 && lp_bits[p] != 0);
        offer_index[p]++;
      end
      if (tx_valid[p] && !accepted) begin
        tx_valid[p] <= 1'b1;
      end else begin
        index = offer_index[p];
        if (index < gen_flits[p].size() && !hold_source[p] &&
            (gen_flits[p][index].kind != KIND_HEAD || !gate_on_up[p] || state[p].tx_up) &&
            ureal(
                p
            ) >= gap_prob[p]) begin
          tx_flit[p]  <= gen_flits[p][index];
          tx_valid[p] <= 1'b1;
        end else begin
          tx_valid[p] <= 1'b0;
        end
      end
    end

    always @(posedge clk[p]) begin
      if (rx_valid[p] && rx_ready[p]) deliver(1 - p, rx_flit[p]);
      case (ready_mode[p])
        READY_ALWAYS: rx_ready[p] <= 1'b1;
        READY_RANDOM: rx_ready[p] <= ureal(2 + p) < ready_prob[p];
        default: rx_ready[p] <= read_budget[p] > 0;
      endcase
    end

    // receive stream holds its flit while stalled
    logic  stalled;
    flit_t stalled_flit;
    always @(posedge clk[p]) begin
      if (rst_n[p] && stalled && !(rx_valid[p] && rx_flit[p] == stalled_flit)) begin
        fail($sformatf("port %0d receive stream dropped or changed a flit while stalled", p));
      end
      stalled <= rst_n[p] && rx_valid[p] && !rx_ready[p];
      stalled_flit <= rx_flit[p];
    end

    // counters and events
    always @(posedge clk[p]) begin
      if (!rst_n[p]) begin
        counters_prev[p] <= '0;
      end else begin
        if (counters[p].frame_errors > counters_prev[p].frame_errors)
          counter_increments[p] += counters[p].frame_errors - counters_prev[p].frame_errors;
        if (counters[p].stomped > counters_prev[p].stomped)
          counter_increments[p] += counters[p].stomped - counters_prev[p].stomped;
        if (counters[p].crc_errors > counters_prev[p].crc_errors)
          counter_increments[p] += counters[p].crc_errors - counters_prev[p].crc_errors;
        if (link_event[p]) event_pulses[p]++;
        counters_prev[p] <= counters[p];
      end
    end

    // port state rules
    always @(posedge clk[p]) begin
      if (rst_n[p] && clocks_on) begin
        if (state[p].credits > CREDIT_W'(BUF_DEPTH))
          fail($sformatf("port %0d credits %0d above %0d", p, state[p].credits, BUF_DEPTH));
        if (!state[p].tx_up && state[p].credits != 0)
          fail($sformatf("port %0d send side DOWN with credits %0d", p, state[p].credits));
      end
    end

    // the send side follows its own receive side down
    a_down_follows :
    assert property (@(posedge clk[p]) disable iff (!rst_n[p])
        !state[p].rx_locked |-> ##[0:3] !state[p].tx_up)
    else fail($sformatf("port %0d send side UP while its receive side is DOWN", p));

    // a port in reset holds its wire low and takes no transfer
    logic in_reset = 1'b0;
    always @(posedge clk[p]) in_reset <= !rst_n[p];

    a_reset_quiet :
    assert property (@(posedge clk[p]) !rst_n[p] && in_reset |-> !tx_line[p] && !rx_valid[p])
    else fail($sformatf("port %0d drives its wire or receive stream in reset", p));

    a_reset_no_accept :
    assert property (@(posedge clk[p]) !rst_n[p] && in_reset |-> !tx_ready[p])
    else fail($sformatf("port %0d accepts a flit in reset", p));

    always @(posedge clk[p]) begin
      quiet_check(p);
      if (!rst_n[p]) previous_marker_id[p] = -1;
    end

    link_state_t state_seen;
    always @(posedge clk[p]) begin
      if (!state[p].rx_locked && state_seen.rx_locked) last_far_unlock_t[p] = $realtime;
      if (trace && (state[p].rx_locked != state_seen.rx_locked || state[p].tx_up != state_seen.tx_up))
        $display(
            "%0.1f ns port %0d rx_locked %b tx_up %b credits %0d",
            $realtime,
            p,
            state[p].rx_locked,
            state[p].tx_up,
            state[p].credits
        );
      state_seen <= state[p];
    end
  end

  // line parser

  always @(posedge clk[0]) begin
    int kind;
    int value;
    real start_t;
    real end_t;
    longint start_cycle;
    longint end_cycle;
    while (u_mon_ab.pop(
        kind, value, start_t, end_t, start_cycle, end_cycle
    ))
    parse_event(0, kind, value, start_t, end_t);
  end

  always @(posedge clk[1]) begin
    int kind;
    int value;
    real start_t;
    real end_t;
    longint start_cycle;
    longint end_cycle;
    while (u_mon_ba.pop(
        kind, value, start_t, end_t, start_cycle, end_cycle
    ))
    parse_event(1, kind, value, start_t, end_t);
  end

  function automatic longint sent_count(int line);
    return longint'(offer_index[line]);
  endfunction

  task automatic take_marker_reads(int line);
    real low_wait;
    low_wait = wire_delay_ns - 8.0 * period[line];
    if (low_wait < 0.0) low_wait = 0.0;
    fork
      begin
        #(low_wait);
        marker_reads_low[line] = real_reads[line] + o_adjust[line];
        #(8.0 * period[line] + 64.0 * period[1-line]);
        marker_reads_high[line] = real_reads[line] + o_adjust[line];
      end
    join_none
  endtask

  function automatic void line_flit_done(int line, real end_t);
    int serial;
    int first;
    wire_flits[line]++;
    last_flit_end_t[line] = end_t;
    serial = lp_serial[line];
    if (lp_index[line] == 0) begin
      lp_length[line] = int'(lp_flit[line][23:20]);
      serial = int'(lp_flit[line][HEAD_SERIAL_W-1:0]);
      lp_serial[line] = serial;
      if (serial >= pkt_first[line].size()) begin
        fail($sformatf("line %0d header with unknown serial %0d", line, serial));
        lp_serial[line] = -1;
      end else begin
        if (serial <= lp_last_serial[line])
          fail($sformatf("line %0d packet %0d sent again or out of order", line, serial));
        if (clean_mode) begin
          int next;
          next = lp_last_serial[line] + 1;
          while (next < serial && !pkt_live[line][next]) next++;
          if (serial != next)
            fail($sformatf("line %0d packet %0d sent, %0d expected", line, serial, next));
        end
        if (!pkt_live[line][serial])
          fail($sformatf("line %0d packet %0d sent after it was taken while DOWN", line, serial));
        lp_last_serial[line] = serial;
      end
    end
    if (lp_serial[line] >= 0) begin
      first = pkt_first[line][lp_serial[line]];
      if (lp_index[line] <= lp_length[line]) begin
        if (lp_index[line] >= pkt_count[line][lp_serial[line]] - 1) begin
          fail($sformatf(
               "line %0d packet %0d carries flit %0d past its end",
               line,
               lp_serial[line],
               lp_index[line]
               ));
        end else if (gen_flits[line][first+lp_index[line]].data != lp_flit[line]) begin
          fail($sformatf(
               "line %0d packet %0d flit %0d is %h, %h was sent",
               line,
               lp_serial[line],
               lp_index[line],
               lp_flit[line],
               gen_flits[line][first+lp_index[line]].data
               ));
        end
      end else if (lp_index[line] == lp_length[line] + 1) begin
        if (lp_flit[line] == {16'h0000, lp_crc[line]}) lp_trailer[line] = END_GOOD;
        else if (lp_flit[line] == {16'h0000, ~lp_crc[line]}) lp_trailer[line] = END_STOMP;
        else begin
          lp_trailer[line] = -1;
          fail($sformatf(
               "line %0d packet %0d trailer %h, crc %h",
               line,
               lp_serial[line],
               lp_flit[line],
               lp_crc[line]
               ));
        end
        lp_after_trailer[line] = 1'b1;
      end else begin
        fail($sformatf(
             "line %0d packet %0d has a data flit after its trailer", line, lp_serial[line]));
      end
    end
    lp_index[line]++;
  endfunction

  function automatic void line_packet_end(int line, bit abort, real end_t);
    int serial;
    wire_packets_ended[line]++;
    serial = lp_serial[line];
    if (serial >= 0) begin
      if (abort) begin
        pkt_abort_t[line][serial] = end_t;
        if (clean_mode && (pkt_end[line][serial] != END_ABORT ||
                           lp_index[line] != pkt_count[line][serial] - 1))
          fail($sformatf(
               "line %0d packet %0d ended with ABORT after %0d flits", line, serial, lp_index[line]
               ));
        if (pkt_end[line][serial] == END_ABORT && lp_index[line] > pkt_count[line][serial] - 1)
          fail($sformatf("line %0d packet %0d ABORT late", line, serial));
      end else begin
        if (!lp_after_trailer[line])
          fail($sformatf("line %0d packet %0d END without trailer", line, serial));
        else if (pkt_end[line][serial] == END_ABORT)
          fail($sformatf("line %0d packet %0d should have ended with ABORT", line, serial));
        else if (lp_trailer[line] != pkt_end[line][serial])
          fail($sformatf(
               "line %0d packet %0d trailer kind %0d, %0d expected",
               line,
               serial,
               lp_trailer[line],
               pkt_end[line][serial]
               ));
      end
    end
    lp_in_packet[line] = 1'b0;
    if (check_resync16 && wire_packets_ended[line] % RESYNC_PACKETS == 0) begin
      if (!marker_out[line] || ($realtime - last_marker_end_t[line] > 4096.0 * period[line]))
        need_marker[line] = 1'b1;
    end
  endfunction

  function automatic bit arm_matches(int line, int value);
    case (arm_match[line])
      -1: return value == SYM_IDLE;
      -2: return value == SYM_RESYNC0 || value == SYM_RESYNC1;
      -3: return (value & 5'h10) != 0;
      default: return value == arm_match[line];
    endcase
  endfunction

  task automatic arm_fire(int line, int info, real start_t, real end_t);
    real out_t;
    int  replacement;
    out_t = start_t + wire_delay_ns - $realtime;
    if (out_t < 0.0) begin
      fail($sformatf("line %0d splice too late by %0f ns, wire delay too short", line, -out_t));
      return;
    end
    replacement = arm_with[line];
    // a negative replacement is a RACK that carries the other id and no free slots
    if (replacement < 0) replacement = int'(sym_rack(!info[RACK_ID_BIT], '0));
    if (arm_action[line] == ARM_REPLACE) begin
      wire_splice(line, out_t, symbol_halves(sym_info_t'(replacement)), 16);
    end else begin
      wire_flip(line, out_t + arm_half[line] * 4.0 * period[line], 4.0 * period[line]);
    end
    arm_action[line] = ARM_NONE;
    arm_hit[line] = 1'b1;
    arm_hit_start_t[line] = start_t;
    arm_hit_flit[line] = lp_in_packet[line] ? lp_index[line] : -1;
    arm_hit_serial[line] = lp_in_packet[line] ? lp_serial[line] : -1;
    $display("%0.1f ns line %0d %s at %0f replaced or flipped (packet %0d flit %0d bit %0d)",
             $realtime, line, sym_name(info), start_t, arm_hit_serial[line], arm_hit_flit[line],
             lp_bits[line]);
  endtask

  task automatic parse_event(int line, int kind, int value, real start_t, real end_t);
    int other;
    other = 1 - line;
    if (kind == EV_BAD) begin
      bad_symbols[line]++;
      if (!allow_line_errors[line])
        fail($sformatf("port %0d sent a code violation or code error (%0d)", line, value));
      lp_in_packet[line] = 1'b0;
      lp_bits[line] = 0;
      return;
    end

    if (kind == EV_BIT) begin
      if (need_marker[line])
        fail($sformatf("line %0d data after the 16th packet without a resync marker", line));
      need_marker[line] = 1'b0;
      if (!lp_in_packet[line]) begin
        if (!allow_cut_symbols[line])
          fail($sformatf("port %0d sent a data bit outside a packet", line));
        return;
      end
      if (lp_after_trailer[line]) begin
        fail($sformatf("port %0d sent a data bit after the trailer", line));
        return;
      end
      if (bit_arm[line] &&
          (lp_index[line] == 0 ? lp_last_serial[line] + 1 : lp_serial[line]) == bit_arm_serial[line] &&
          lp_index[line] == bit_arm_flit[line] && lp_bits[line] == bit_arm_bit[line]) begin
        real out_t;
        out_t = start_t + wire_delay_ns - $realtime;
        if (out_t < 0.0) fail("bit flip too late, wire delay too short");
        else wire_flip(line, out_t, (end_t - start_t) * bit_arm_halves[line] / 2.0);
        bit_arm[line] = 1'b0;
        bit_arm_hit[line] = 1'b1;
      end
      if (lp_bits[line] == 0) begin
        lp_flit_start_t[line] = start_t;
        wire_flit_starts[line]++;
        if (line == 0) flit_start_times.push_back(start_t);
      end
      lp_flit[line][lp_bits[line]] = value[0];
      if (lp_index[line] <= lp_length[line] || lp_index[line] == 0)
        lp_crc[line] = crc_step(lp_crc[line], value[0]);
      lp_bits[line]++;
      if (lp_bits[line] == FLIT_BITS) begin
        lp_bits[line] = 0;
        line_flit_done(line, end_t);
      end
      return;
    end

    if (trace && value != SYM_IDLE)
      $display(
          "%0.1f ns line %0d %s (%0.1f to %0.1f) in flit bit %0d, credits %0d %0d",
          $realtime,
          line,
          sym_name(
              value
          ),
          start_t,
          end_t,
          lp_bits[line],
          state[0].credits,
          state[1].credits
      );
    if (arm_action[line] != ARM_NONE && start_t >= arm_after_t[line] && arm_matches(
            line, value
        ) && (arm_in_flit[line] == 0 || (arm_in_flit[line] == 1) == (lp_bits[line] != 0))) begin
      bit replaced;
      replaced = arm_action[line] == ARM_REPLACE;
      arm_fire(line, value, start_t, end_t);
      // a RACK that never arrives leaves the far sender's resync open
      if (replaced && (value & 5'h10) != 0) begin
        racks[line]++;
        return;
      end
    end

    if (lp_bits[line] != 0 && !inserted_symbol(value))
      fail($sformatf("port %0d sent %s inside a flit", line, sym_name(value)));

    case (value)
      SYM_IDLE: ;
      SYM_START: begin
        if (need_marker[line])
          fail($sformatf("line %0d START after the 16th packet without a resync marker", line));
        need_marker[line] = 1'b0;
        if (lp_in_packet[line]) fail($sformatf("port %0d sent START inside a packet", line));
        starts[line]++;
        last_start_t[line] = start_t;
        lp_in_packet[line] = 1'b1;
        lp_bits[line] = 0;
        lp_index[line] = 0;
        lp_length[line] = 0;
        lp_crc[line] = CRC_INIT;
        lp_serial[line] = -1;
        lp_after_trailer[line] = 1'b0;
      end
      SYM_END: begin
        if (!lp_in_packet[line]) fail($sformatf("port %0d sent END outside a packet", line));
        else line_packet_end(line, 1'b0, end_t);
      end
      SYM_ABORT: begin
        aborts[line]++;
        last_abort_end_t[line] = end_t;
        if (!lp_in_packet[line]) note($sformatf("port %0d sent ABORT outside a packet", line));
        else line_packet_end(line, 1'b1, end_t);
      end
      SYM_RESYNC0, SYM_RESYNC1: begin
        markers[line]++;
        need_marker[line] = 1'b0;
        if (previous_marker_id[line] == (value & 1) && !allow_cut_symbols[line])
          fail($sformatf("port %0d sent two markers in a row with id %0d", line, value & 1));
        previous_marker_id[line] = value & 1;
        marker_out[line] = 1'b1;
        marker_id[line] = value & 1;
        last_marker_start_t[line] = start_t;
        last_marker_end_t[line] = end_t;
        marker_flits[line] = wire_flits[line];
        take_marker_reads(line);
      end
      SYM_TOKEN: begin
        tokens[line]++;
        last_token_end_t[line] = end_t;
        if (line == 1 && token_seen_for_rt < flit_start_times.size() &&
            round_trip_count < 64 && markers[0] >= 1) begin
          real trip;
          trip = (end_t + wire_delay_ns - flit_start_times[token_seen_for_rt]) / period[0];
          round_trip_sum += trip;
          round_trip_count++;
          if (trip > round_trip_max) round_trip_max = trip;
          if (trip < round_trip_min) round_trip_min = trip;
        end
        if (line == 1) token_seen_for_rt++;
      end
      SYM_RREQ: begin
        rreqs[line]++;
        last_rreq_end_t[line] = end_t;
      end
      SYM_XOFF: begin
        xoffs[line]++;
        last_xoff_start_t[line] = start_t;
        last_xoff_end_t[line]   = end_t;
      end
      SYM_XON: begin
        xons[line]++;
        last_xon_end_t[line] = end_t;
      end
      default: begin
        int id;
        int free;
        id   = (value >> RACK_ID_BIT) & 1;
        free = value & 7;
        racks[line]++;
        last_rack_end_t[line] = end_t;
        last_rack_id[line] = id;
        last_rack_free[line] = free;
        if (marker_out[other] && id == marker_id[other]) begin
          real trip;
          marker_out[other] = 1'b0;
          trip = (end_t + wire_delay_ns - last_marker_start_t[other]) / period[other];
          if (trip > resync_trip_max[other]) resync_trip_max[other] = trip;
          if (clean_mode && trip >= RESYNC_TIMEOUT)
            fail($sformatf("port %0d marker answered %0d cycles after it left", other, int'(trip)));
          if (clean_mode && check_rack && inv_armed[other] && state[other].tx_up) begin
            longint pushed;
            longint high;
            longint low;
            pushed = marker_flits[other];
            high = pushed - marker_reads_low[other];
            low = pushed - marker_reads_high[other];
            if (free > BUF_DEPTH - low || free < BUF_DEPTH - high)
              fail($sformatf(
                   "line %0d RACK free %0d, receiver held %0d to %0d flits at the marker",
                   line,
                   free,
                   low,
                   high
                   ));
          end
        end else if (clean_mode && check_rack) begin
          fail($sformatf("line %0d RACK(%0d,%0d) without a matching marker", line, id, free));
        end
      end
    endcase
  endtask

  // receive stream scoreboard

  function automatic void deliver(int dir, flit_t flit);
    reads[dir]++;
    real_reads[dir]++;
    if (read_budget[1-dir] > 0) read_budget[1-dir]--;
    last_read_t[dir] = $realtime;
    if (rx_packet[dir].size() == 0 && flit.kind == KIND_BODY) begin
      fail($sformatf("dir %0d BODY outside a packet", dir));
      return;
    end
    if (rx_packet[dir].size() != 0 && flit.kind == KIND_HEAD) begin
      fail($sformatf("dir %0d HEAD inside a packet", dir));
      rx_packet[dir].delete();
      rx_packet_t[dir].delete();
    end
    rx_packet[dir].push_back(flit);
    rx_packet_t[dir].push_back($realtime);
    if (flit.kind == KIND_END_GOOD || flit.kind == KIND_END_BAD) begin
      if (trace) begin
        string text;
        text = "";
        for (int i = 0; i < rx_packet[dir].size(); i++)
        text = {text, $sformatf(" %0d:%h", rx_packet[dir][i].kind, rx_packet[dir][i].data)};
        $display("%0.1f ns dir %0d delivered%s", $realtime, dir, text);
      end
      if (clean_mode) check_clean(dir);
      else check_lossy(dir);
      rx_packet[dir].delete();
      rx_packet_t[dir].delete();
    end
  endfunction

  function automatic bit prefix_equal(int dir, int serial, int count);
    int first;
    first = pkt_first[dir][serial];
    for (int i = 0; i < count; i++) begin
      if (rx_packet[dir][i] != gen_flits[dir][first+i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_lossy(int dir);
    int size;
    int serial;
    size = rx_packet[dir].size();
    if (rx_packet[dir][size-1].kind == KIND_END_BAD) begin
      if (size == 1) delivered_lone[dir]++;
      else delivered_bad[dir]++;
      return;
    end
    if (rx_packet[dir][0].kind != KIND_HEAD) begin
      fail($sformatf("dir %0d END_GOOD without a header", dir));
      return;
    end
    serial = int'(rx_packet[dir][0].data[HEAD_SERIAL_W-1:0]);
    if (serial >= pkt_first[dir].size()) begin
      fail($sformatf("dir %0d END_GOOD packet with unknown serial %0d", dir, serial));
      return;
    end
    if (serial <= last_good[dir]) begin
      fail($sformatf(
           "dir %0d END_GOOD packet %0d duplicate or out of order (last %0d)",
           dir,
           serial,
           last_good[dir]
           ));
      return;
    end
    last_good[dir] = serial;
    if (pkt_end[dir][serial] != END_GOOD || size != pkt_count[dir][serial] || !prefix_equal(
            dir, serial, size - 1
        )) begin
      fail($sformatf("dir %0d END_GOOD packet %0d is not the packet sent", dir, serial));
      return;
    end
    delivered_good[dir]++;
  endfunction

  function automatic void check_clean(int dir);
    int size;
    int serial;
    int stored;
    int low;
    flit_t last;
    size   = rx_packet[dir].size();
    last   = rx_packet[dir][size-1];
    serial = expect_next[dir];
    while (serial < pkt_first[dir].size() && !pkt_live[dir][serial]) serial++;
    // a broken packet that left no trace
    while (serial < pkt_first[dir].size() &&
           (pkt_no_trace_ok[dir][serial] || pkt_break[dir][serial] == 0) &&
           rx_packet[dir][0].kind == KIND_HEAD &&
           int'(rx_packet[dir][0].data[HEAD_SERIAL_W-1:0]) != serial) begin
      $display("%0.1f ns dir %0d packet %0d left no trace", $realtime, dir, serial);
      serial++;
    end
    if (serial >= pkt_first[dir].size()) begin
      fail($sformatf("dir %0d packet delivered beyond the packets sent", dir));
      return;
    end
    expect_next[dir] = serial + 1;
    if (pkt_break[dir][serial] == 0) begin
      fail($sformatf(
           "dir %0d packet %0d broke before its header was stored but left a trace", dir, serial));
      return;
    end

    if (pkt_break[dir][serial] >= 0 || pkt_end[dir][serial] == END_ABORT) begin
      stored = (pkt_break[dir][serial] >= 0) ? pkt_break[dir][serial] : pkt_count[dir][serial] - 1;
      low = (stored > 0) ? stored - 1 : 0;
      if (last.kind != KIND_END_BAD || last.data != '0) begin
        fail($sformatf(
             "dir %0d packet %0d ends %0d data %h, END_BAD with data 0 expected",
             dir,
             serial,
             last.kind,
             last.data
             ));
        return;
      end
      if (size - 1 < low || size - 1 > stored || !prefix_equal(dir, serial, size - 1)) begin
        fail($sformatf(
             "dir %0d packet %0d delivered %0d flits before END_BAD, %0d to %0d expected",
             dir,
             serial,
             size - 1,
             low,
             stored
             ));
        return;
      end
      if (pkt_break[dir][serial] < 0 && stored > 0) begin
        real low_t;
        real high_t;
        low_t  = pkt_abort_t[dir][serial] + wire_delay_ns - 8.0 * period[dir];
        high_t = pkt_abort_t[dir][serial] + wire_delay_ns + 64.0 * period[1-dir];
        if (size - 1 == stored && rx_packet_t[dir][size-2] > high_t)
          fail($sformatf(
               "dir %0d packet %0d: newest flit was unread at ABORT but not retagged", dir, serial
               ));
        if (size - 1 == stored - 1 && rx_packet_t[dir][size-1] < low_t)
          fail($sformatf("dir %0d packet %0d: flit retagged before ABORT arrived", dir, serial));
      end
      // the pending bad end uses no slot
      if (size - 1 == stored) real_reads[dir]--;
      delivered_bad[dir]++;
      return;
    end

    if (size != pkt_count[dir][serial] || !prefix_equal(dir, serial, size - 1)) begin
      fail($sformatf(
           "dir %0d packet %0d delivered with %0d flits or different data", dir, serial, size));
      return;
    end
    if (pkt_end[dir][serial] == END_GOOD && last.kind != KIND_END_GOOD)
      fail($sformatf("dir %0d packet %0d ends %0d, END_GOOD expected", dir, serial, last.kind));
    if (pkt_end[dir][serial] == END_STOMP &&
        (last.kind != KIND_END_BAD || !last.data[END_TRAILER_SEEN_BIT]))
      fail($sformatf(
           "dir %0d packet %0d ends %0d data %h, stomped END_BAD expected",
           dir,
           serial,
           last.kind,
           last.data
           ));
    if (pkt_end[dir][serial] == END_GOOD) delivered_good[dir]++;
    else delivered_bad[dir]++;
  endfunction

  function automatic bit quiet_point(int dir);
    real now;
    real t;
    now = $realtime;
    t   = period[dir];
    if (!clean_mode || !rst_n[0] || !rst_n[1] || !state[dir].tx_up) return 1'b0;
    if (lp_bits[dir] != 0 || marker_out[dir]) return 1'b0;
    if (wire_flit_starts[dir] != accepted_flits[dir]) return 1'b0;
    if (now - last_flit_end_t[dir] < wire_delay_ns + 64.0 * t) return 1'b0;
    if (now - last_read_t[dir] < wire_delay_ns + 200.0 * t) return 1'b0;
    if (now - last_token_end_t[1-dir] < wire_delay_ns + 48.0 * t) return 1'b0;
    if (now - last_rack_end_t[1-dir] < wire_delay_ns + 48.0 * t) return 1'b0;
    if (now - last_marker_end_t[dir] < 2.0 * wire_delay_ns + 300.0 * t) return 1'b0;
    return 1'b1;
  endfunction

  // credit sum at quiet points of one direction
  // The TOKEN of a discarded flit may still be owed or on the line at a quiet
  // point, so a wrong sum counts only once it has held for a flit time.
  function automatic void quiet_check(int dir);
    real now;
    real t;
    longint held;
    now = $realtime;
    t   = period[dir];
    if (!quiet_point(dir)) begin
      off_since_t[dir] = -1.0;
      return;
    end
    if (rebase_needed[dir]) begin
      if (rx_valid[1-dir] || now - last_read_t[dir] < wire_delay_ns + 400.0 * t) return;
      o_adjust[dir] = wire_flits[dir] - real_reads[dir];
      rebase_needed[dir] = 1'b0;
      inv_armed[dir] = 1'b1;
      $display("%0.1f ns dir %0d drained, credit check armed again", now, dir);
    end
    if (!inv_armed[dir]) return;
    held = wire_flits[dir] - real_reads[dir] - o_adjust[dir];
    quiet_checks[dir]++;
    if (longint'(state[dir].credits) + held == BUF_DEPTH - deficit[dir]) begin
      off_since_t[dir] = -1.0;
    end else if (off_since_t[dir] < 0.0) begin
      off_since_t[dir] = now;
    end else if (now - off_since_t[dir] >= wire_delay_ns + 256.0 * t) begin
      fail($sformatf(
           "dir %0d at rest: C %0d + O %0d != %0d",
           dir,
           state[dir].credits,
           held,
           BUF_DEPTH - deficit[dir]
           ));
      inv_armed[dir] = 1'b0;
    end
  endfunction

  // test steps

  task automatic cycles(int count);
    repeat (count) @(posedge clk[0]);
  endtask

  task automatic reset_port(int port, int count);
    @(posedge clk[port]);
    rst_n[port] <= 1'b0;
    repeat (count) @(posedge clk[port]);
    rst_n[port] <= 1'b1;
  endtask

  task automatic wait_up(int limit, string what);
    int count;
    count = 0;
    while (!(state[0].tx_up && state[1].tx_up && state[0].rx_locked && state[1].rx_locked)) begin
      @(posedge clk[0]);
      count++;
      if (count > limit) begin
        fail($sformatf(
             "%s: link not UP after %0d cycles (A %b%b B %b%b)",
             what,
             limit,
             state[0].rx_locked,
             state[0].tx_up,
             state[1].rx_locked,
             state[1].tx_up
             ));
        return;
      end
    end
  endtask

  task automatic wait_sent(int port, int limit);
    int count;
    count = 0;
    while (offer_index[port] < gen_flits[port].size()) begin
      @(posedge clk[port]);
      count++;
      if (count > limit) begin
        fail($sformatf(
             "port %0d source stuck at flit %0d of %0d",
             port,
             offer_index[port],
             gen_flits[port].size()
             ));
        return;
      end
    end
  endtask

  // waits until both lines carry nothing but IDLE and both receive streams are empty
  task automatic wait_quiet(int limit);
    int count;
    int still;
    count = 0;
    still = 0;
    while (still < 600) begin
      @(posedge clk[0]);
      count++;
      if (lp_in_packet[0] || lp_in_packet[1] || rx_valid[0] || rx_valid[1] ||
          offer_index[0] < gen_flits[0].size() || offer_index[1] < gen_flits[1].size() ||
          $realtime - last_flit_end_t[0] < 100.0 * period[0] ||
          $realtime - last_flit_end_t[1] < 100.0 * period[1])
        still = 0;
      else still++;
      if (count > limit) begin
        fail($sformatf("link not quiet after %0d cycles", limit));
        return;
      end
    end
  endtask

  function automatic void set_ready(int mode, real prob);
    ready_mode[0] = mode;
    ready_mode[1] = mode;
    ready_prob[0] = prob;
    ready_prob[1] = prob;
  endfunction

  function automatic void disarm(int dir, bit flits_lost);
    inv_armed[dir] = 1'b0;
    rebase_needed[dir] = 1'b1;
    if (!flits_lost) rebase_needed[dir] = 1'b1;
  endfunction

  function automatic void arm_symbol(int line, int action, int match, int with_info, int half,
                                     int in_flit, real after_t);
    arm_action[line] = action;
    arm_match[line] = match;
    arm_with[line] = with_info;
    arm_half[line] = half;
    arm_in_flit[line] = in_flit;
    arm_after_t[line] = after_t;
    arm_hit[line] = 1'b0;
  endfunction

  task automatic wait_arm(int line, int limit, string what);
    int count;
    count = 0;
    while (!arm_hit[line]) begin
      @(posedge clk[0]);
      count++;
      if (count > limit) begin
        fail($sformatf("%s: no symbol to hit on line %0d", what, line));
        arm_action[line] = ARM_NONE;
        return;
      end
    end
  endtask

  // final rest check: both directions drained, credits back to four, counters as expected
  task automatic final_checks(int frame_a, int frame_b);
    set_ready(READY_ALWAYS, 1.0);
    hold_source[0] = 1'b0;
    hold_source[1] = 1'b0;
    stop_req[0] = 1'b0;
    stop_req[1] = 1'b0;
    wait_sent(0, 400_000);
    wait_sent(1, 400_000);
    wait_quiet(200_000);
    cycles(2 * RESYNC_TIMEOUT);
    for (int p = 0; p < 2; p++) begin
      if (!state[p].tx_up || !state[p].rx_locked) fail($sformatf("port %0d not UP at the end", p));
      if (state[p].credits != BUF_DEPTH)
        fail($sformatf("port %0d credits %0d at rest, %0d expected", p, state[p].credits, BUF_DEPTH
             ));
      if (rx_packet[1-p].size() != 0)
        fail($sformatf("dir %0d packet left open at the receive stream", 1 - p));
      if (frame_a >= 0 && clean_mode) begin
        if (counters[p].crc_errors != 0)
          fail($sformatf("port %0d counted %0d CRC errors", p, counters[p].crc_errors));
        if (counters[p].stomped != 8'(expected_stomps[1-p]))
          fail($sformatf(
               "port %0d counted %0d stomped packets, %0d sent",
               p,
               counters[p].stomped,
               expected_stomps[1-p]
               ));
        if (counters[p].frame_errors != 8'((p == 0) ? frame_a : frame_b))
          fail($sformatf(
               "port %0d counted %0d framing errors, %0d expected",
               p,
               counters[p].frame_errors,
               (p == 0) ? frame_a : frame_b
               ));
      end
      if (event_pulses[p] > counter_increments[p] ||
          (counter_increments[p] > 0 && event_pulses[p] == 0))
        fail($sformatf(
             "port %0d %0d link events for %0d counter increments",
             p,
             event_pulses[p],
             counter_increments[p]
             ));
      if (clean_mode) begin
        int live;
        live = 0;
        for (int i = 0; i < pkt_live[p].size(); i++)
        if (pkt_live[p][i] && !pkt_no_trace_ok[p][i] && pkt_break[p][i] != 0) live = i + 1;
        if (expect_next[p] < live)
          fail($sformatf("dir %0d delivered %0d packets of %0d", p, expect_next[p], live));
      end
    end
    $display(
        "dir 0: %0d good %0d bad %0d lone, %0d markers %0d tokens; dir 1: %0d good %0d bad %0d lone, %0d markers %0d tokens",
        delivered_good[0], delivered_bad[0], delivered_lone[0], markers[0], tokens[1],
        delivered_good[1], delivered_bad[1], delivered_lone[1], markers[1], tokens[0]);
    $display("quiet credit checks: %0d and %0d", quiet_checks[0], quiet_checks[1]);
    $display("longest marker to RACK: %0d and %0d cycles", int'(resync_trip_max[0]),
             int'(resync_trip_max[1]));
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1, "test failed");
    end
  endtask

  function automatic int count_stomps(int port);
    int count;
    count = 0;
    for (int i = 0; i < pkt_end[port].size(); i++)
    if (pkt_end[port][i] == END_STOMP && pkt_live[port][i]) count++;
    return count;
  endfunction

  `include "tb_sbr_link_port_tests.svh"

  initial begin
    int value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "link_train";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    for (int i = 0; i < 5; i++) rng[i] = 32'h9e37_79b9 * (seed + 1) + 32'h7f4a_7c15 * (i + 1);
    if ($value$plusargs("offset=%d", value)) offset_percent = value;
    else offset_percent = (int'(seed % 3) - 1) * 2;
    period[0] = NOMINAL_NS;
    period[1] = NOMINAL_NS / (1.0 + offset_percent / 100.0);
    phase_ns[0] = ureal(4) * period[0];
    phase_ns[1] = ureal(4) * period[1];
    wire_delay_ns = 3.0;
    for (int p = 0; p < 2; p++) begin
      rst_n[p] = 1'b0;
      tx_valid[p] = 1'b0;
      tx_flit[p] = '0;
      rx_ready[p] = 1'b0;
      stop_req[p] = 1'b0;
      counters_clear[p] = 1'b0;
      gate_on_up[p] = 1'b1;
      hold_source[p] = 1'b0;
      gap_prob[p] = 0.0;
      ready_mode[p] = READY_ALWAYS;
      ready_prob[p] = 1.0;
      offer_index[p] = 0;
      lp_last_serial[p] = -1;
      lp_serial[p] = -1;
      last_good[p] = -1;
      inv_armed[p] = 1'b1;
      arm_action[p] = ARM_NONE;
      allow_line_errors[p] = 1'b0;
      allow_cut_symbols[p] = 1'b0;
      last_flit_end_t[p] = -1.0e9;
      last_token_end_t[p] = -1.0e9;
      last_marker_end_t[p] = -1.0e9;
      last_rack_end_t[p] = -1.0e9;
      last_read_t[p] = -1.0e9;
      off_since_t[p] = -1.0;
      last_xoff_end_t[p] = -1.0e9;
      last_xon_end_t[p] = -1.0e9;
      last_far_unlock_t[p] = -1.0e9;
      previous_marker_id[p] = -1;
    end
    round_trip_min = 1.0e9;
    configure_test();
    if ($value$plusargs("jitter=%d", value)) begin
      u_wire_ab.set_jitter_ns(value / 100.0 * period[0]);
      u_wire_ba.set_jitter_ns(value / 100.0 * period[1]);
    end
    u_wire_ab.set_seed(seed * 7 + 1);
    u_wire_ba.set_seed(seed * 13 + 5);
    for (int line = 0; line < 2; line++) begin
      if (line == 0) begin
        u_wire_ab.set_delay_ns(wire_delay_ns);
        u_wire_ab.set_half_bit_ns(4.0 * period[0]);
      end else begin
        u_wire_ba.set_delay_ns(wire_delay_ns);
        u_wire_ba.set_half_bit_ns(4.0 * period[1]);
      end
    end
    $display("test %s seed %0d offset %0d%% periods %0f %0f phases %0f %0f wire delay %0f ns",
             test_name, seed, offset_percent, period[0], period[1], phase_ns[0], phase_ns[1],
             wire_delay_ns);
    clocks_on = 1'b1;
    fork
      begin
        repeat (8) @(posedge clk[0]);
        rst_n[0] <= 1'b1;
      end
      begin
        repeat (8) @(posedge clk[1]);
        rst_n[1] <= 1'b1;
      end
    join
    run_test();
    finish();
  end

  initial begin
    wait (clocks_on);
    #(watchdog_cycles * NOMINAL_NS);
    fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
    finish();
  end

endmodule
