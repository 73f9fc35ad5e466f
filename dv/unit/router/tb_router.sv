module tb_router;
  import sbr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned PHASE_PACKETS = 1200;
  localparam int unsigned DRAIN_CYCLES = 2000;
  localparam flit_t RETAGGED_FLIT = '{data: '0, kind: KIND_END_BAD};

  typedef struct {
    flit_t flit;
    bit    no_route;
    bit    optional;
  } expect_t;

  logic        clk;
  logic        rst_n;

  // router streams
  flit_t       up_flit;
  logic        up_valid;
  logic        up_ready;
  flit_t       dn_flit;
  logic        dn_valid;
  logic        dn_ready;
  logic        dn_ready_random;
  logic        dn_tx_up;
  flit_t       cmd_flit;
  logic        cmd_valid;
  logic        cmd_ready;
  logic        cmd_no_route;

  // merge streams
  flit_t       local_flit;
  logic        local_valid;
  logic        local_ready;
  flit_t       fwd_flit;
  logic        fwd_valid;
  logic        fwd_ready;
  flit_t       out_flit;
  logic        out_valid;
  logic        out_ready;

  logic        up_retag_head;
  flit_t       up_retag_orig;
  logic        fwd_retag_head;
  flit_t       fwd_retag_orig;
  logic        local_retag_head;
  flit_t       local_retag_orig;

  // reference model state
  expect_t     dn_queue             [$];
  expect_t     cmd_queue            [$];
  expect_t     local_queue          [$];
  expect_t     fwd_queue            [$];
  bit          up_open;
  bit          up_forward;
  bit          up_no_route;
  bit          fwd_open;
  bit          out_open;
  bit          out_from_fwd;
  int unsigned local_skips;
  int unsigned fwd_skips;

  // stimulus controls
  int unsigned toggle_permille;
  int unsigned tx_up_pct;
  int unsigned lone_pct;
  int unsigned cycle;
  bit          done;

  // coverage counts
  int unsigned count_local;
  int unsigned count_forward;
  int unsigned count_no_route;
  int unsigned count_up_lone;
  int unsigned count_fwd_lone;
  int unsigned count_down_mid;
  int unsigned count_contended;
  int unsigned count_up_retag_head;
  int unsigned count_fwd_retag_head;
  int unsigned count_resets;
  bit          reset_ends = 1'b0;
  string       test_name;
  int unsigned reset_edges;
  int unsigned count_out_packets;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog expired after %0d cycles", cycle));
    end
  end

  // units under test
  sbr_router u_router (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_up_flit     (up_flit),
      .i_up_valid    (up_valid),
      .o_up_ready    (up_ready),
      .o_dn_flit     (dn_flit),
      .o_dn_valid    (dn_valid),
      .i_dn_ready    (dn_ready),
      .i_dn_tx_up    (dn_tx_up),
      .o_cmd_flit    (cmd_flit),
      .o_cmd_valid   (cmd_valid),
      .i_cmd_ready   (cmd_ready),
      .o_cmd_no_route(cmd_no_route)
  );

  sbr_resp_arb u_resp_arb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_local_flit (local_flit),
      .i_local_valid(local_valid),
      .o_local_ready(local_ready),
      .i_fwd_flit   (fwd_flit),
      .i_fwd_valid  (fwd_valid),
      .o_fwd_ready  (fwd_ready),
      .o_up_flit    (out_flit),
      .o_up_valid   (out_valid),
      .i_up_ready   (out_ready)
  );

  // sources and sinks
  tb_stream_source u_up_source (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_flit      (up_flit),
      .o_valid     (up_valid),
      .i_ready     (up_ready),
      .o_retag_head(up_retag_head),
      .o_retag_orig(up_retag_orig)
  );

  tb_stream_source u_local_source (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_flit      (local_flit),
      .o_valid     (local_valid),
      .i_ready     (local_ready),
      .o_retag_head(local_retag_head),
      .o_retag_orig(local_retag_orig)
  );

  tb_stream_source u_fwd_source (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_flit      (fwd_flit),
      .o_valid     (fwd_valid),
      .i_ready     (fwd_ready),
      .o_retag_head(fwd_retag_head),
      .o_retag_orig(fwd_retag_orig)
  );

  tb_stream_sink u_dn_sink (
      .i_clk  (clk),
      .o_ready(dn_ready_random)
  );

  tb_stream_sink u_cmd_sink (
      .i_clk  (clk),
      .o_ready(cmd_ready)
  );

  tb_stream_sink u_out_sink (
      .i_clk  (clk),
      .o_ready(out_ready)
  );

  // a send port that is DOWN takes and discards every flit
  assign dn_ready = dn_ready_random || !dn_tx_up;

  // downstream send side state
  // It never changes while a header waits, so the route taken at the header
  // is known to the model.
  always @(posedge clk) begin
    if (!((up_valid && up_flit.kind == KIND_HEAD) || up_retag_head)) begin
      if ($urandom_range(999) < toggle_permille) begin
        dn_tx_up <= $urandom_range(99) < tx_up_pct;
      end
    end
  end

  function automatic void fail(input string message);
    $display("FAIL unit_router: %s", message);
    done = 1'b1;
    $fatal(1);
  endfunction

  // an assertion that stops the simulator still leaves a result line
  final begin
    if (!done) $display("FAIL unit_router: stopped by a failed assertion");
  end

  function automatic bit is_end(input flit_t flit);
    return flit.kind == KIND_END_GOOD || flit.kind == KIND_END_BAD;
  endfunction

  function automatic expect_t make_expect(input flit_t flit, input bit no_route,
                                          input bit optional);
    expect_t item;
    item.flit     = flit;
    item.no_route = no_route;
    item.optional = optional;
    return item;
  endfunction

  // compare one output flit with the next expected one
  // An optional entry is a lone END_BAD from a header retagged after the
  // route was taken. Dropping it is also correct, so it is skipped when the
  // output shows something else.
  function automatic void check_flit(ref expect_t queue[$], input flit_t seen,
                                     input bit check_no_route, input bit seen_no_route,
                                     input string name);
    expect_t item;
    forever begin
      if (queue.size() == 0) begin
        fail($sformatf("%s: unexpected flit %h kind %0d", name, seen.data, seen.kind));
        return;
      end
      item = queue.pop_front();
      if (!item.optional || seen == item.flit) break;
    end
    if (seen != item.flit) begin
      fail($sformatf(
           "%s: flit %h kind %0d, expected %h kind %0d",
           name,
           seen.data,
           seen.kind,
           item.flit.data,
           item.flit.kind
           ));
    end
    if (check_no_route && seen_no_route != item.no_route) begin
      fail($sformatf(
           "%s: no-route flag %0d, expected %0d on flit %h",
           name,
           seen_no_route,
           item.no_route,
           seen.data
           ));
    end
  endfunction

  function automatic int unsigned required(ref expect_t queue[$]);
    int unsigned count = 0;
    foreach (queue[i]) if (!queue[i].optional) count++;
    return count;
  endfunction

  // router model, fed with every flit the router takes
  function automatic void model_router(input flit_t flit, input bit retag_head, input flit_t orig,
                                       input bit tx_up);
    cmd_hdr_t header;
    flit_t    out;
    if (!up_open) begin
      if (flit.kind != KIND_HEAD && !retag_head) begin
        count_up_lone++;
        return;
      end
      header      = cmd_hdr_t'(retag_head ? orig.data : flit.data);
      up_forward  = header.hop != '0 && tx_up;
      up_no_route = header.hop != '0 && !tx_up;
      if (retag_head) count_up_retag_head++;
      else if (up_forward) count_forward++;
      else if (up_no_route) count_no_route++;
      else count_local++;
      out = flit;
      if (up_forward && !retag_head) begin
        header.hop = header.hop - 1'b1;
        out.data   = header;
      end
      if (up_forward) dn_queue.push_back(make_expect(out, 1'b0, retag_head));
      else cmd_queue.push_back(make_expect(out, up_no_route, retag_head));
      up_open = !retag_head;
      return;
    end
    if (up_forward) begin
      if (!tx_up) count_down_mid++;
      dn_queue.push_back(make_expect(flit, 1'b0, 1'b0));
    end else begin
      cmd_queue.push_back(make_expect(flit, up_no_route, 1'b0));
    end
    if (is_end(flit)) up_open = 1'b0;
  endfunction

  // merge model, one queue per source
  function automatic void model_fwd(input flit_t flit, input bit retag_head);
    if (!fwd_open) begin
      if (flit.kind == KIND_HEAD) begin
        fwd_queue.push_back(make_expect(flit, 1'b0, 1'b0));
        fwd_open = 1'b1;
      end else if (retag_head) begin
        count_fwd_retag_head++;
        fwd_queue.push_back(make_expect(flit, 1'b0, 1'b1));
      end else begin
        count_fwd_lone++;
      end
      return;
    end
    fwd_queue.push_back(make_expect(flit, 1'b0, 1'b0));
    if (is_end(flit)) fwd_open = 1'b0;
  endfunction

  function automatic void check_merge(input bit from_local, input bit from_fwd);
    if (from_local == from_fwd) begin
      fail($sformatf(
           "merge: output flit %h taken from %0d sources", out_flit.data, from_local + from_fwd));
      return;
    end
    if (from_local) check_flit(local_queue, out_flit, 1'b0, 1'b0, "merge local");
    else check_flit(fwd_queue, out_flit, 1'b0, 1'b0, "merge fwd");

    // no interleaving
    if (out_open && from_fwd != out_from_fwd) begin
      fail($sformatf("merge: flit %h of one source inside a packet of the other", out_flit.data));
    end
    if (out_flit.kind == KIND_HEAD) begin
      if (out_open) fail($sformatf("merge: header %h inside an open packet", out_flit.data));
      out_open     = 1'b1;
      out_from_fwd = from_fwd;
      count_out_packets++;

      // a head waiting on the other side lets at most one packet pass
      if (from_fwd && local_valid && local_flit.kind == KIND_HEAD) begin
        local_skips++;
        count_contended++;
      end
      if (from_local && fwd_valid && fwd_flit.kind == KIND_HEAD) begin
        fwd_skips++;
        count_contended++;
      end
      if (local_skips > 1) fail("merge: local response passed over twice");
      if (fwd_skips > 1) fail("merge: forwarded response passed over twice");
    end else if (is_end(out_flit)) begin
      out_open = 1'b0;
    end
  endfunction

  // monitor, inputs first so that a flit cut through in one cycle is known
  always @(posedge clk) begin
    if (!rst_n) begin
      dn_queue.delete();
      cmd_queue.delete();
      local_queue.delete();
      fwd_queue.delete();
      up_open     = 1'b0;
      fwd_open    = 1'b0;
      out_open    = 1'b0;
      local_skips = 0;
      fwd_skips   = 0;
    end else begin
      // a waiting packet start that is taken or dropped ends the wait
      if (local_valid && local_ready && local_flit.kind == KIND_HEAD) local_skips = 0;
      if (fwd_valid && fwd_ready && !fwd_open) fwd_skips = 0;

      if (up_valid && up_ready) model_router(up_flit, up_retag_head, up_retag_orig, dn_tx_up);
      if (local_valid && local_ready) local_queue.push_back(make_expect(local_flit, 1'b0, 1'b0));
      if (fwd_valid && fwd_ready) model_fwd(fwd_flit, fwd_retag_head);

      if (dn_valid && dn_ready) check_flit(dn_queue, dn_flit, 1'b0, 1'b0, "router dn");
      if (cmd_valid && cmd_ready) check_flit(cmd_queue, cmd_flit, 1'b1, cmd_no_route, "router cmd");
      if (out_valid && out_ready) begin
        check_merge(local_valid && local_ready, fwd_valid && fwd_ready);
      end
    end
  end

  // packet stimulus
  function automatic flit_t make_flit(input flit_kind_e kind, input logic [FLIT_W-1:0] data);
    flit_t flit;
    flit.kind = kind;
    flit.data = data;
    return flit;
  endfunction

  // header, 0 to 8 payload flits, then END_GOOD, a stomped END_BAD, or an
  // END_BAD that cuts the packet short
  function automatic void make_packet(output flit_t packet[$], input bit command);
    cmd_hdr_t    header;
    int unsigned length;
    int unsigned body;
    int unsigned end_choice;
    packet = {};
    if ($urandom_range(99) < lone_pct) begin
      packet.push_back(RETAGGED_FLIT);
      return;
    end
    header = cmd_hdr_t'($urandom);
    if (command && $urandom_range(99) < 30) header.hop = '0;
    length        = $urandom_range(MAX_PAYLOAD);
    header.length = LEN_W'(length);
    end_choice    = $urandom_range(99);
    body          = end_choice < 10 ? $urandom_range(length) : length;
    packet.push_back(make_flit(KIND_HEAD, header));
    repeat (body) packet.push_back(make_flit(KIND_BODY, $urandom));
    if (end_choice < 10) begin
      packet.push_back(RETAGGED_FLIT);
    end else if (end_choice < 25) begin
      packet.push_back(make_flit(KIND_END_BAD, {16'h0, 15'($urandom), 1'b1}));
    end else begin
      packet.push_back(make_flit(KIND_END_GOOD, {16'h0, 16'($urandom)}));
    end
  endfunction

  // returns at the last reset edge, so that the next flit is offered in the
  // first cycle after reset
  task automatic wait_reset_release();
    while (!rst_n && !reset_ends) @(posedge clk);
  endtask

  task automatic run_up(input int unsigned count);
    flit_t packet[$];
    bit retagged;
    bit cut;
    repeat (count) begin
      make_packet(packet, 1'b1);
      foreach (packet[i]) begin
        u_up_source.send_flit(packet[i], !is_end(packet[i]), retagged, cut);
        if (retagged || cut) break;
      end
      if (cut) wait_reset_release();
    end
    u_up_source.idle();
  endtask

  task automatic run_fwd(input int unsigned count);
    flit_t packet[$];
    bit retagged;
    bit cut;
    repeat (count) begin
      make_packet(packet, 1'b0);
      foreach (packet[i]) begin
        u_fwd_source.send_flit(packet[i], !is_end(packet[i]), retagged, cut);
        if (retagged || cut) break;
      end
      if (cut) wait_reset_release();
    end
    u_fwd_source.idle();
  endtask

  // the engine never sends a lone END_BAD and never retags
  task automatic run_local(input int unsigned count);
    flit_t packet[$];
    bit retagged;
    bit cut;
    repeat (count) begin
      do make_packet(packet, 1'b0); while (packet.size() == 1);
      foreach (packet[i]) begin
        u_local_source.send_flit(packet[i], 1'b0, retagged, cut);
        if (cut) break;
      end
      if (cut) wait_reset_release();
    end
    u_local_source.idle();
  endtask

  task automatic run_all(input int unsigned count);
    fork
      run_up(count);
      run_local(count);
      run_fwd(count);
    join
  endtask

  task automatic set_pressure(input int unsigned ready_pct, input int unsigned gap_pct,
                              input int unsigned retag_pct);
    u_dn_sink.ready_pct      = ready_pct;
    u_cmd_sink.ready_pct     = ready_pct;
    u_out_sink.ready_pct     = ready_pct;
    u_up_source.gap_pct      = gap_pct;
    u_local_source.gap_pct   = gap_pct;
    u_fwd_source.gap_pct     = gap_pct;
    u_up_source.retag_pct    = retag_pct;
    u_fwd_source.retag_pct   = retag_pct;
    u_local_source.retag_pct = 0;
  endtask

  task automatic drain();
    int unsigned waited = 0;
    while (waited < DRAIN_CYCLES && (required(
        dn_queue
    ) != 0 || required(
        cmd_queue
    ) != 0 || required(
        local_queue
    ) != 0 || required(
        fwd_queue
    ) != 0)) begin
      @(posedge clk);
      waited++;
    end
    if (required(dn_queue) != 0)
      fail($sformatf("router dn: %0d flits never came", required(dn_queue)));
    if (required(cmd_queue) != 0)
      fail($sformatf("router cmd: %0d flits never came", required(cmd_queue)));
    if (required(local_queue) != 0)
      fail($sformatf("merge local: %0d flits never came", required(local_queue)));
    if (required(fwd_queue) != 0)
      fail($sformatf("merge fwd: %0d flits never came", required(fwd_queue)));
  endtask

  // reset low at `edges` rising edges, 2 to 5 when not given
  task automatic pulse_reset(input int unsigned after, input int unsigned edges = 0);
    repeat (after) @(posedge clk);
    rst_n <= 1'b0;
    count_resets++;

    // at least two cycles, so that the disable condition of the assertions
    // is seen at a clock edge in every simulator
    if (edges == 0) begin
      repeat ($urandom_range(2, 5)) @(posedge clk);
      rst_n <= 1'b1;
      return;
    end

    // a given length, with the next flits offered at the last reset edge
    repeat (edges - 1) @(posedge clk);
    @(negedge clk);
    set_reset_ends(1'b1);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    set_reset_ends(1'b0);
  endtask

  function automatic void set_reset_ends(input bit value);
    reset_ends                = value;
    u_up_source.reset_ends    = value;
    u_local_source.reset_ends = value;
    u_fwd_source.reset_ends   = value;
  endfunction

  // nothing taken or offered from the second reset edge on
  bit in_reset = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && in_reset) begin
      if ((up_valid && up_ready) || (local_valid && local_ready) || (fwd_valid && fwd_ready))
        fail("a stream accepted in reset");
      if (dn_valid || cmd_valid || out_valid) fail("a flit offered in reset");
    end
    in_reset <= !rst_n;
  end

  // forwarding and merging under full rate, with one reset length
  task automatic test_reset(input int unsigned edges);
    set_pressure(100, 0, 0);
    toggle_permille = 0;
    tx_up_pct       = 100;
    lone_pct        = 0;
    fork
      run_all(PHASE_PACKETS / 2);
      begin
        repeat (20) begin
          pulse_reset($urandom_range(20, 150), edges);
          if (!up_valid && !local_valid && !fwd_valid)
            fail("no flit offered in the first cycle after reset");
        end
      end
    join
    drain();
    set_pressure(50, 0, 2);
    toggle_permille = 10;
    tx_up_pct       = 70;
    lone_pct        = 5;
    fork
      run_all(PHASE_PACKETS / 4);
      repeat (20) pulse_reset($urandom_range(20, 400), edges);
    join
    drain();
    check_cover("forwarded packet", count_forward);
    check_cover("contended merge grant", count_contended);
  endtask

  function automatic void check_cover(input string name, input int unsigned count);
    if (count == 0) fail($sformatf("cover: no %s seen", name));
  endfunction

  initial begin
    rst_n           = 1'b0;
    dn_tx_up        = 1'b1;
    toggle_permille = 0;
    tx_up_pct       = 100;
    lone_pct        = 0;
    cycle           = 0;
    done            = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if ($value$plusargs("test=%s", test_name) && test_name == "unit_router_reset") begin
      if (!$value$plusargs("reset_cycles=%d", reset_edges)) reset_edges = 1;
      test_reset(reset_edges);
      $display("router: %0d forwarded, %0d local; merge: %0d packets; %0d resets of %0d cycles",
               count_forward, count_local, count_out_packets, count_resets, reset_edges);
      done = 1'b1;
      $display("PASS unit_router_reset");
      $finish;
    end

    // steady traffic, little pressure
    set_pressure(80, 30, 0);
    toggle_permille = 2;
    tx_up_pct       = 80;
    lone_pct        = 5;
    run_all(PHASE_PACKETS);
    drain();

    // heavy backpressure, retags and a flapping downstream port
    set_pressure(25, 0, 3);
    toggle_permille = 30;
    tx_up_pct       = 60;
    lone_pct        = 10;
    run_all(PHASE_PACKETS);
    drain();

    // both merge sources always ready, full rate outputs
    set_pressure(100, 0, 0);
    toggle_permille = 0;
    tx_up_pct       = 100;
    lone_pct        = 0;
    run_all(PHASE_PACKETS);
    drain();

    // downstream mostly down
    set_pressure(60, 10, 2);
    toggle_permille = 10;
    tx_up_pct       = 10;
    lone_pct        = 5;
    run_all(PHASE_PACKETS / 2);
    drain();

    // resets under traffic, with a flit offered in the first cycle after each
    set_pressure(50, 0, 2);
    toggle_permille = 10;
    tx_up_pct       = 70;
    lone_pct        = 5;
    fork
      run_all(PHASE_PACKETS);
      begin
        repeat (6) pulse_reset($urandom_range(200, 3000));
      end
    join
    drain();

    check_cover("local packet", count_local);
    check_cover("forwarded packet", count_forward);
    check_cover("no-route packet", count_no_route);
    check_cover("lone END_BAD at the router", count_up_lone);
    check_cover("lone END_BAD at the merge", count_fwd_lone);
    check_cover("downstream down inside a forwarded packet", count_down_mid);
    check_cover("contended merge grant", count_contended);
    check_cover("retagged router header", count_up_retag_head);
    check_cover("retagged forwarded header", count_fwd_retag_head);
    check_cover("mid-packet retag", u_up_source.retag_count - count_up_retag_head);

    $display(
        "router: %0d local, %0d forwarded, %0d no-route, %0d lone dropped, %0d down mid-packet",
        count_local, count_forward, count_no_route, count_up_lone, count_down_mid);
    $display("merge: %0d packets, %0d contended grants, %0d lone dropped; %0d resets, %0d cycles",
             count_out_packets, count_contended, count_fwd_lone, count_resets, cycle);
    done = 1'b1;
    $display("PASS unit_router");
    $finish;
  end

endmodule
