`timescale 1ns / 1ps

module tb_sbr_tester #(
    parameter int unsigned SEED_A = 11,
    parameter int unsigned SEED_B = 29,
    parameter int B_PPM = 20000,
    parameter real B_DELAY_NS = 0.77,
    parameter real NOISE_RATE = 1.0e-4,
    parameter int unsigned NOISE_PACKETS = 150
);

  localparam int unsigned ST_GOOD = 0;
  localparam int unsigned ST_BAD_CRC = 1;
  localparam int unsigned ST_STOMPED = 2;
  localparam int unsigned ST_ABORTED = 3;
  localparam real WATCHDOG_NS = 40.0e6;
  localparam int unsigned RX_TIMEOUT = 40000;

  logic a_to_b;
  logic b_to_a;

  sbr_tester #(
      .CLK_PERIOD_NS(2.0833),
      .SEED(SEED_A)
  ) a (
      .o_tx(a_to_b),
      .i_rx(b_to_a)
  );

  sbr_tester #(
      .CLK_PERIOD_NS(2.0833),
      .SEED(SEED_B),
      .RATE_PPM(B_PPM),
      .START_DELAY_NS(B_DELAY_NS)
  ) b (
      .o_tx(b_to_a),
      .i_rx(a_to_b)
  );

  int errors = 0;
  string phase = "training";
  string first_error = "";
  int unsigned next_tag = 1;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (first_error == "") first_error = message;
      $error("%s", message);
    end
  endtask

  // header carries a unique tag in seq and arg, payload is derived from it
  function automatic logic [31:0] payload_word(int unsigned tag, int unsigned index);
    logic [31:0] word = tag * 32'h9e37_79b1 + index * 32'h7f4a_7c15;
    return word ^ (word >> 15);
  endfunction

  function automatic void make_packet(input int unsigned tag, input int unsigned length,
                                      output logic [31:0] words[$]);
    words.delete();
    words.push_back({4'h0, 4'h1, 4'(length), 8'(tag), 12'(tag >> 8)});
    for (int i = 0; i < length; i++) words.push_back(payload_word(tag, i));
  endfunction

  function automatic int unsigned tag_of(logic [31:0] header);
    return {12'h000, header[11:0], header[19:12]};
  endfunction

  // direction 0 is a to b, 1 is b to a
  task automatic send(input int dir, input logic [31:0] words[$], input int unsigned mode);
    if (dir == 0) a.send_packet(words, mode);
    else b.send_packet(words, mode);
  endtask

  task automatic receive(input int dir, output logic [31:0] words[$], output int unsigned status,
                         input int unsigned timeout, output bit got);
    if (dir == 0) b.get_packet(words, status, timeout, got);
    else a.get_packet(words, status, timeout, got);
  endtask

  function automatic bit same_words(logic [31:0] x[$], logic [31:0] y[$]);
    if (x.size() != y.size()) return 1'b0;
    foreach (x[i]) if (x[i] !== y[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string dir_name(int dir);
    return (dir == 0) ? "a->b" : "b->a";
  endfunction

  // clean traffic: every packet arrives in order with the outcome its mode asks for
  task automatic clean_stream(input int dir, input int unsigned count, input bit modes);
    logic [31:0] expected_words[$][$];
    int unsigned expected_status[$];
    fork
      begin
        for (int unsigned i = 0; i < count; i++) begin
          logic [31:0] words[$];
          logic [31:0] seen[$];
          int unsigned mode = modes ? (i % 4) : 0;
          make_packet(next_tag++, (i * 5 + dir) % 9, words);
          send(dir, words, mode);
          case (mode)
            1: expected_status.push_back(ST_STOMPED);
            2: expected_status.push_back(ST_BAD_CRC);
            3: expected_status.push_back(ST_ABORTED);
            default: expected_status.push_back(ST_GOOD);
          endcase
          seen = words;
          if (mode == 3) seen = {words[0]};
          expected_words.push_back(seen);
        end
      end
      begin
        for (int unsigned i = 0; i < count; i++) begin
          logic [31:0] words[$];
          int unsigned status;
          bit got;
          receive(dir, words, status, RX_TIMEOUT, got);
          check(got, $sformatf("%s packet %0d not received", dir_name(dir), i));
          if (!got) break;
          check(status == expected_status[i] && same_words(words, expected_words[i]), $sformatf(
                "%s packet %0d: tag %0d status %0d, expected tag %0d status %0d",
                dir_name(
                    dir
                ),
                i,
                tag_of(
                    words[0]
                ),
                status,
                tag_of(
                    expected_words[i][0]
                ),
                expected_status[i]
                ));
        end
      end
    join
  endtask

  task automatic clean_both(input int unsigned count, input bit modes);
    fork
      clean_stream(0, count, modes);
      clean_stream(1, count, modes);
    join
  endtask

  task automatic settle();
    a.wait_sent();
    b.wait_sent();
    a.wait_cycles(2000);
  endtask

  task automatic check_rest(input string where);
    check(a.link_up() && b.link_up(), {where, ": link not up"});
    check(a.credits == 4, $sformatf("%s: a credits %0d at rest", where, a.credits));
    check(b.credits == 4, $sformatf("%s: b credits %0d at rest", where, b.credits));
    check(a.rx_count() == 0 && b.rx_count() == 0, {where, ": packets left over"});
  endtask

  task automatic check_no_errors(input string where);
    check(a.n_frame_errors == 0 && b.n_frame_errors == 0, $sformatf(
          "%s: framing errors a %0d b %0d", where, a.n_frame_errors, b.n_frame_errors));
  endtask

  // noisy traffic: a good packet must carry exactly what was sent
  task automatic noisy_stream(input int dir, input int unsigned count, output int unsigned good,
                              output int unsigned bad);
    bit seen_tag[int unsigned];
    int unsigned first_tag = next_tag;
    next_tag += count;
    good = 0;
    bad  = 0;
    fork
      begin
        for (int unsigned i = 0; i < count; i++) begin
          logic [31:0] words[$];
          make_packet(first_tag + i, (i * 7 + dir) % 9, words);
          send(dir, words, 0);
        end
      end
      begin
        bit got = 1'b1;
        while (got) begin
          logic [31:0] words[$];
          logic [31:0] sent[$];
          int unsigned status;
          int unsigned tag;
          receive(dir, words, status, RX_TIMEOUT, got);
          if (got && status == ST_GOOD) begin
            tag = tag_of(words[0]);
            check(tag >= first_tag && tag < first_tag + count, $sformatf(
                  "%s good packet with unknown tag %0d", dir_name(dir), tag));
            if (tag >= first_tag && tag < first_tag + count)
              make_packet(tag, ((tag - first_tag) * 7 + dir) % 9, sent);
            check(same_words(words, sent), $sformatf(
                  "%s good packet %0d carries wrong data", dir_name(dir), tag));
            check(!seen_tag.exists(tag), $sformatf(
                  "%s good packet %0d delivered twice", dir_name(dir), tag));
            seen_tag[tag] = 1'b1;
            good++;
          end else if (got) bad++;
        end
      end
    join
  endtask

  // START on a's wire, sampled with a's clock: sync, then code 6'b100010 bit 0 first
  localparam logic [15:0] START_HALVES = 16'b1110_10_01_10_10_10_01;
  logic [63:0] a_wire_history = '0;
  int unsigned starts_seen = 0;

  always @(posedge a.clk) begin
    logic [63:0] expected;
    a_wire_history = {a_wire_history[62:0], a_to_b};
    for (int i = 0; i < 16; i++) expected[63-4*i-:4] = {4{START_HALVES[15-i]}};
    if (a_wire_history == expected) starts_seen++;
  end

  // crc-16 with this polynomial and start value over "123456789", msb first, is 0x29b1
  function automatic logic [15:0] crc_check_value();
    string text = "123456789";
    logic [15:0] crc = 16'hffff;
    for (int i = 0; i < text.len(); i++)
    for (int j = 7; j >= 0; j--) crc = a.crc_bit(crc, text[i][j]);
    return crc;
  endfunction

  initial begin
    #(WATCHDOG_NS);
    $display(
        "a: credits %0d up %0d active %0d index %0d occ %0d rs %0d/%0d  b: credits %0d up %0d active %0d occ %0d rs %0d/%0d rxstate %0d",
        a.credits, a.tx_up, a.cur_active, a.cur_index, a.rx_occupancy(), a.resync_outstanding,
        a.resync_due, b.credits, b.tx_up, b.cur_active, b.rx_occupancy(), b.resync_outstanding,
        b.resync_due, b.rx_state);
    $error("watchdog in phase %s", phase);
    $display("FAIL tb_sbr_tester: watchdog in phase %s", phase);
    $fatal(1);
  end

  initial begin
    bit up_a, up_b;
    int unsigned good0, bad0, good1, bad1;
    int unsigned resyncs;
    bit id_before;
    logic [31:0] words[$];
    int unsigned status;
    bit got;

    // training
    a.wait_link_up(20000, up_a);
    b.wait_link_up(20000, up_b);
    check(up_a && up_b, "links did not train");
    check(a.credits == 4 && b.credits == 4, "credits after training");
    check_no_errors("training");

    // every outcome both ways, past the periodic resync
    phase = "outcomes";
    clean_both(40, 1'b1);
    settle();
    check_rest("clean modes");
    check_no_errors("clean modes");
    check(a.n_resyncs >= 3 && b.n_resyncs >= 3, "no periodic resync");
    check(b.n_crc_errors == 10 && b.n_stomped == 10 && b.n_aborted == 10, $sformatf(
          "b outcome counters crc %0d stomped %0d aborted %0d",
          b.n_crc_errors,
          b.n_stomped,
          b.n_aborted
          ));

    // token dropped by its sender
    phase   = "dropped token";
    resyncs = a.n_resyncs;
    b.drop_next(0);
    clean_stream(0, 1, 1'b0);
    settle();
    check(a.credits == 3 || a.n_resyncs != resyncs, $sformatf(
          "dropped token: a credits %0d", a.credits));
    clean_both(17, 1'b0);
    settle();
    check_rest("dropped token");

    // token ignored by its receiver
    phase   = "ignored token";
    resyncs = b.n_resyncs;
    b.drop_next(3);
    clean_stream(1, 1, 1'b0);
    settle();
    check(b.credits == 3 || b.n_resyncs != resyncs, $sformatf(
          "ignored token: b credits %0d", b.credits));
    b.force_resync();
    settle();
    check_rest("ignored token");

    // every token of a packet lost: only the starvation timeout restarts it
    phase = "starved";
    repeat (4) b.drop_next(0);
    make_packet(next_tag++, 8, words);
    a.send_packet(words, 0);
    b.get_packet(words, status, 12000, got);
    check(got && status == ST_GOOD, "starved: packet not delivered");
    settle();
    check_rest("starved");

    // acknowledge dropped: the marker times out and is sent again with the other id
    phase = "dropped rack";
    resyncs = a.n_resyncs;
    id_before = a.resync_id;
    b.drop_next(1);
    b.drop_next(0);
    a.force_resync();
    clean_stream(0, 3, 1'b0);
    settle();
    check(a.n_resyncs == resyncs + 2, $sformatf("dropped rack: %0d resyncs", a.n_resyncs - resyncs
          ));
    check(a.resync_id == id_before, "dropped rack: marker id not toggled with each of the two markers");
    check_rest("dropped rack");

    // marker dropped
    phase = "dropped marker";
    resyncs = b.n_resyncs;
    id_before = b.resync_id;
    b.drop_next(2);
    b.force_resync();
    clean_stream(1, 3, 1'b0);
    settle();
    check(b.n_resyncs == resyncs + 2, $sformatf("dropped marker: %0d resyncs", b.n_resyncs - resyncs
          ));
    check(b.resync_id == id_before, "dropped marker: marker id not toggled with each of the two markers");
    check_rest("dropped marker");
    check_no_errors("drops");

    // receive buffer held: the sender stalls on credit, nothing is lost
    phase = "hold";
    b.set_hold(1'b1);
    a.force_resync();
    fork
      clean_stream(0, 3, 1'b0);
      begin
        a.wait_cycles(6000);
        check(b.rx_count() == 0 && a.credits == 0 && b.rx_occupancy() == 4, $sformatf(
              "hold: rx %0d credits %0d occupancy %0d", b.rx_count(), a.credits, b.rx_occupancy()));
        b.set_hold(1'b0);
      end
    join
    settle();
    check_rest("hold");
    check_no_errors("hold");

    // abort with the header still in the buffer: the header becomes the bad end
    b.set_hold(1'b1);
    make_packet(next_tag++, 3, words);
    a.send_packet(words, 3);
    a.wait_sent();
    a.wait_cycles(500);
    check(b.rx_occupancy() == 1, $sformatf("held abort: occupancy %0d", b.rx_occupancy()));
    b.set_hold(1'b0);
    b.get_packet(words, status, RX_TIMEOUT, got);
    check(got && status == ST_ABORTED && words.size() == 1 && tag_of(words[0]) == next_tag - 1,
          $sformatf("held abort: got %0d status %0d with %0d words", got, status, words.size()));
    settle();
    check_rest("held abort");

    // a token beyond the buffer depth is not counted
    b.forge_token();
    a.wait_cycles(500);
    check(a.credits == 4, $sformatf("forged token at rest: a credits %0d", a.credits));

    // stop: the packet in progress finishes, the next waits for XON
    phase = "stop";
    make_packet(next_tag++, 8, words);
    a.send_packet(words, 0);
    make_packet(next_tag++, 1, words);
    a.send_packet(words, 0);
    while (!a.cur_active) a.wait_cycles(1);
    b.set_stop(1'b1);
    a.wait_cycles(5000);
    check(b.rx_count() == 1, $sformatf("stop: %0d packets arrived", b.rx_count()));
    check(a.stopped, "stop: sender not stopped");
    b.set_stop(1'b0);
    b.get_packet(words, status, RX_TIMEOUT, got);
    b.get_packet(words, status, RX_TIMEOUT, got);
    check(got && status == ST_GOOD && tag_of(words[0]) == next_tag - 1, "stop: second packet");

    // stop lease runs out without XON
    phase = "lease";
    b.set_stop(1'b1);
    a.wait_cycles(600);
    b.stop_request = 1'b0;
    make_packet(next_tag++, 2, words);
    a.send_packet(words, 0);
    a.wait_cycles(600);
    check(b.rx_count() == 0, "lease: packet sent before the lease ran out");
    b.get_packet(words, status, 3000, got);
    check(got && status == ST_GOOD, "lease: packet not sent after the lease ran out");
    settle();
    check_rest("stop");
    check_no_errors("stop");

    // forged token into a held buffer: overflow is a framing error, the resync recovers
    phase = "forged token";
    b.set_hold(1'b1);
    make_packet(next_tag++, 8, words);
    a.send_packet(words, 0);
    while (a.credits != 0 || b.rx_occupancy() != 4) a.wait_cycles(1);
    b.forge_token();
    for (int i = 0; i < 3000 && b.n_frame_errors == 0; i++) a.wait_cycles(1);
    a.wait_cycles(3000);
    check(b.n_frame_errors == 1, $sformatf("forged token: %0d framing errors", b.n_frame_errors));
    b.set_hold(1'b0);
    b.get_packet(words, status, RX_TIMEOUT, got);
    check(got && status == ST_ABORTED && words.size() == 4, $sformatf(
          "forged token: status %0d with %0d words", status, words.size()));
    clean_both(17, 1'b0);
    settle();
    check_rest("forged token");

    // the other end drops its wire and the link trains again
    phase = "reset";
    a.reset_link(600);
    a.wait_link_up(20000, up_a);
    b.wait_link_up(20000, up_b);
    check(up_a && up_b, "reset: links did not train again");
    check(b.n_lock_losses == 1, $sformatf("reset: b lost lock %0d times", b.n_lock_losses));
    clean_both(5, 1'b0);
    settle();
    check_rest("reset");

    // link busy under sustained traffic
    phase = "busy";
    b.start_busy_measure();
    for (int i = 0; i < 12; i++) begin
      make_packet(next_tag++, 8, words);
      a.send_packet(words, 0);
    end
    a.wait_sent();
    b.stop_busy_measure();
    check(b.busy_cycles * 100 >= b.total_cycles * 95, $sformatf(
          "busy %0d of %0d cycles", b.busy_cycles, b.total_cycles));
    for (int i = 0; i < 12; i++) b.get_packet(words, status, RX_TIMEOUT, got);
    settle();

    // noise both ways, then the other clock offset
    phase = "noise";
    a.set_noise(NOISE_RATE);
    b.set_noise(NOISE_RATE);
    fork
      noisy_stream(0, NOISE_PACKETS, good0, bad0);
      noisy_stream(1, NOISE_PACKETS, good1, bad1);
    join
    a.set_noise(0.0);
    b.set_noise(0.0);
    $display("noise: a->b good %0d bad %0d, b->a good %0d bad %0d, framing errors a %0d b %0d",
             good0, bad0, good1, bad1, a.n_frame_errors, b.n_frame_errors);
    check(NOISE_RATE > 1.0e-4 || (good0 * 3 > NOISE_PACKETS * 2 && good1 * 3 > NOISE_PACKETS * 2),
          "noise: too few packets got through");
    a.wait_link_up(20000, up_a);
    b.wait_link_up(20000, up_b);
    b.set_rate_ppm(-20000);
    clean_both(20, 1'b1);
    settle();
    check_rest("after noise");

    check(crc_check_value() == 16'h29b1, $sformatf("crc check value %h", crc_check_value()));
    check(starts_seen > 100, $sformatf("START seen %0d times on the wire", starts_seen));
    $display("a: sent %0d resyncs %0d tokens %0d/%0d racks %0d/%0d frame %0d locklost %0d",
             a.n_sent, a.n_resyncs, a.n_tokens_sent, a.n_tokens_received, a.n_racks_sent,
             a.n_racks_taken, a.n_frame_errors, a.n_lock_losses);
    $display("b: sent %0d resyncs %0d tokens %0d/%0d racks %0d/%0d frame %0d locklost %0d",
             b.n_sent, b.n_resyncs, b.n_tokens_sent, b.n_tokens_received, b.n_racks_sent,
             b.n_racks_taken, b.n_frame_errors, b.n_lock_losses);
    if (errors == 0) $display("PASS tb_sbr_tester");
    else begin
      $display("FAIL tb_sbr_tester: %s", first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
