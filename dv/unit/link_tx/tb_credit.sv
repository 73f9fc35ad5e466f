module tb_credit;
  import sbr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned RANDOM_CYCLES = 400_000;
  localparam int unsigned TIMEOUT = RESYNC_TIMEOUT;
  localparam int unsigned LEASE = XOFF_LEASE;
  localparam int unsigned REPEAT = XOFF_REPEAT;

  typedef enum int {
    INS_NONE,
    INS_RACK,
    INS_TOKEN,
    INS_RREQ,
    INS_STOP
  } insert_e;

  logic                          clk;
  logic                          rst_n;

  // stimulus
  logic                          locked;
  logic                          rx_token;
  logic                          rx_rreq;
  logic                          rx_xoff;
  logic                          rx_xon;
  logic                          rx_resync;
  logic                          rx_resync_id;
  logic                          rx_rack;
  logic                          rx_rack_id;
  logic        [RACK_FREE_W-1:0] rx_rack_free;
  logic                          frame_error;
  logic                          token_return;
  logic                          slot_freed;
  logic        [   CREDIT_W-1:0] occupancy;
  logic                          stop_req;
  logic                          flit_sent;
  logic                          packet_sent;
  logic                          marker_sent;
  logic                          insert_sent;
  logic                          credit_wait;

  // responses
  logic                          up;
  logic        [   CREDIT_W-1:0] credits;
  logic                          credit_ok;
  logic                          stop;
  logic                          marker_req;
  logic                          marker_id;
  logic                          insert_valid;
  sym_info_t                     insert_info;

  // reference model, receiver half
  int                            m_owed;
  bit                            m_rack_pending;
  bit                            m_rack_id;
  int                            m_rack_free;
  bit                            m_rreq_pending;
  bit                            m_stop_seen;
  bit                            m_stop_pending;
  int                            m_stop_held;

  // reference model, sender half
  bit                            m_up;
  int                            m_credits;
  bit                            m_id;
  bit                            m_request;
  bit                            m_outstanding;
  bit                            m_again;
  int                            m_after;
  int                            m_since_marker;
  int                            m_starved;
  int                            m_packets;
  bit                            m_stopped;
  int                            m_quiet;

  int unsigned                   cycle;
  int unsigned                   errors;
  string                         first_error;
  bit                            done = 1'b0;
  bit                            reset_edge;
  int unsigned                   count_racks_taken;
  int unsigned                   count_stale_racks;
  int unsigned                   count_retries;
  int unsigned                   count_starved;
  int unsigned                   count_again;
  int unsigned                   count_tokens_sent;
  int unsigned                   count_lease_expired;
  int unsigned                   count_xoff_sent;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      done = 1'b1;
      $display("FAIL unit_credit: watchdog expired");
      $fatal(1);
    end
  end

  sbr_credit u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_locked   (locked),
      .i_rx_token    (rx_token),
      .i_rx_rreq     (rx_rreq),
      .i_rx_xoff     (rx_xoff),
      .i_rx_xon      (rx_xon),
      .i_rx_resync   (rx_resync),
      .i_rx_resync_id(rx_resync_id),
      .i_rx_rack     (rx_rack),
      .i_rx_rack_id  (rx_rack_id),
      .i_rx_rack_free(rx_rack_free),
      .i_frame_error (frame_error),
      .i_token_return(token_return),
      .i_slot_freed  (slot_freed),
      .i_occupancy   (occupancy),
      .i_stop_req    (stop_req),
      .i_flit_sent   (flit_sent),
      .i_packet_sent (packet_sent),
      .i_marker_sent (marker_sent),
      .i_insert_sent (insert_sent),
      .i_credit_wait (credit_wait),
      .o_up          (up),
      .o_credits     (credits),
      .o_credit_ok   (credit_ok),
      .o_stop        (stop),
      .o_marker_req  (marker_req),
      .o_marker_id   (marker_id),
      .o_insert_valid(insert_valid),
      .o_insert_info (insert_info)
  );

  // an assertion that stops the simulator still leaves a result line
  final begin
    if (!done) $display("FAIL unit_credit: stopped by a failed assertion");
  end

  task automatic fail(input string reason);
    string text;
    text = $sformatf("cycle %0d: %s", cycle, reason);
    if (errors == 0) first_error = text;
    errors++;
    $display("ERROR %s", text);
  endtask

  function automatic insert_e model_insert();
    if (m_rack_pending) return INS_RACK;
    if (m_owed != 0) return INS_TOKEN;
    if (m_rreq_pending) return INS_RREQ;
    if (m_stop_pending) return INS_STOP;
    return INS_NONE;
  endfunction

  function automatic sym_info_t model_info(insert_e which);
    case (which)
      INS_RACK:  return {1'b1, m_rack_id, 3'(m_rack_free)};
      INS_TOKEN: return SYM_TOKEN;
      INS_RREQ:  return SYM_RREQ;
      default:   return m_stop_seen ? SYM_XOFF : SYM_XON;
    endcase
  endfunction

  task automatic model_reset();
    m_owed         = 0;
    m_rack_pending = 0;
    m_rack_id      = 0;
    m_rack_free    = 0;
    m_rreq_pending = 0;
    m_stop_seen    = 0;
    m_stop_pending = 0;
    m_stop_held    = 0;
    m_up           = 0;
    m_credits      = 0;
    m_id           = 0;
    m_request      = 0;
    m_outstanding  = 0;
    m_again        = 0;
    m_after        = 0;
    m_since_marker = 0;
    m_starved      = 0;
    m_packets      = 0;
    m_stopped      = 0;
    m_quiet        = 0;
  endtask

  task automatic compare();
    insert_e which;
    which = model_insert();
    if (up !== m_up) fail($sformatf("up %0b, model %0b", up, m_up));
    if (credits !== CREDIT_W'(m_credits))
      fail($sformatf("credits %0d, model %0d", credits, m_credits));
    if (credit_ok !== (m_up && m_credits != 0)) fail("credit ok");
    if (stop !== m_stopped) fail($sformatf("stop %0b, model %0b", stop, m_stopped));
    if (marker_req !== m_request)
      fail($sformatf("marker request %0b, model %0b", marker_req, m_request));
    // the id only has a meaning while a marker may be sent
    if (m_request && marker_id !== !m_id)
      fail($sformatf("marker id %0b, model %0b", marker_id, !m_id));
    if (insert_valid !== (which != INS_NONE))
      fail($sformatf("insert valid %0b, model %s", insert_valid, which.name()));
    if (insert_valid && which != INS_NONE && insert_info !== model_info(which)) begin
      fail($sformatf("insert %h, model %h (%s)", insert_info, model_info(which), which.name()));
    end
  endtask

  // advance the model over one clock edge with the inputs now applied
  task automatic model_step();
    insert_e which;
    bit      sent_token;
    bit      taken_event;
    bit      rack_now;
    int      after_now;
    int      free_left;

    which = model_insert();
    sent_token = insert_sent && which == INS_TOKEN;
    if (insert_sent && which == INS_TOKEN) count_tokens_sent++;
    if (insert_sent && which == INS_STOP && m_stop_seen) count_xoff_sent++;

    // receiver: owed tokens, acknowledge, resync request, stop symbols
    if (rx_resync) begin
      m_owed         = slot_freed;
      m_rack_pending = 1;
      m_rack_id      = rx_resync_id;
      m_rack_free    = BUF_DEPTH - occupancy;
    end else begin
      m_owed = m_owed + slot_freed + token_return - sent_token;
      if (m_owed > 7) m_owed = 7;
      if (insert_sent && which == INS_RACK) m_rack_pending = 0;
    end
    if (frame_error) m_rreq_pending = 1;
    else if (insert_sent && which == INS_RREQ) m_rreq_pending = 0;

    if (stop_req && !m_stop_seen) begin
      m_stop_pending = 1;
      m_stop_held    = 0;
    end else if (!stop_req && m_stop_seen) begin
      m_stop_pending = 1;
    end else if (stop_req && ((m_stop_held + 1) % REPEAT) == 0) begin
      m_stop_pending = 1;
      m_stop_held++;
    end else begin
      if (stop_req) m_stop_held++;
      if (insert_sent && which == INS_STOP) m_stop_pending = 0;
    end
    m_stop_seen = stop_req;

    // sender: packet count
    taken_event = frame_error || rx_rreq || (packet_sent && m_packets == RESYNC_PACKETS - 1);
    if (packet_sent) m_packets = (m_packets + 1) % RESYNC_PACKETS;

    // sender: lease
    if (!locked || rx_xon) begin
      m_stopped = 0;
      m_quiet   = 0;
    end else if (rx_xoff) begin
      m_stopped = 1;
      m_quiet   = 0;
    end else if (m_stopped) begin
      if (m_quiet == LEASE - 1) begin
        m_stopped = 0;
        count_lease_expired++;
      end
      m_quiet++;
    end else begin
      m_quiet = 0;
    end

    if (!locked) begin
      m_up           = 0;
      m_credits      = 0;
      m_request      = 0;
      m_outstanding  = 0;
      m_again        = 0;
      m_since_marker = 0;
      return;
    end

    // sender: credits from tokens and flits
    if (flit_sent) m_credits--;
    if (rx_token && m_up && m_credits < BUF_DEPTH) m_credits++;

    // sender: resync
    rack_now  = rx_rack && m_outstanding && rx_rack_id == m_id;
    after_now = m_after + ((flit_sent && m_after < 7) ? 1 : 0);
    if (rx_rack && m_outstanding && !rack_now) count_stale_racks++;
    if (marker_sent) begin
      m_request      = 0;
      m_outstanding  = 1;
      m_after        = 0;
      m_since_marker = 0;
    end else if (rack_now) begin
      free_left = rx_rack_free - after_now;
      m_credits = (free_left < 0) ? 0 : free_left;
      m_up = 1;
      m_outstanding = 0;
      m_request = m_again || taken_event;
      if (m_again) count_again++;
      m_again = 0;
      count_racks_taken++;
    end else if (m_outstanding && m_since_marker == TIMEOUT - 1) begin
      m_outstanding = 0;
      m_request     = 1;
      m_again       = 0;
      count_retries++;
    end else if (m_outstanding) begin
      m_again = m_again || taken_event;
      m_since_marker++;
      m_after = after_now;
    end else if (taken_event || !m_up) begin
      m_request = 1;
    end
  endtask

  // credit starvation timer, from the state before this edge
  task automatic model_starve(input int credits_before, input bit request_before,
                              input bit outstanding_before, input bit up_before,
                              input bit rack_hit);
    if (!locked || marker_sent || rack_hit || outstanding_before) begin
      m_starved = 0;
    end else if (m_starved == TIMEOUT - 1) begin
      m_request = 1;
      m_starved = 0;
      count_starved++;
    end else if (up_before && !request_before && credits_before == 0 && credit_wait) begin
      m_starved++;
    end else begin
      m_starved = 0;
    end
  endtask

  task automatic step();
    int credits_before;
    bit request_before;
    bit outstanding_before;
    bit up_before;
    bit rack_hit;
    #1;
    compare();
    credits_before = m_credits;
    request_before = m_request;
    outstanding_before = m_outstanding;
    up_before = m_up;
    rack_hit = rx_rack && m_outstanding && rx_rack_id == m_id;
    model_step();
    model_starve(credits_before, request_before, outstanding_before, up_before, rack_hit);
    // every marker sent takes the next id
    if (marker_sent) m_id = !m_id;
    @(negedge clk);
  endtask

  // With +reset_at_edge the reset changes by a nonblocking write at a rising edge,
  // as from a reset synchronizer flop, so it must be requested one cycle ahead
  // of its first edge. Otherwise it changes at the falling edge.
  task automatic request_reset();
    if (reset_edge) begin
      fork
        begin
          @(posedge clk);
          rst_n <= 1'b0;
        end
      join_none
    end
  endtask

  // reset held low at exactly `edges` rising edges, the model reset with it
  // The cycle before the first reset edge is not compared, because the outputs
  // are free until that edge. With hold the inputs stay applied at every reset
  // edge and in the first cycle after reset.
  task automatic reset_for(input int edges, input bit hold = 1'b0);
    if (reset_edge && rst_n !== 1'b0) fail("reset not requested ahead of its first edge");
    rst_n = 0;
    for (int i = 0; i < edges; i++) begin
      #1;
      if (i != 0) begin
        if (up !== 1'b0 || credits !== '0 || credit_ok !== 1'b0)
          fail($sformatf("reset cycle %0d: up %0b credits %0d credit ok %0b", i, up, credits,
                         credit_ok));
        if (insert_valid !== 1'b0) fail($sformatf("reset cycle %0d: insert offered", i));
      end
      model_reset();
      if (reset_edge && i == edges - 1) begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      @(negedge clk);
      if (!hold) clear_inputs();
    end
    rst_n = 1;
  endtask

  task automatic clear_inputs();
    rx_token     = 0;
    rx_rreq      = 0;
    rx_xoff      = 0;
    rx_xon       = 0;
    rx_resync    = 0;
    rx_resync_id = 0;
    rx_rack      = 0;
    rx_rack_id   = 0;
    rx_rack_free = 0;
    frame_error  = 0;
    token_return = 0;
    slot_freed   = 0;
    flit_sent    = 0;
    packet_sent  = 0;
    marker_sent  = 0;
    insert_sent  = 0;
    credit_wait  = 0;
  endtask

  task automatic idle(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      clear_inputs();
      step();
    end
  endtask

  // bring the send side up: marker out, then RACK(id, free)
  task automatic train(input int free, input bit first = 0);
    clear_inputs();
    locked = 1;
    step();
    step();
    if (!marker_req) fail("no training marker");
    if (first && marker_id !== 1'b1) fail("first marker after reset does not carry id 1");
    marker_sent = 1;
    step();
    clear_inputs();
    idle(20);
    rx_rack      = 1;
    rx_rack_id   = m_id;
    rx_rack_free = RACK_FREE_W'(free);
    step();
    clear_inputs();
    step();
    if (!up || credits != CREDIT_W'(free)) fail("training did not bring the side up");
  endtask

  task automatic directed();
    int waited;
    bit last_id;

    // training
    train(4, 1);

    // tokens saturate at the depth
    flit_sent = 1;
    step();
    clear_inputs();
    rx_token = 1;
    step();
    rx_token = 1;
    step();
    clear_inputs();
    step();
    if (credits != 4) fail("token did not saturate");

    // resync with two flits after the marker and a stale acknowledge
    frame_error = 1;
    step();
    clear_inputs();
    step();
    if (!marker_req) fail("framing error did not request a resync");
    if (!insert_valid || insert_info != SYM_RREQ) fail("framing error did not offer RREQ");
    insert_sent = 1;
    step();
    clear_inputs();
    marker_sent = 1;
    step();
    clear_inputs();
    flit_sent = 1;
    step();
    flit_sent = 1;
    step();
    clear_inputs();
    rx_rack      = 1;
    rx_rack_id   = !m_id;
    rx_rack_free = 4;
    step();
    clear_inputs();
    rx_rack      = 1;
    rx_rack_id   = m_id;
    rx_rack_free = 3;
    step();
    clear_inputs();
    step();
    if (credits != 1) fail("RACK arithmetic");

    // retry after the timeout with the id toggled
    rx_rreq = 1;
    step();
    clear_inputs();
    step();
    marker_sent = 1;
    step();
    clear_inputs();
    waited = 0;
    while (!marker_req && waited < 2 * TIMEOUT) begin
      step();
      waited++;
    end
    if (waited != TIMEOUT) fail($sformatf("retry after %0d cycles", waited));
    marker_sent = 1;
    step();
    clear_inputs();
    rx_rack      = 1;
    rx_rack_id   = m_id;
    rx_rack_free = 4;
    step();
    clear_inputs();

    // receiver: RACK ahead of owed tokens, owed tokens dropped by the marker
    slot_freed = 1;
    step();
    clear_inputs();
    occupancy    = 2;
    rx_resync    = 1;
    rx_resync_id = 1;
    slot_freed   = 1;
    step();
    clear_inputs();
    occupancy = 0;
    step();
    if (insert_info != sym_rack(1'b1, 3'd2)) fail("RACK not first");
    insert_sent = 1;
    step();
    clear_inputs();
    if (insert_info != SYM_TOKEN) fail("token freed in the marker cycle lost");
    insert_sent = 1;
    step();
    clear_inputs();
    step();
    if (insert_valid) fail("owed tokens not cleared by the marker");

    // xoff lease and xon
    stop_req = 1;
    idle(3 * REPEAT + 5);
    stop_req = 0;
    idle(5);
    rx_xoff = 1;
    step();
    clear_inputs();
    idle(LEASE + 10);
    if (stop) fail("lease did not expire");
    rx_xoff = 1;
    step();
    clear_inputs();
    rx_xon = 1;
    step();
    clear_inputs();
    step();
    if (stop) fail("XON did not release");

    // credit starvation after a RACK with nothing free
    rx_rreq = 1;
    step();
    clear_inputs();
    step();
    marker_sent = 1;
    step();
    clear_inputs();
    rx_rack      = 1;
    rx_rack_id   = m_id;
    rx_rack_free = 0;
    step();
    clear_inputs();
    waited = 0;
    while (!marker_req && waited < 2 * TIMEOUT) begin
      credit_wait = 1;
      step();
      waited++;
    end
    clear_inputs();
    if (waited != TIMEOUT) fail($sformatf("starvation resync after %0d cycles", waited));
    marker_sent = 1;
    step();
    clear_inputs();
    rx_rack      = 1;
    rx_rack_id   = m_id;
    rx_rack_free = 4;
    step();
    clear_inputs();

    // a request dropped unsent by a loss of lock takes no id
    last_id = m_id;
    rx_rreq = 1;
    step();
    clear_inputs();
    step();
    if (!marker_req) fail("RREQ did not request a resync");
    locked = 0;
    idle(3);
    if (marker_req) fail("marker request survived the loss of lock");
    clear_inputs();
    locked = 1;
    step();
    step();
    if (!marker_req) fail("no training marker after the loss of lock");
    if (marker_id !== !last_id) fail("marker after a dropped request reuses the last id");
    marker_sent = 1;
    step();
    clear_inputs();
    rx_rack      = 1;
    rx_rack_id   = last_id;
    rx_rack_free = 4;
    step();
    clear_inputs();
    step();
    if (up) fail("RACK with the id of the marker before the loss of lock was taken");
    rx_rack      = 1;
    rx_rack_id   = !last_id;
    rx_rack_free = 4;
    step();
    clear_inputs();
    step();
    if (!up || credits != 4) fail("training after a dropped request did not bring the side up");

    // lock loss
    locked = 0;
    idle(3);
    if (up || credits != 0) fail("lock loss left credits");
    locked = 1;
    idle(3);
  endtask

  // reset in mid-traffic: credits spent and a token on its way, a resync
  // outstanding, a RACK owed, XOFF pending and the far sender stopped
  task automatic reset_busy(input int edges);
    train(4, 1);
    flit_sent = 1;
    step();
    step();
    clear_inputs();
    frame_error = 1;
    step();
    clear_inputs();
    step();
    if (!marker_req) fail("no marker requested before the reset");
    marker_sent = 1;
    step();
    clear_inputs();
    rx_resync    = 1;
    rx_resync_id = 1;
    occupancy    = 2;
    slot_freed   = 1;
    step();
    clear_inputs();
    rx_xoff  = 1;
    stop_req = 1;
    request_reset();
    step();
    clear_inputs();
    if (!insert_valid || !stop || !m_outstanding) fail("reset case not set up");

    // a token arrives and the RACK goes out in the reset cycle
    rx_token    = 1;
    insert_sent = 1;
    reset_for(edges);

    // first cycle after reset: a marker arrives with two slots occupied
    rx_resync    = 1;
    rx_resync_id = 0;
    occupancy    = 2;
    step();
    clear_inputs();
    if (!insert_valid || insert_info !== {1'b1, 1'b0, 3'd2})
      fail("RACK of the marker taken in the first cycle after reset missing");
    insert_sent = 1;
    step();
    clear_inputs();
    stop_req = 0;
    idle(20);

    // training again from id 1
    train(4, 1);
    idle(50);
    if (!up || credits != 4) fail("credits not back at four after the reset");
  endtask

  // a RACK with the current or a stale id at every reset edge and in the
  // first cycle after reset, with a resync outstanding and flits after the marker
  task automatic reset_rack(input int edges, input bit stale);
    flit_sent = 1;
    step();
    clear_inputs();
    rx_rreq = 1;
    step();
    clear_inputs();
    step();
    if (!marker_req) fail("no marker requested before the reset");
    marker_sent = 1;
    step();
    clear_inputs();
    flit_sent = 1;
    request_reset();
    step();
    clear_inputs();
    if (!m_outstanding) fail("no resync outstanding before the reset");

    rx_rack      = 1;
    rx_rack_id   = stale ? !m_id : m_id;
    rx_rack_free = 4;
    reset_for(edges, 1'b1);
    step();
    clear_inputs();
    if (up || credits != 0) fail("a RACK at a reset edge brought the side up");

    idle(20);
    train(4, 1);
    idle(20);
    if (!up || credits != 4) fail("credits not back at four after the reset");
  endtask

  // random stimulus as the link layer produces it
  task automatic random_run();
    int lock_hold;
    bit wait_flag;
    lock_hold = 0;
    wait_flag = 0;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      clear_inputs();
      if (lock_hold > 0) begin
        lock_hold--;
        if (lock_hold == 0) locked = 1;
      end else if ($urandom_range(19_999) == 0) begin
        locked = 0;
        lock_hold = $urandom_range(400, 20);
      end
      if ($urandom_range(4_999) == 0) stop_req = !stop_req;
      occupancy = CREDIT_W'($urandom_range(BUF_DEPTH));
      slot_freed = ($urandom_range(99) < 3);
      token_return = ($urandom_range(999) < 2);

      if (locked && $urandom_range(99) < 3) begin
        case ($urandom_range(
            99
        )) inside
          [0 : 59]:  rx_token = 1;
          [60 : 64]: rx_rreq = 1;
          [65 : 69]: rx_xoff = 1;
          [70 : 72]: rx_xon = 1;
          [73 : 79]: begin
            rx_resync = 1;
            rx_resync_id = $urandom_range(1);
          end
          default: begin
            rx_rack = 1;
            rx_rack_id = ($urandom_range(3) == 0) ? !m_id : m_id;
            rx_rack_free = RACK_FREE_W'($urandom_range(BUF_DEPTH));
          end
        endcase
      end
      if (locked && $urandom_range(999) < 2) frame_error = 1;

      // one transmit decision every eighth cycle
      if ((i % CYCLES_PER_BIT) == 0) begin
        if (insert_valid && $urandom_range(3) != 0) begin
          insert_sent = 1;
        end else if (marker_req && $urandom_range(7) == 0) begin
          marker_sent = 1;
        end else if (credit_ok && $urandom_range(9) == 0) begin
          flit_sent = 1;
        end else if ($urandom_range(49) == 0) begin
          packet_sent = 1;
        end
      end
      if ($urandom_range(299) == 0) wait_flag = !wait_flag;
      credit_wait = (credits == 0) && wait_flag;
      step();
    end
  endtask

  string test_name;
  int    reset_edges;

  initial begin
    cycle    = 0;
    errors   = 0;
    locked   = 0;
    stop_req = 0;
    occupancy = 0;
    reset_edge = $test$plusargs("reset_at_edge");
    clear_inputs();
    model_reset();
    rst_n = 0;
    if (reset_edge) begin
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
    end else begin
      repeat (3) @(negedge clk);
      rst_n = 1;
    end

    if ($value$plusargs("test=%s", test_name) && test_name == "unit_credit_reset_rack") begin
      if (!$value$plusargs("reset_cycles=%d", reset_edges)) reset_edges = 1;
      train(4, 1);
      reset_rack(reset_edges, 1'b0);
      reset_rack(reset_edges, 1'b1);
      idle(10);
      done = 1'b1;
      if (errors == 0) begin
        $display("PASS unit_credit_reset_rack (%0d reset cycles)", reset_edges);
      end else begin
        $display("FAIL unit_credit_reset_rack: %0d errors, first: %s", errors, first_error);
        $fatal(1);
      end
      $finish;
    end

    if ($value$plusargs("test=%s", test_name) && test_name == "unit_credit_reset") begin
      if (!$value$plusargs("reset_cycles=%d", reset_edges)) reset_edges = 1;
      reset_busy(reset_edges);
      idle(10);
      if (errors == 0) begin
        done = 1'b1;
        $display("PASS unit_credit_reset (%0d reset cycles)", reset_edges);
      end else begin
        done = 1'b1;
        $display("FAIL unit_credit_reset: %0d errors, first: %s", errors, first_error);
        $fatal(1);
      end
      $finish;
    end

    directed();
    random_run();

    $display(
        "credit: racks %0d stale %0d retries %0d starved %0d again %0d tokens %0d leases %0d xoff %0d",
        count_racks_taken, count_stale_racks, count_retries, count_starved, count_again,
        count_tokens_sent, count_lease_expired, count_xoff_sent);
    if (count_racks_taken < 20 || count_stale_racks < 5 || count_retries < 2 ||
        count_starved < 1 || count_again < 5 || count_lease_expired < 1) begin
      fail("random run missed a corner");
    end
    if (errors == 0) begin
      done = 1'b1;
      $display("PASS unit_credit");
    end else begin
      done = 1'b1;
      $display("FAIL unit_credit: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
