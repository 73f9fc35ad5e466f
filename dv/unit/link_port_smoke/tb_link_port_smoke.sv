module tb_link_port_smoke;
  import sbr_pkg::*;

  // two clocks 2% apart, in units of the simulator's time step
  localparam int unsigned HALF_A = 50;
  localparam int unsigned HALF_B = 51;
  localparam int unsigned WIRE_DELAY = 7;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned TRAIN_CYCLES = 8_000;
  localparam int unsigned PACKETS = 20;

  logic           clk_a;
  logic           clk_b;
  logic           rst_n_a;
  logic           rst_n_b;
  logic           tx_a;
  logic           tx_b;
  logic           wire_ab;
  logic           wire_ba;

  flit_t          rx_flit_a;
  logic           rx_valid_a;
  logic           rx_ready_a;
  flit_t          tx_flit_a;
  logic           tx_valid_a;
  logic           tx_ready_a;
  link_state_t    state_a;
  link_counters_t counters_a;
  logic           event_a;

  flit_t          rx_flit_b;
  logic           rx_valid_b;
  logic           rx_ready_b;
  flit_t          tx_flit_b;
  logic           tx_valid_b;
  logic           tx_ready_b;
  link_state_t    state_b;
  link_counters_t counters_b;
  logic           event_b;

  logic           stop_a;
  logic           stop_b;
  logic           clear_a;
  logic           clear_b;

  int unsigned    cycle;
  int unsigned    errors;
  string          first_error;
  bit             done = 1'b0;
  int unsigned    events_a;
  int unsigned    events_b;

  initial begin
    clk_a = 1'b0;
    forever #(HALF_A) clk_a = ~clk_a;
  end

  initial begin
    clk_b = 1'b0;
    #(HALF_A / 3);
    forever #(HALF_B) clk_b = ~clk_b;
  end

  always @(posedge clk_a) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      done = 1'b1;
      $display("FAIL unit_link_port_smoke: watchdog expired");
      $fatal(1);
    end
  end

  always @(posedge clk_a) if (rst_n_a && event_a) events_a++;
  always @(posedge clk_b) if (rst_n_b && event_b) events_b++;

  // wires with a transport delay
  always @(tx_a) wire_ab <= #(WIRE_DELAY) tx_a;
  always @(tx_b) wire_ba <= #(WIRE_DELAY) tx_b;

  sbr_link_port u_port_a (
      .i_clk           (clk_a),
      .i_rst_n         (rst_n_a),
      .i_rx            (wire_ba),
      .o_tx            (tx_a),
      .o_rx_flit       (rx_flit_a),
      .o_rx_valid      (rx_valid_a),
      .i_rx_ready      (rx_ready_a),
      .i_tx_flit       (tx_flit_a),
      .i_tx_valid      (tx_valid_a),
      .o_tx_ready      (tx_ready_a),
      .i_stop_req      (stop_a),
      .i_counters_clear(clear_a),
      .o_state         (state_a),
      .o_counters      (counters_a),
      .o_link_event    (event_a)
  );

  sbr_link_port u_port_b (
      .i_clk           (clk_b),
      .i_rst_n         (rst_n_b),
      .i_rx            (wire_ab),
      .o_tx            (tx_b),
      .o_rx_flit       (rx_flit_b),
      .o_rx_valid      (rx_valid_b),
      .i_rx_ready      (rx_ready_b),
      .i_tx_flit       (tx_flit_b),
      .i_tx_valid      (tx_valid_b),
      .o_tx_ready      (tx_ready_b),
      .i_stop_req      (stop_b),
      .i_counters_clear(clear_b),
      .o_state         (state_b),
      .o_counters      (counters_b),
      .o_link_event    (event_b)
  );

  tb_flit_source u_source_a (
      .i_clk  (clk_a),
      .o_flit (tx_flit_a),
      .o_valid(tx_valid_a),
      .i_ready(tx_ready_a)
  );

  tb_flit_source u_source_b (
      .i_clk  (clk_b),
      .o_flit (tx_flit_b),
      .o_valid(tx_valid_b),
      .i_ready(tx_ready_b)
  );

  tb_flit_sink u_sink_a (
      .i_clk  (clk_a),
      .i_flit (rx_flit_a),
      .i_valid(rx_valid_a),
      .o_ready(rx_ready_a)
  );

  tb_flit_sink u_sink_b (
      .i_clk  (clk_b),
      .i_flit (rx_flit_b),
      .i_valid(rx_valid_b),
      .o_ready(rx_ready_b)
  );

  // an assertion that stops the simulator still leaves a result line
  final begin
    if (!done) $display("FAIL unit_link_port_smoke: stopped by a failed assertion");
  end

  task automatic fail(input string reason);
    string text;
    text = $sformatf("%s", reason);
    if (errors == 0) first_error = text;
    errors++;
    $display("ERROR %s", text);
  endtask

  function automatic flit_t make_flit(input flit_kind_e kind, input logic [31:0] data);
    flit_t flit;
    flit.kind = kind;
    flit.data = data;
    return flit;
  endfunction

  // queue one packet at a source and its expected delivery at the far sink
  // outcome 0 good, 1 stomped trailer, 2 cut short with ABORT
  task automatic queue_packet(input bit from_a, input int outcome);
    flit_t flits[$];
    cmd_hdr_t header;
    header        = '0;
    header.hop    = 4'($urandom_range(15));
    header.opcode = 4'($urandom_range(5));
    header.length = 4'($urandom_range(MAX_PAYLOAD));
    header.seq    = 8'($urandom);
    header.arg    = 12'($urandom);
    flits.push_back(make_flit(KIND_HEAD, header));
    for (int i = 0; i < header.length; i++) flits.push_back(make_flit(KIND_BODY, $urandom));
    case (outcome)
      0: flits.push_back(make_flit(KIND_END_GOOD, '0));
      1: flits.push_back(make_flit(KIND_END_BAD, 32'h1));
      default: flits.push_back(make_flit(KIND_END_BAD, 32'h0));
    endcase
    if (from_a) begin
      foreach (flits[i]) u_source_a.queue.push_back(flits[i]);
      u_sink_b.add(flits, outcome);
    end else begin
      foreach (flits[i]) u_source_b.queue.push_back(flits[i]);
      u_sink_a.add(flits, outcome);
    end
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk_a);
  endtask

  task automatic check_rest(input string when);
    if (state_a.credits != CREDIT_W'(BUF_DEPTH) || state_b.credits != CREDIT_W'(BUF_DEPTH)) begin
      fail($sformatf("%s: credits %0d and %0d at rest", when, state_a.credits, state_b.credits));
    end
    if (!state_a.tx_up || !state_b.tx_up || !state_a.rx_locked || !state_b.rx_locked) begin
      fail($sformatf("%s: link not up", when));
    end
  endtask

  initial begin
    int waited;
    int delivered;
    cycle    = 0;
    errors   = 0;
    events_a = 0;
    events_b = 0;
    stop_a   = 1'b0;
    stop_b   = 1'b0;
    clear_a  = 1'b0;
    clear_b  = 1'b0;
    wire_ab  = 1'b0;
    wire_ba  = 1'b0;
    rst_n_a  = 1'b0;
    rst_n_b  = 1'b0;
    u_sink_a.name = "a";
    u_sink_b.name = "b";
    wait_cycles(5);
    rst_n_a = 1'b1;
    wait_cycles(17);
    rst_n_b = 1'b1;

    // training
    waited  = 0;
    while (!(state_a.tx_up && state_b.tx_up) && waited < TRAIN_CYCLES) begin
      wait_cycles(1);
      waited++;
    end
    if (!(state_a.tx_up && state_b.tx_up)) fail("link did not train");
    $display("smoke: trained after %0d cycles", waited);
    wait_cycles(600);
    check_rest("after training");

    // packets both ways, a lone END_BAD that must vanish, then one stomped
    // and one aborted packet each way
    u_source_a.queue.push_back(make_flit(KIND_END_BAD, 32'h0));
    for (int i = 0; i < PACKETS; i++) begin
      queue_packet(1'b1, 0);
      queue_packet(1'b0, 0);
    end
    queue_packet(1'b1, 1);
    queue_packet(1'b0, 1);
    queue_packet(1'b1, 2);
    queue_packet(1'b0, 2);
    queue_packet(1'b1, 0);
    queue_packet(1'b0, 0);

    // sources that stall inside packets, and slow receivers that keep the
    // buffers full, for part of the run
    u_source_a.gap_pct = 30;
    u_source_b.gap_pct = 30;
    u_sink_a.ready_pct = 20;
    u_sink_b.ready_pct = 20;
    wait_cycles(20_000);
    u_source_a.gap_pct = 0;
    u_source_b.gap_pct = 0;
    u_sink_a.ready_pct = 100;
    u_sink_b.ready_pct = 100;

    waited = 0;
    while ((u_sink_a.expect_flits.size() != 0 || u_sink_b.expect_flits.size() != 0) &&
           waited < 200_000) begin
      wait_cycles(1);
      waited++;
    end
    if (u_sink_a.expect_flits.size() != 0 || u_sink_b.expect_flits.size() != 0) begin
      fail($sformatf(
           "packets missing: %0d at a, %0d at b",
           u_sink_a.expect_flits.size(),
           u_sink_b.expect_flits.size()
           ));
    end
    wait_cycles(2_000);
    check_rest("after traffic");

    // one stomped packet each way, no other error
    if (counters_a.stomped != 8'd1 || counters_b.stomped != 8'd1 ||
        counters_a.crc_errors != 0 || counters_b.crc_errors != 0 ||
        counters_a.frame_errors != 0 || counters_b.frame_errors != 0) begin
      fail($sformatf("counters a %h b %h", counters_a, counters_b));
    end
    if (events_a != 1 || events_b != 1)
      fail($sformatf("link events %0d and %0d", events_a, events_b));

    // stop request at b holds a's new packets past several lease renewals
    stop_b = 1'b1;
    wait_cycles(300);
    delivered = u_sink_b.packets;
    queue_packet(1'b1, 0);
    queue_packet(1'b1, 0);
    wait_cycles(3_000);
    if (u_sink_b.packets != delivered) fail("packet sent through XOFF");
    stop_b = 1'b0;
    waited = 0;
    while (u_sink_b.expect_flits.size() != 0 && waited < 5_000) begin
      wait_cycles(1);
      waited++;
    end
    if (u_sink_b.expect_flits.size() != 0) fail("XON did not restart the sender");
    wait_cycles(1_000);
    check_rest("after stop");

    // clear
    @(negedge clk_a);
    clear_a = 1'b1;
    @(negedge clk_a);
    clear_a = 1'b0;
    wait_cycles(2);
    if (counters_a != '0) fail("clear did not clear");

    if (u_sink_a.errors + u_sink_b.errors != 0) begin
      fail($sformatf("%0d delivery errors", u_sink_a.errors + u_sink_b.errors));
    end
    $display("smoke: delivered %0d packets at a, %0d at b", u_sink_a.packets, u_sink_b.packets);
    if (errors == 0) begin
      done = 1'b1;
      $display("PASS unit_link_port_smoke");
    end else begin
      done = 1'b1;
      $display("FAIL unit_link_port_smoke: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
