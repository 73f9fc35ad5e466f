module tb_shift
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_SEGS = 32
);

  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned BANK_BITS = MAX_SHIFT_BITS;
  localparam int unsigned SPARE_BASE = LANDING_BASE + WORDS_PER_CHUNK;

  // cycles from a stop to a quiet segment interface, and to the abort pulse
  localparam int unsigned QUIET_BOUND = 3;
  localparam int unsigned ABORT_BOUND = 4;

  // cycles from the update to the done pulse
  localparam int unsigned DONE_BOUND = 4;

  typedef logic [BANK_BITS-1:0] bits_t;

  typedef enum int {
    STOP_NONE,
    STOP_AT_START,
    STOP_BEFORE_SELECT,
    STOP_AT_SELECT,
    STOP_AT_CAPTURE,
    STOP_FIRST_SHIFT,
    STOP_MID_SHIFT,
    STOP_LAST_SHIFT,
    STOP_AT_UPDATE,
    STOP_AT_DONE
  } stop_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // reset options
  int unsigned shortest_reset = 1;
  int unsigned longest_reset = 3;
  bit reset_at_edge = 0;

  // staging ports
  logic cmd_req = 1'b0;
  logic cmd_we = 1'b0;
  logic cmd_bank = 1'b0;
  logic [STAGE_ADDR_W-1:0] cmd_addr = '0;
  logic [FLIT_W-1:0] cmd_wdata = '0;
  logic cmd_grant;
  logic resp_req = 1'b0;
  logic resp_bank = 1'b0;
  logic [STAGE_ADDR_W-1:0] resp_addr = '0;
  logic resp_grant;
  logic shift_req;
  logic shift_we;
  logic [STAGE_ADDR_W-1:0] shift_addr;
  logic [FLIT_W-1:0] shift_wdata;
  logic shift_grant;
  logic [NUM_BANKS-1:0][FLIT_W-1:0] stage_rdata;

  // commit engine
  logic start = 1'b0;
  logic start_bank = 1'b0;
  logic [ARG_SEG_W-1:0] start_seg = '0;
  logic [SHIFT_LEN_W-1:0] start_length = '0;
  logic start_capture = 1'b0;
  logic stop = 1'b0;
  logic busy;
  logic active_bank;
  logic [ARG_CHUNK_W-1:0] last_chunk;
  logic done;
  logic abort;

  // segments
  logic [NUM_SEGS-1:0] seg_sel;
  logic seg_capture;
  logic seg_shift;
  logic seg_update;
  logic seg_tdi;
  logic [NUM_SEGS-1:0] seg_tdo;

  sbr_stage u_stage (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cmd_req    (cmd_req),
      .i_cmd_we     (cmd_we),
      .i_cmd_bank   (cmd_bank),
      .i_cmd_addr   (cmd_addr),
      .i_cmd_wdata  (cmd_wdata),
      .o_cmd_grant  (cmd_grant),
      .i_shift_req  (shift_req),
      .i_shift_we   (shift_we),
      .i_shift_bank (active_bank),
      .i_shift_addr (shift_addr),
      .i_shift_wdata(shift_wdata),
      .o_shift_grant(shift_grant),
      .i_resp_req   (resp_req),
      .i_resp_bank  (resp_bank),
      .i_resp_addr  (resp_addr),
      .o_resp_grant (resp_grant),
      .o_rdata      (stage_rdata)
  );

  sbr_iae_shift #(
      .NUM_SEGS(NUM_SEGS)
  ) u_shift (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_start_bank   (start_bank),
      .i_start_seg    (start_seg),
      .i_start_length (start_length),
      .i_start_capture(start_capture),
      .i_stop         (stop),
      .o_busy         (busy),
      .o_bank         (active_bank),
      .o_last_chunk   (last_chunk),
      .o_done         (done),
      .o_abort        (abort),
      .o_ram_req      (shift_req),
      .o_ram_we       (shift_we),
      .o_ram_addr     (shift_addr),
      .o_ram_wdata    (shift_wdata),
      .i_ram_rdata    (stage_rdata[active_bank]),
      .o_seg_sel      (seg_sel),
      .o_seg_capture  (seg_capture),
      .o_seg_shift    (seg_shift),
      .o_seg_update   (seg_update),
      .o_seg_tdi      (seg_tdi),
      .i_seg_tdo      (seg_tdo)
  );

  // error reporting; the first error ends the test
  string test_name = "unit_shift";
  bit reported = 0;
  bit passed = 0;
  bit trace = 0;

  function automatic void fail(string msg);
    $display("%0t: %s", $time, msg);
    if (!reported) $display("FAIL %s: %s", test_name, msg);
    reported = 1;
    $fatal(1, "%s", msg);
  endfunction

  final begin
    if (!reported && !passed) $display("FAIL %s: stopped at %0t by an assertion", test_name, $time);
  end

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // segment models: tdo is bit 0, tdi enters at the top bit of the segment's own length
  int unsigned seg_length[NUM_SEGS];
  bits_t seg_data[NUM_SEGS];
  bits_t seg_capture_value[NUM_SEGS];
  bits_t seg_update_reg[NUM_SEGS];
  int unsigned seg_updates[NUM_SEGS];

  function automatic bits_t length_mask(int unsigned length);
    bits_t mask = '0;
    for (int i = 0; i < length; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic bits_t random_bits();
    bits_t value;
    for (int i = 0; i < BANK_BITS / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_SEGS; s++) seg_tdo[s] = seg_data[s][0];
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (seg_sel[s]) begin
        if (seg_capture) begin
          seg_data[s] <= seg_capture_value[s];
        end else if (seg_shift) begin
          bits_t next;
          next = seg_data[s] >> 1;
          next[seg_length[s]-1] = seg_tdi;
          seg_data[s] <= next;
        end
        if (seg_update) begin
          seg_update_reg[s] <= seg_data[s];
          seg_updates[s]    <= seg_updates[s] + 1;
        end
      end
    end
  end

  // reference: bank contents, expected segment state and update results
  bits_t ref_bank[NUM_BANKS];
  bit ref_bank_known[NUM_BANKS];
  logic [FLIT_W-1:0] ref_spare[NUM_BANKS][STAGE_RAM_WORDS];
  bit ref_spare_known[NUM_BANKS][STAGE_RAM_WORDS];
  bits_t ref_seg[NUM_SEGS];
  bits_t ref_update[NUM_SEGS];
  int unsigned ref_updates[NUM_SEGS];

  // the commit under way as the monitor sees it
  typedef struct {
    bit bank;
    int unsigned seg;
    int unsigned length;
    bit capture;
    stop_e stop_mode;
    bits_t bank_before;
    bits_t captured;
    bits_t shifted;
  } commit_t;

  commit_t cur;
  bit mon_active = 0;
  bit mon_started = 0;
  int unsigned mon_sel_cycles = 0;
  int unsigned mon_shifts = 0;
  bit mon_captured = 0;
  bit mon_updated = 0;
  bit mon_sel_fell = 0;
  int unsigned mon_since_update = 0;
  bit mon_stopped = 0;
  int unsigned mon_since_stop = 0;
  bit mon_done = 0;
  bit mon_abort = 0;
  bit stop_sent = 0;
  bit in_reset = 0;
  int unsigned commits_done = 0;
  int unsigned commits_aborted = 0;
  int unsigned traffic_accesses = 0;

  // the prediction, from the specification's step order
  function automatic void predict(inout commit_t c);
    bits_t state = c.capture ? seg_capture_value[c.seg] : ref_seg[c.seg];
    int unsigned top = seg_length[c.seg] - 1;
    c.bank_before = ref_bank[c.bank];
    c.captured = ref_bank[c.bank];
    for (int k = 0; k < c.length; k++) begin
      c.captured[k] = state[0];
      state = state >> 1;
      state[top] = c.bank_before[k];
    end
    c.shifted = state;
  endfunction

  // cycle checks of the commit engine and the staging store
  always @(posedge clk) begin
    if (!rst_n) begin
      if (cmd_grant || resp_grant || shift_grant) fail("grant in reset");
      if (!in_reset) begin
        // the first reset edge is still to come; outputs are checked from the next one
        in_reset = 1;
      end else begin
        if (seg_sel != '0 || seg_capture || seg_shift || seg_update || seg_tdi)
          fail("segment interface active in reset");
        if (busy || done || abort || shift_req) fail("commit engine active in reset");
      end
      mon_active  = 0;
      mon_started = 0;
    end else begin
      if (in_reset && (seg_sel != '0 || seg_capture || seg_shift || seg_update || seg_tdi
                       || busy || done || abort || shift_req))
        fail("outputs active in the first cycle after reset");
      in_reset = 0;

      if (trace && (busy || start))
        $display(
            "%0t: busy %0b sel %0b shift %0b tdi %0b ram %0b%0b %0d %h rdata %h",
            $time,
            busy,
            seg_sel != '0,
            seg_shift,
            seg_tdi,
            shift_req,
            shift_we,
            shift_addr,
            shift_wdata,
            stage_rdata[active_bank]
        );
      if (!$onehot0(seg_sel)) fail($sformatf("select %h is not one-hot", seg_sel));
      if ((seg_capture || seg_shift || seg_update) && seg_sel == '0)
        fail("segment step without a select");
      if (seg_capture + seg_shift + seg_update > 1) fail("two segment steps in one cycle");
      if (shift_req && !busy) fail("ram request while idle");
      if (shift_req && !shift_grant) fail("commit engine not granted");
      if (done && abort) fail("done and abort together");
      if (busy != mon_active && mon_started)
        fail($sformatf("busy %0b while the commit is %s", busy, mon_active ? "open" : "closed"));
      if (!mon_started && (busy || done || abort)) fail("commit engine busy with no commit");

      if (mon_active) begin
        if (stop && !mon_stopped && !done) begin
          mon_stopped = 1;
          mon_since_stop = 0;
        end else if (mon_stopped) begin
          mon_since_stop++;
        end
        if (seg_sel != '0 && seg_sel != (NUM_SEGS'(1) << cur.seg))
          fail($sformatf("select %h, segment %0d expected", seg_sel, cur.seg));
        if (active_bank !== cur.bank) fail("bank output differs from the commit");
        if (busy && last_chunk !== ARG_CHUNK_W'((cur.length - 1) / 256))
          fail("last chunk output wrong");
        if (mon_updated) mon_since_update++;

        if (seg_sel != '0) begin
          if (mon_sel_fell) fail("select rose twice in one commit");
          if (mon_stopped && mon_since_stop > QUIET_BOUND) fail("select held after a stop");
          if (mon_sel_cycles == 0) begin
            if (seg_capture || seg_shift || seg_update) fail("first select cycle is not alone");
          end else if (seg_capture) begin
            if (!cur.capture) fail("capture pulse not requested");
            if (mon_sel_cycles != 1) fail("capture not right after the select");
            mon_captured = 1;
          end else if (seg_shift) begin
            if (cur.capture && !mon_captured) fail("shift before the capture");
            if (mon_shifts >= cur.length) fail("shift beyond the length");
            if (mon_shifts != 0 && mon_sel_cycles != (cur.capture ? 2 : 1) + mon_shifts)
              fail("gap in the shift");
            if (mon_shifts == 0 && mon_sel_cycles != (cur.capture ? 2 : 1))
              fail("first shift not right after the select or the capture");
            if (seg_tdi !== cur.bank_before[mon_shifts])
              fail($sformatf(
                   "tdi %b in shift cycle %0d, bank bit %b",
                   seg_tdi,
                   mon_shifts,
                   cur.bank_before[mon_shifts]
                   ));
            mon_shifts++;
          end else if (seg_update) begin
            if (mon_stopped || stop) fail("update after a stop");
            if (mon_shifts != cur.length)
              fail($sformatf("update after %0d shifts of %0d", mon_shifts, cur.length));
            if (mon_updated) fail("second update");
            mon_updated = 1;
          end else if (mon_shifts != 0 && !mon_stopped) begin
            fail("select cycle between shift and update");
          end else if (mon_captured && !mon_stopped) begin
            fail("select cycle between capture and shift");
          end
          mon_sel_cycles++;
        end else if (mon_sel_cycles != 0) begin
          if (!mon_sel_fell && !mon_updated && !mon_stopped) fail("select fell before the update");
          if (!mon_sel_fell && mon_updated && mon_since_update != 1)
            fail("select did not fall right after the update");
          mon_sel_fell = 1;
        end
        if (mon_stopped && mon_since_stop > QUIET_BOUND && (seg_shift || seg_capture))
          fail("segment steps after a stop");

        if (done) begin
          if (!mon_updated) fail("done without an update");
          if (mon_since_update > DONE_BOUND) fail("done late after the update");
          if (seg_sel != '0) fail("done with the select high");
          mon_done   = 1;
          mon_active = 0;
          commits_done++;
        end
        if (abort) begin
          if (!mon_stopped) fail("abort without a stop");
          if (mon_updated) fail("abort after an update");
          if (mon_since_stop > ABORT_BOUND) fail("abort late after the stop");
          if (seg_sel != '0) fail("abort with the select high");
          mon_abort  = 1;
          mon_active = 0;
          commits_aborted++;
        end
        if (mon_stopped && !done && !abort && mon_since_stop > ABORT_BOUND)
          fail("no abort after a stop");
      end else if (seg_sel != '0) begin
        fail("select while no commit runs");
      end

      // a start is sampled with the state of this edge
      if (start) begin
        if (mon_active) fail("start while a commit is open");
        mon_active = 1;
        mon_started = 1;
        mon_sel_cycles = 0;
        mon_shifts = 0;
        mon_captured = 0;
        mon_updated = 0;
        mon_sel_fell = 0;
        mon_since_update = 0;
        mon_stopped = stop;
        mon_since_stop = 0;
        mon_done = 0;
        mon_abort = 0;
      end
    end
  end

  // stop driver: one stop pulse at the commit's chosen point
  // it runs just after the edge, so it never races the test's own drives
  always @(posedge clk) begin
    bit fire;
    #1;
    fire = 0;
    if (!rst_n || !mon_active || stop_sent) begin
      stop = 1'b0;
    end else begin
      unique case (cur.stop_mode)
        STOP_BEFORE_SELECT: fire = busy && seg_sel == '0 && mon_sel_cycles == 0;
        STOP_AT_SELECT: fire = seg_sel != '0 && mon_sel_cycles == 0;
        STOP_AT_CAPTURE: fire = seg_capture;
        STOP_FIRST_SHIFT: fire = seg_shift && mon_shifts == 0;
        STOP_MID_SHIFT: fire = seg_shift && mon_shifts == cur.length / 2;
        STOP_LAST_SHIFT: fire = seg_shift && mon_shifts == cur.length - 1;
        STOP_AT_UPDATE: fire = seg_update;
        STOP_AT_DONE: fire = done;
        default: fire = 0;
      endcase
      stop = fire;
      if (fire) stop_sent = 1;
    end
  end

  // traffic on the other bank while a commit runs: spare words are written
  // and read, chunk words are read against the reference
  bit traffic_on = 0;
  bit traffic_bank = 0;
  bit traffic_read_pending = 0;
  bit traffic_read_bank;
  int unsigned traffic_read_addr;

  always @(posedge clk) begin
    int unsigned choice;
    int unsigned addr;
    #2;
    if (traffic_on) begin
      choice = $urandom_range(99);
      cmd_req  <= 1'b0;
      resp_req <= 1'b0;
      if (choice < 20) begin
        addr = SPARE_BASE + $urandom_range(STAGE_RAM_WORDS - SPARE_BASE - 1);
        cmd_req <= 1'b1;
        cmd_we <= 1'b1;
        cmd_bank <= traffic_bank;
        cmd_addr <= STAGE_ADDR_W'(addr);
        cmd_wdata <= $urandom;
      end else if (choice < 40) begin
        addr = $urandom_range(STAGE_RAM_WORDS - 1);
        if (addr < BANK_WORDS ? ref_bank_known[traffic_bank] : ref_spare_known[traffic_bank][addr])
        begin
          if (choice < 30) begin
            cmd_req  <= 1'b1;
            cmd_we   <= 1'b0;
            cmd_bank <= traffic_bank;
            cmd_addr <= STAGE_ADDR_W'(addr);
          end else begin
            resp_req  <= 1'b1;
            resp_bank <= traffic_bank;
            resp_addr <= STAGE_ADDR_W'(addr);
          end
        end
      end
    end
  end

  function automatic logic [FLIT_W-1:0] ref_word(bit bank, int unsigned addr);
    if (addr < BANK_WORDS) return ref_bank[bank][addr*FLIT_W+:FLIT_W];
    return ref_spare[bank][addr];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (traffic_read_pending) begin
        if (stage_rdata[traffic_read_bank] !== ref_word(traffic_read_bank, traffic_read_addr))
          fail($sformatf(
               "bank %0d word %0d read %h, expected %h",
               traffic_read_bank,
               traffic_read_addr,
               stage_rdata[traffic_read_bank],
               ref_word(
                   traffic_read_bank, traffic_read_addr
               )
               ));
      end
      traffic_read_pending = 0;
      if (cmd_req && !cmd_grant) fail("command port waited");
      if (resp_req && !resp_grant) fail("response port waited");
      if (cmd_req && cmd_we) begin
        if (cmd_addr >= SPARE_BASE) begin
          ref_spare[cmd_bank][cmd_addr] = cmd_wdata;
          ref_spare_known[cmd_bank][cmd_addr] = 1;
        end
        if (traffic_on) traffic_accesses++;
      end else if (cmd_req || resp_req) begin
        traffic_read_pending = 1;
        traffic_read_bank = cmd_req ? cmd_bank : resp_bank;
        traffic_read_addr = cmd_req ? cmd_addr : resp_addr;
        if (traffic_on) traffic_accesses++;
      end
    end else begin
      traffic_read_pending = 0;
    end
  end

  // the test's own staging accesses and commits; every task is entered and
  // left at a falling edge, so a commit can start in the cycle after a done

  task automatic load_bank(bit bank);
    for (int w = 0; w < BANK_WORDS; w++) begin
      logic [FLIT_W-1:0] value;
      value = $urandom;
      cmd_req <= 1'b1;
      cmd_we <= 1'b1;
      cmd_bank <= bank;
      cmd_addr <= STAGE_ADDR_W'(w);
      cmd_wdata <= value;
      ref_bank[bank][w*FLIT_W+:FLIT_W] = value;
      @(negedge clk);
    end
    cmd_req <= 1'b0;
    cmd_we  <= 1'b0;
    ref_bank_known[bank] = 1;
  endtask

  task automatic check_bank(bit bank);
    if (!ref_bank_known[bank]) fail("check of a bank with unknown contents");
    for (int w = 0; w < BANK_WORDS; w++) begin
      resp_req  <= 1'b1;
      resp_bank <= bank;
      resp_addr <= STAGE_ADDR_W'(w);
      @(negedge clk);
    end
    resp_req <= 1'b0;
    @(negedge clk);
  endtask

  task automatic drive_start(commit_t c);
    cur = c;
    stop_sent = (c.stop_mode == STOP_NONE || c.stop_mode == STOP_AT_START);
    start <= 1'b1;
    start_bank <= c.bank;
    start_seg <= ARG_SEG_W'(c.seg);
    start_length <= SHIFT_LEN_W'(c.length);
    start_capture <= c.capture;
    if (c.stop_mode == STOP_AT_START) stop <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
  endtask

  task automatic check_end(commit_t c);
    if (c.stop_mode != STOP_NONE && c.stop_mode != STOP_AT_DONE) begin
      if (!mon_abort) fail($sformatf("commit stopped at %s did not abort", c.stop_mode.name()));
      if (seg_updates[c.seg] != ref_updates[c.seg]) fail("segment updated in an aborted commit");
      if (seg_update_reg[c.seg] !== ref_update[c.seg])
        fail("update register changed in an aborted commit");
      // the number of shifts after a stop is bounded, not fixed, so the
      // segment and the bank are taken as they are left
      ref_seg[c.seg] = seg_data[c.seg];
      ref_bank_known[c.bank] = 0;
    end else begin
      if (!mon_done) fail($sformatf("commit of %0d bits did not complete", c.length));
      ref_seg[c.seg] = c.shifted;
      ref_update[c.seg] = c.shifted;
      ref_updates[c.seg]++;
      ref_bank[c.bank] = c.captured;
      if (seg_updates[c.seg] != ref_updates[c.seg])
        fail($sformatf(
             "segment %0d updated %0d times, expected %0d",
             c.seg,
             seg_updates[c.seg],
             ref_updates[c.seg]
             ));
      if (seg_update_reg[c.seg] !== ref_update[c.seg])
        fail($sformatf("segment %0d update register wrong after %0d bits", c.seg, c.length));
      if (seg_data[c.seg] !== ref_seg[c.seg]) fail("segment shift register wrong");
    end
  endtask

  task automatic commit(bit bank, int unsigned seg, int unsigned length, bit capture,
                        stop_e stop_mode = STOP_NONE, bit traffic = 1);
    commit_t c;
    if (!ref_bank_known[bank]) load_bank(bank);
    c.bank = bank;
    c.seg = seg;
    c.length = length;
    c.capture = capture;
    c.stop_mode = stop_mode;
    predict(c);
    if (trace)
      $display(
          "%0t: commit bank %0d segment %0d length %0d capture %0b stop %s",
          $time,
          bank,
          seg,
          length,
          capture,
          stop_mode.name()
      );
    traffic_bank = !bank;
    traffic_on   = traffic;
    drive_start(c);
    while (mon_active) @(negedge clk);
    // cleared at once, since Verilator was seen to let this clear win over
    // the next task's request made with a later assignment at the same edge
    traffic_on = 0;
    cmd_req = 1'b0;
    resp_req = 1'b0;
    check_end(c);
  endtask

  task automatic idle_stop_check();
    int unsigned updates[NUM_SEGS];
    for (int s = 0; s < NUM_SEGS; s++) updates[s] = seg_updates[s];
    stop <= 1'b1;
    @(negedge clk);
    stop <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (busy || done || abort || seg_sel != '0) fail("stop while idle had an effect");
    end
    @(negedge clk);
    for (int s = 0; s < NUM_SEGS; s++)
      if (seg_updates[s] != updates[s]) fail("update after a stop while idle");
  endtask

  // a commit cut by a reset in one of its shift cycles; the task returns in the
  // first cycle after reset, with the bank left unknown. rst_n changes at a
  // falling edge, or with reset_at_edge by a nonblocking assignment at the
  // rising edge before it, as from a reset synchronizer.
  task automatic reset_during_commit(bit bank, int unsigned seg, int unsigned length,
                                     int unsigned shifts, int unsigned cycles = 3);
    commit_t c;
    commit_t before_edge;
    commit_t at_edge;
    if (!ref_bank_known[bank]) load_bank(bank);
    c.bank = bank;
    c.seg = seg;
    c.length = length;
    c.capture = 0;
    c.stop_mode = STOP_NONE;
    predict(c);
    drive_start(c);
    if (reset_at_edge) begin
      // the reset must go out one edge earlier, so the wait is for the select
      // cycle or the shift before the chosen one
      if (shifts == 0) while (!(seg_sel != '0 && mon_sel_cycles == 0)) @(negedge clk);
      else while (!(seg_shift && mon_shifts == shifts - 1)) @(negedge clk);
      @(posedge clk);
      rst_n <= 1'b0;
      @(negedge clk);
      if (!(seg_shift && mon_shifts == shifts))
        fail($sformatf("reset at the edge missed shift %0d", shifts));
    end else begin
      while (!(seg_shift && mon_shifts == shifts)) @(negedge clk);
      rst_n <= 1'b0;
    end
    repeat (cycles - 1) @(negedge clk);
    @(posedge clk);
    if (reset_at_edge) rst_n <= 1'b1;
    @(negedge clk);

    // the shift pending at the first reset edge may or may not reach the segment
    before_edge = c;
    before_edge.length = shifts;
    predict(before_edge);
    at_edge = c;
    at_edge.length = shifts + 1;
    predict(at_edge);
    if (seg_data[seg] !== before_edge.shifted && seg_data[seg] !== at_edge.shifted)
      fail($sformatf(
           "segment %0d after a reset at shift %0d of %0d differs from both predictions",
           seg,
           shifts,
           length
           ));
    if (seg_updates[seg] != ref_updates[seg] || seg_update_reg[seg] !== ref_update[seg])
      fail($sformatf("segment %0d updated by a commit cut by reset", seg));
    ref_seg[seg] = seg_data[seg];
    ref_bank_known[bank] = 0;
    if (!reset_at_edge) rst_n <= 1'b1;
  endtask

  // tests

  localparam int unsigned LENGTHS[9] = '{1, 31, 32, 33, 255, 256, 257, 4095, 4096};
  localparam int unsigned SEG_LENGTHS[12] = '{
      1,
      31,
      32,
      33,
      255,
      256,
      257,
      4095,
      4096,
      2,
      100,
      1000
  };

  task automatic test_lengths();
    int unsigned seg = 0;
    for (int capture = 0; capture < 2; capture++) begin
      for (int i = 0; i < 9; i++) begin
        bit bank;
        bank = 1'((i + capture) % 2);
        commit(bank, seg, LENGTHS[i], 1'(capture));
        check_bank(bank);
        seg = (seg + 7) % NUM_SEGS;
      end
    end
  endtask

  task automatic test_stop();
    stop_e modes[9] = '{
        STOP_AT_START,
        STOP_BEFORE_SELECT,
        STOP_AT_SELECT,
        STOP_AT_CAPTURE,
        STOP_FIRST_SHIFT,
        STOP_MID_SHIFT,
        STOP_LAST_SHIFT,
        STOP_AT_UPDATE,
        STOP_AT_DONE
    };
    int unsigned lengths[4] = '{1, 33, 256, 4096};
    int unsigned seg = 3;
    for (int m = 0; m < 9; m++) begin
      for (int l = 0; l < 4; l++) begin
        bit bank;
        bank = 1'((m + l) % 2);
        commit(bank, seg, lengths[l], 1'((m + l) % 2 == 0 || modes[m] == STOP_AT_CAPTURE),
               modes[m]);
        // the next commit of the same segment shows what the stop left behind
        commit(!bank, seg, lengths[(l+1)%4], 1'(l % 2));
        check_bank(!bank);
        seg = (seg + 5) % NUM_SEGS;
      end
    end
    idle_stop_check();
    commit(0, 1, 40, 1);
    check_bank(0);
  endtask

  task automatic test_back_to_back();
    int unsigned lengths[8] = '{4096, 1, 257, 32, 4095, 33, 2, 4096};
    load_bank(0);
    load_bank(1);
    for (int i = 0; i < 8; i++) commit(1'(i % 2), (i * 3) % NUM_SEGS, lengths[i], 1'(i % 3 == 0));
    check_bank(0);
    check_bank(1);
    for (int i = 0; i < 6; i++) commit(1'(0), 9, 64 + i, 1'(i % 2));
    check_bank(0);
  endtask

  task automatic test_reset();
    int unsigned points[5] = '{0, 30, 31, 700, 4095};
    for (int p = 0; p < 5; p++) begin
      bit bank;
      bank = 1'(p % 2);
      if (!ref_bank_known[!bank]) load_bank(!bank);
      reset_during_commit(bank, 4 + p, 4096, points[p]);
      // the other bank is started in the first cycle after reset
      commit(!bank, 4 + p, 300 + p, 1'(p % 2), STOP_NONE, 0);
      check_bank(!bank);
      commit(bank, 4 + p, 77, 1'(p % 2));
      check_bank(bank);
    end
  endtask

  // resets of 1, 2 and 3 cycles, or of +reset_cycles alone, in mid-shift; in
  // the first cycle after each, a commit starts on the other bank and a spare
  // word of the cut bank is written
  task automatic test_reset_short();
    int unsigned points  [3] = '{0, 700, 4095};
    int unsigned run = 0;
    for (int cycles = shortest_reset; cycles <= longest_reset; cycles++) begin
      for (int p = 0; p < 3; p++) begin
        bit bank;
        int unsigned seg;
        int unsigned spare;
        bank  = 1'(run % 2);
        seg   = 10 + run;
        spare = SPARE_BASE + run;
        if (!ref_bank_known[!bank]) load_bank(!bank);
        reset_during_commit(bank, seg, 4096, points[p], cycles);
        fork
          commit(!bank, seg, 200 + run, 1'(run % 2), STOP_NONE, 0);
          begin
            cmd_req <= 1'b1;
            cmd_we <= 1'b1;
            cmd_bank <= bank;
            cmd_addr <= STAGE_ADDR_W'(spare);
            cmd_wdata <= $urandom;
            @(negedge clk);
            cmd_req <= 1'b0;
            cmd_we <= 1'b0;
            resp_req <= 1'b1;
            resp_bank <= bank;
            resp_addr <= STAGE_ADDR_W'(spare);
            @(negedge clk);
            resp_req <= 1'b0;
          end
        join
        check_bank(!bank);
        commit(bank, seg, 65 + run, 1'(p % 2));
        check_bank(bank);
        run++;
      end
    end
  endtask

  // one-edge resets released at the edge, first with a start offered at the
  // reset edge, then at the select cycle and each shift of the first two words
  int unsigned edge_starts = 0;
  int unsigned edge_ram_requests = 0;
  bit edge_sweep = 0;

  always @(posedge clk) begin
    if (edge_sweep && !rst_n) begin
      if (start) edge_starts++;
      if (shift_req) edge_ram_requests++;
    end
  end

  task automatic test_reset_edges();
    edge_sweep = 1;
    for (int k = 0; k < NUM_BANKS; k++) begin
      bit bank = 1'(k);
      if (!ref_bank_known[bank]) load_bank(bank);
      @(posedge clk);
      rst_n <= 1'b0;
      @(negedge clk);
      start <= 1'b1;
      start_bank <= bank;
      start_seg <= ARG_SEG_W'(20 + k);
      start_length <= SHIFT_LEN_W'(100);
      start_capture <= bank;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      start <= 1'b0;
      repeat (3) begin
        @(negedge clk);
        if (busy || seg_sel != '0) fail("start at the reset edge took effect");
      end
      commit(bank, 20 + k, 100, bank);
      check_bank(bank);
    end

    for (int shifts = 0; shifts < 40; shifts++) begin
      bit bank = 1'(shifts % 2);
      reset_during_commit(bank, 22 + shifts % 4, 4096, shifts, 1);
    end
    for (int k = 0; k < NUM_BANKS; k++) begin
      commit(1'(k), 26, 70, 0);
      check_bank(1'(k));
    end

    edge_sweep = 0;
    $display("reset edges with a start %0d, with a ram request %0d", edge_starts,
             edge_ram_requests);
    if (edge_starts == 0 || edge_ram_requests == 0)
      fail("the sweep missed a start or a ram request at the reset edge");
  endtask

  task automatic test_random();
    for (int i = 0; i < 60; i++) begin
      bit bank;
      int unsigned seg;
      int unsigned length;
      stop_e mode;
      bank = 1'($urandom);
      seg = $urandom_range(NUM_SEGS - 1);
      length = ($urandom_range(3) == 0) ? LENGTHS[$urandom_range(8)] : $urandom_range(1, 600);
      mode = ($urandom_range(4) == 0) ? stop_e'($urandom_range(1, 9)) : STOP_NONE;
      commit(bank, seg, length, 1'($urandom) || mode == STOP_AT_CAPTURE, mode);
      if ($urandom_range(3) == 0 && ref_bank_known[bank]) check_bank(bank);
    end
  endtask

  initial begin
    string name;
    if ($value$plusargs("test=%s", name)) test_name = name;
    if ($test$plusargs("trace")) trace = 1;
    reset_at_edge = $test$plusargs("reset_at_edge");
    if ($value$plusargs("reset_cycles=%d", shortest_reset)) longest_reset = shortest_reset;

    for (int s = 0; s < NUM_SEGS; s++) begin
      seg_length[s] = SEG_LENGTHS[s%12];
      seg_data[s] = random_bits() & length_mask(seg_length[s]);
      seg_capture_value[s] = random_bits() & length_mask(seg_length[s]);
      seg_update_reg[s] = '0;
      seg_updates[s] = 0;
      ref_seg[s] = seg_data[s];
      ref_update[s] = '0;
      ref_updates[s] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_bank_known[b] = 0;
      for (int w = 0; w < STAGE_RAM_WORDS; w++) ref_spare_known[b][w] = 0;
    end

    repeat (2) @(negedge clk);
    @(posedge clk);
    if (reset_at_edge) rst_n <= 1'b1;
    @(negedge clk);
    if (!reset_at_edge) rst_n <= 1'b1;
    @(negedge clk);

    if (test_name == "unit_shift_lengths") test_lengths();
    else if (test_name == "unit_shift_stop") test_stop();
    else if (test_name == "unit_shift_back_to_back") test_back_to_back();
    else if (test_name == "unit_shift_reset") test_reset();
    else if (test_name == "unit_shift_reset_short") test_reset_short();
    else if (test_name == "unit_shift_random") test_random();
    else if (test_name == "unit_shift_reset_edges") test_reset_edges();
    else fail($sformatf("unknown test %s", test_name));

    repeat (5) @(negedge clk);
    $display("%0t: %0d commits completed, %0d aborted, %0d staging accesses beside them", $time,
             commits_done, commits_aborted, traffic_accesses);
    if (commits_done == 0) fail("no commit completed");
    passed = 1;
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
