module tb_memctl
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_COL_BITS = 2,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{2048, 1024, 2048, 512, 2048, 256, 2048, 1536}
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned FIELD_W = 1 + ROW_W;
  localparam int unsigned MAX_FAULTS = 3;
  localparam int unsigned READY_LIMIT = 20_000;
  localparam int unsigned MAX_PASS = 2_000;

  localparam time HALF_PERIOD = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = !clk;

  // reset options
  int unsigned shortest_reset = 1;
  int unsigned longest_reset = 3;
  bit reset_at_edge = 0;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // power controller pins
  logic wake_async = 1'b0;
  logic pwr_async = 1'b1;
  logic wake_req;
  logic pwr_good;

  // register side, modelled here
  logic boot_reload = 1'b0;
  logic start_run = 1'b0;
  logic [BOOT_WDOG_W-1:0] wdog_exp = BOOT_WDOG_RESET;
  logic [NUM_MEMS-1:0][2:0] record_state = '0;
  logic [NUM_MEMS-1:0][ROW_FIELD_W-1:0] record_row = '0;

  // between the units
  logic running;
  logic [SEQ_STATUS_W-1:0] status;
  logic [IRQ_W-1:0] irq_events;
  logic record_write;
  logic seq_stop;
  logic seq_timeout;
  logic bist_start;
  logic [NUM_MEMS-1:0] bist_group;
  logic bist_busy = 1'b0;
  logic bist_done = 1'b0;
  logic bist_fail = 1'b0;
  logic [MEM_INDEX_W-1:0] bist_fail_mem = '0;
  logic [ROW_W-1:0] bist_fail_row = '0;
  logic live_clear;
  logic live_rerun;
  logic pass_done;
  logic rerun_done;
  logic record_copy;
  logic chain_start;
  chain_mode_e chain_mode;
  logic chain_busy;
  logic chain_done;
  logic chain_ok;
  logic [NUM_MEMS-1:0][2:0] live_state;
  logic [NUM_MEMS-1:0] live_timeout;
  logic [NUM_MEMS-1:0][ROW_FIELD_W-1:0] live_row;
  logic [NUM_MEMS-1:0] live_allocated;
  logic [NUM_MEMS-1:0] live_unrepairable;
  logic wake_ack;
  logic mem_ready;
  logic rep_shift;
  logic rep_sdi;
  logic rep_update;
  logic rep_sdo;

  sbr_sync u_wake_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(wake_async),
      .o_sync (wake_req)
  );

  sbr_sync u_pwr_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(pwr_async),
      .o_sync (pwr_good)
  );

  sbr_seq #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_seq (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wake_req    (wake_req),
      .i_pwr_good    (pwr_good),
      .o_wake_ack    (wake_ack),
      .o_mem_ready   (mem_ready),
      .i_boot_reload (boot_reload),
      .i_start_run   (start_run),
      .i_wdog_exp    (wdog_exp),
      .i_record_state(record_state),
      .i_record_row  (record_row),
      .o_running     (running),
      .o_status      (status),
      .o_irq_events  (irq_events),
      .o_record_write(record_write),
      .o_stop        (seq_stop),
      .o_timeout     (seq_timeout),
      .o_bist_start  (bist_start),
      .o_bist_group  (bist_group),
      .i_bist_busy   (bist_busy),
      .i_bist_done   (bist_done),
      .o_clear       (live_clear),
      .o_rerun       (live_rerun),
      .o_pass_done   (pass_done),
      .o_rerun_done  (rerun_done),
      .o_record_copy (record_copy),
      .o_chain_start (chain_start),
      .o_chain_mode  (chain_mode),
      .i_chain_busy  (chain_busy),
      .i_chain_done  (chain_done),
      .i_chain_ok    (chain_ok),
      .i_allocated   (live_allocated),
      .i_unrepairable(live_unrepairable),
      .i_live_state  (live_state)
  );

  sbr_repair #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_repair (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clear       (live_clear),
      .i_rerun       (live_rerun),
      .i_pass_done   (pass_done),
      .i_rerun_done  (rerun_done),
      .i_stop        (seq_stop),
      .i_timeout     (seq_timeout),
      .i_record_copy (record_copy),
      .i_record_state(record_state),
      .i_record_row  (record_row),
      .i_fail        (bist_fail),
      .i_fail_mem    (bist_fail_mem),
      .i_fail_row    (bist_fail_row),
      .i_chain_start (chain_start),
      .i_chain_mode  (chain_mode),
      .o_chain_busy  (chain_busy),
      .o_chain_done  (chain_done),
      .o_chain_ok    (chain_ok),
      .o_live_state  (live_state),
      .o_live_timeout(live_timeout),
      .o_live_row    (live_row),
      .o_allocated   (live_allocated),
      .o_unrepairable(live_unrepairable),
      .o_rep_shift   (rep_shift),
      .o_rep_sdi     (rep_sdi),
      .o_rep_update  (rep_update),
      .i_rep_sdo     (rep_sdo)
  );

  string test_name;
  int unsigned checks = 0;

  function automatic void fail(string message);
    $display("FAIL %s at cycle %0d: %s", test_name, cycle, message);
    $finish;
  endfunction

  function automatic int rows_of(int i);
    return MEM_WORDS[i] >> MEM_COL_BITS;
  endfunction

  function automatic bit is_final(int state);
    return state == MEM_PASS || state == MEM_REPAIRED || state == MEM_UNREPAIRABLE;
  endfunction

  // faults of the memories
  int fault_count[NUM_MEMS];
  int fault_row[NUM_MEMS][MAX_FAULTS];
  bit spare_bad[NUM_MEMS];

  // repair chain: per instance a shift register {enable, row} and a latch
  logic [FIELD_W-1:0] chain_reg[NUM_MEMS];
  logic [FIELD_W-1:0] chain_latch[NUM_MEMS];
  logic [NUM_MEMS-1:0] chain_out;
  logic break_active = 1'b0;
  int break_mem = 0;
  int break_op = -1;
  int chain_ops = 0;
  int chain_updates = 0;

  // a broken link inverts the serial output of one instance
  always_comb begin
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      chain_out[i] = chain_reg[i][0] ^ (break_active && break_mem == i);
    end
  end

  assign rep_sdo = chain_out[NUM_MEMS-1];

  always @(posedge clk) begin
    if (rep_shift) begin
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        chain_reg[i] <= {(i == 0) ? rep_sdi : chain_out[i-1], chain_reg[i][FIELD_W-1:1]};
      end
    end
    if (rep_update) begin
      if (rep_shift && rst_n) fail("update while shifting");
      for (int i = 0; i < int'(NUM_MEMS); i++) chain_latch[i] <= chain_reg[i];
      chain_updates <= chain_updates + 1;
    end
    if (chain_start) begin
      break_active <= chain_ops == break_op;
      chain_ops    <= chain_ops + 1;
    end
  end

  task automatic randomize_chain();
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      chain_reg[i]   = FIELD_W'($urandom);
      chain_latch[i] = FIELD_W'($urandom);
      // an old repair on a faulty row must not hide it
      if (fault_count[i] != 0 && $urandom_range(1) == 1) begin
        chain_latch[i] = {1'b1, ROW_W'(fault_row[i][0])};
      end
    end
  endtask

  // march stand-in
  int slot_mem[MAX_PASS];
  int slot_row[MAX_PASS];
  int pass_len = 0;
  int forced_pass_len = -1;
  int pass_pos = 0;
  int stop_wait = 0;
  bit done_late = 0;
  logic [NUM_MEMS-1:0] pass_group = '0;
  int bist_starts = 0;
  logic [NUM_MEMS-1:0] group_seen[2];

  function automatic bit row_fails(int i, int row);
    logic [FIELD_W-1:0] latch;
    bit faulty;
    latch  = chain_latch[i];
    faulty = 0;
    for (int k = 0; k < fault_count[i]; k++) if (fault_row[i][k] == row) faulty = 1;
    if (latch[ROW_W] && int'(latch[ROW_W-1:0]) == row) return spare_bad[i];
    return faulty;
  endfunction

  // a pass: first fails in row order, repeats of a failing row after its first fail
  task automatic plan_pass(logic [NUM_MEMS-1:0] group);
    int first_mem[$];
    int first_row[$];
    int gap;
    int pos;
    int repeats;

    for (int row = 0; row < (1 << ROW_W); row++) begin
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        if (group[i] && row < rows_of(i) && row_fails(i, row)) begin
          first_mem.push_back(i);
          first_row.push_back(row);
        end
      end
    end

    pass_len = 60 + $urandom_range(300) + 12 * first_mem.size();
    if (forced_pass_len > 0) pass_len = forced_pass_len;
    if (pass_len > MAX_PASS - 8) pass_len = MAX_PASS - 8;
    for (int c = 0; c < MAX_PASS; c++) slot_mem[c] = -1;
    gap = (pass_len - 10) / (first_mem.size() + 1);
    for (int k = 0; k < first_mem.size(); k++) begin
      pos = 4 + (k + 1) * gap;
      slot_mem[pos] = first_mem[k];
      slot_row[pos] = first_row[k];
      repeats = $urandom_range(2);
      for (int repeat_index = 0; repeat_index < repeats; repeat_index++) begin
        int later;
        later = pos + 1 + $urandom_range(pass_len - pos - 2);
        while (later < pass_len && slot_mem[later] != -1) later++;
        if (later < pass_len) begin
          slot_mem[later] = first_mem[k];
          slot_row[later] = first_row[k];
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      bist_busy <= 1'b0;
      bist_done <= 1'b0;
      bist_fail <= 1'b0;
      pass_len  = 0;
      pass_pos  = 0;
      stop_wait = 0;
    end else begin
      bist_done <= 1'b0;
      bist_fail <= 1'b0;
      if (bist_start) begin
        if (bist_busy) fail("march start while busy");
        if (bist_starts < 2) group_seen[bist_starts] = bist_group;
        bist_starts++;
        pass_group = bist_group;
        plan_pass(bist_group);
        pass_pos  = 0;
        done_late = $urandom_range(1);
        bist_busy <= 1'b1;
      end else if (stop_wait > 0) begin
        stop_wait--;
        if (stop_wait == 0) bist_busy <= 1'b0;
      end else if (bist_busy && (seq_stop || seq_timeout)) begin
        stop_wait = 1 + $urandom_range(3);
        pass_len  = 0;
      end else if (bist_busy && pass_len > 0) begin
        if (pass_pos < pass_len) begin
          if (slot_mem[pass_pos] >= 0 && !live_unrepairable[slot_mem[pass_pos]]) begin
            bist_fail     <= 1'b1;
            bist_fail_mem <= MEM_INDEX_W'(slot_mem[pass_pos]);
            bist_fail_row <= ROW_W'(slot_row[pass_pos]);
          end
          pass_pos++;
          if (pass_pos == pass_len) begin
            bist_done <= 1'b1;
            if (!done_late) bist_busy <= 1'b0;
          end
        end else begin
          bist_busy <= 1'b0;
          pass_len = 0;
        end
      end
    end
  end

  // register file side: record load and events
  logic [IRQ_W-1:0] irq_seen = '0;
  int record_writes = 0;
  int unsigned wake_cycle = 0;
  int unsigned update_cycle = 0;
  int unsigned record_cycle = 0;

  always @(posedge clk) begin
    if (rep_update) update_cycle <= cycle;
    if (record_write) record_cycle <= cycle;
  end

  always @(posedge clk) begin
    if (record_write) begin
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        record_state[i] <= live_state[i];
        record_row[i]   <= ROW_FIELD_W'(live_row[i][ROW_W-1:0]);
      end
      record_writes <= record_writes + 1;
    end
    irq_seen <= irq_seen | irq_events;
  end

  // power-off watch: stop within the bound, quiet until the next wake
  bit off_active = 0;
  int unsigned off_time = 0;
  bit off_stop_seen = 0;
  bit off_snapped = 0;
  int off_record_writes = 0;
  logic [NUM_MEMS-1:0][2:0] off_snap;

  always @(posedge clk) begin
    if (off_active && rst_n) begin
      if (seq_stop && !off_snapped) begin
        off_stop_seen = 1;
        off_snapped   = 1;
        off_snap      = live_state;
      end
      if (cycle > off_time + 4 && (rep_update || bist_start || chain_start || record_write)) begin
        fail("activity after the power-off");
      end
      // a run that completes before the request has passed the synchronizer keeps its record
      if (cycle == off_time + 5) off_record_writes = record_writes;
      if (cycle >= off_time + ABORT_CYCLES) begin
        if (!off_stop_seen) fail("no stop pulse within the power-off bound");
        if (bist_busy || chain_busy || rep_shift || mem_ready || wake_ack) begin
          fail("not quiet at the power-off bound");
        end
        if (cycle == off_time + ABORT_CYCLES) begin
          checks++;
          for (int i = 0; i < int'(NUM_MEMS); i++) begin
            int expected;
            expected = (off_snap[i] == MEM_NOT_RUN || off_snap[i] == MEM_ALLOCATED) ? MEM_NOT_RUN
                : off_snap[i];
            if (live_state[i] != 3'(expected)) begin
              fail($sformatf(
                   "live %0d is %0d after the power-off, expected %0d", i, live_state[i], expected
                   ));
            end
          end
          if (record_writes != off_record_writes) begin
            fail($sformatf("record written %0d cycles after the power-off", record_cycle - off_time
                 ));
          end
        end
      end
    end
  end

  // handshake and memory ready, every cycle
  logic wake_ack_prev = 1'b0;
  logic wake_req_prev = 1'b0;
  bit   ack_hold = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_ready) begin
        for (int i = 0; i < int'(NUM_MEMS); i++) begin
          if (!is_final(live_state[i])) fail("memory ready with a live state not final");
        end
        if (bist_busy || chain_busy || running) fail("memory ready while an engine runs");
      end
      if (wake_ack && !wake_ack_prev && !wake_req_prev) fail("acknowledge rose without a request");
      if (rep_shift && !chain_busy) fail("chain shift while not busy");
      if (ack_hold && !wake_ack) fail("acknowledge fell during a started run");
    end
    wake_ack_prev <= wake_ack;
    wake_req_prev <= wake_req;
  end

  // power-off rules at the synchronizer inputs, for the tests that move both inputs.
  // An update pulse or record write up to 3 cycles after a change is allowed,
  // because the hub cannot see the change before it leaves the synchronizer.
  localparam int unsigned SEEN_AGE = 4;

  typedef struct packed {
    logic [31:0] start;
    logic        low_seen;
    logic        idle_seen;
  } fall_t;

  bit spec_watch = 0;
  bit power_in_prev = 0;
  int unsigned off_cycles = 0;
  fall_t falls[$];
  logic [NUM_MEMS-1:0][2:0] seen_state;
  logic [NUM_MEMS-1:0][ROW_FIELD_W-1:0] seen_row;
  logic [NUM_MEMS-1:0] seen_timeout;
  logic spec_ready_prev = 1'b0;
  logic spec_ack_prev = 1'b0;

  always @(posedge clk) begin
    bit power_in;
    fall_t fall;
    power_in = wake_async && pwr_async;
    if (!rst_n) begin
      off_cycles = 0;
      falls.delete();
    end else begin
      if (power_in) off_cycles = 0;
      else off_cycles++;
      if (power_in_prev && !power_in) begin
        fall = '0;
        fall.start = cycle;
        falls.push_back(fall);
      end

      // states once the hub has seen the change
      if (off_cycles == SEEN_AGE + 1) begin
        seen_state   = live_state;
        seen_row     = live_row;
        seen_timeout = live_timeout;
      end

      if (spec_watch) begin
        if (off_cycles > SEEN_AGE) begin
          if (rep_update || record_write) fail("update pulse or record write with the power off");
          if (bist_start || chain_start || live_clear) fail("engine started with the power off");
        end
        if (off_cycles == ABORT_CYCLES + 1) checks++;
        if (off_cycles > ABORT_CYCLES) begin
          if (bist_busy || chain_busy || rep_shift || running || mem_ready || wake_ack) begin
            fail("not quiet with the power off past the bound");
          end
          for (int i = 0; i < int'(NUM_MEMS); i++) begin
            if (is_final(seen_state[i])) begin
              if (live_state[i] != seen_state[i] || live_row[i] != seen_row[i]
                  || live_timeout[i] != seen_timeout[i])
                fail($sformatf("final live %0d changed with the power off", i));
            end else if (live_state[i] != MEM_NOT_RUN || live_row[i] != '0 || live_timeout[i]) begin
              fail($sformatf(
                   "unfinished live %0d is state %0d row %0d timeout %0d with the power off",
                   i,
                   live_state[i],
                   live_row[i],
                   live_timeout[i]
                   ));
            end
          end
        end

        // every fall, even when the power returns inside the bound
        foreach (falls[f]) begin
          int unsigned age;
          age = cycle - falls[f].start;
          if (age >= SEEN_AGE && (rep_update || record_write)) begin
            fail($sformatf("update pulse or record write %0d cycles after a power fall", age));
          end
          if (!mem_ready && !wake_ack) falls[f].low_seen = 1;
          if (!bist_busy && !chain_busy && !rep_shift) falls[f].idle_seen = 1;
          if (age == ABORT_CYCLES) begin
            checks++;
            if (!falls[f].low_seen) fail("memory ready or acknowledge high through a power-off bound");
            if (!falls[f].idle_seen) fail("an engine busy through a power-off bound");
          end
        end

        if (mem_ready && !spec_ready_prev && !wake_ack) fail("memory ready rose without the acknowledge");
        if (wake_ack && !spec_ack_prev && !(mem_ready && !spec_ready_prev))
          fail("acknowledge rose without memory ready");
      end
      while (falls.size() != 0 && cycle - falls[0].start >= ABORT_CYCLES) void'(falls.pop_front());
    end
    power_in_prev = power_in;
    spec_ready_prev <= mem_ready;
    spec_ack_prev <= wake_ack;
  end

  // expected results of a boot
  logic [2:0] exp_state[NUM_MEMS];
  int exp_row[NUM_MEMS];
  logic [FIELD_W-1:0] exp_latch[NUM_MEMS];
  logic [NUM_MEMS-1:0] exp_rerun_group;
  bit exp_record_write;
  bit exp_first_pass;
  bit exp_chain_fail;
  bit exp_fallback;
  bit exp_unrepairable;
  int exp_updates;

  function automatic void model_bist(int op_base);
    bit any_allocated;
    exp_record_write = 1;
    exp_first_pass   = 0;
    exp_rerun_group  = '0;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      exp_state[i] = MEM_NOT_RUN;
      exp_row[i]   = 0;
    end

    if (break_op == op_base) begin
      exp_chain_fail = 1;
      for (int i = 0; i < int'(NUM_MEMS); i++) exp_state[i] = MEM_UNREPAIRABLE;
      return;
    end
    exp_updates++;
    exp_first_pass = 1;
    for (int i = 0; i < int'(NUM_MEMS); i++) exp_latch[i] = '0;

    // first pass with every spare off
    any_allocated = 0;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      int lowest;
      lowest = 1 << ROW_W;
      for (int k = 0; k < fault_count[i]; k++)
      if (fault_row[i][k] < lowest) lowest = fault_row[i][k];
      if (fault_count[i] == 0) begin
        exp_state[i] = MEM_PASS;
      end else begin
        exp_row[i]   = lowest;
        exp_state[i] = (fault_count[i] == 1) ? MEM_ALLOCATED : MEM_UNREPAIRABLE;
        if (fault_count[i] == 1) any_allocated = 1;
      end
    end
    if (!any_allocated) return;

    if (break_op == op_base + 1) begin
      exp_chain_fail = 1;
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        if (exp_state[i] == MEM_ALLOCATED) exp_state[i] = MEM_UNREPAIRABLE;
      end
      return;
    end
    exp_updates++;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (exp_state[i] == MEM_ALLOCATED) begin
        exp_latch[i]       = {1'b1, ROW_W'(exp_row[i])};
        exp_rerun_group[i] = 1'b1;
        exp_state[i]       = spare_bad[i] ? MEM_UNREPAIRABLE : MEM_REPAIRED;
      end
    end
  endfunction

  function automatic bit record_is_valid();
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (!is_final(record_state[i])) return 0;
      if (record_state[i] == MEM_REPAIRED && int'(record_row[i]) >= rows_of(i)) return 0;
    end
    return 1;
  endfunction

  function automatic void model_boot(bit reload);
    exp_chain_fail = 0;
    exp_fallback   = 0;
    exp_updates    = 0;
    for (int i = 0; i < int'(NUM_MEMS); i++) exp_latch[i] = chain_latch[i];
    if (!reload) begin
      model_bist(0);
    end else if (!record_is_valid()) begin
      exp_fallback = 1;
      model_bist(0);
    end else if (break_op == 0) begin
      exp_chain_fail = 1;
      exp_fallback   = 1;
      model_bist(1);
    end else begin
      exp_record_write = 0;
      exp_first_pass   = 0;
      exp_rerun_group  = '0;
      exp_updates      = 1;
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        exp_state[i] = record_state[i];
        exp_row[i]   = record_row[i];
        exp_latch[i] = (record_state[i] == MEM_REPAIRED) ? {1'b1, ROW_W'(record_row[i])} : '0;
      end
    end
    exp_unrepairable = 0;
    if (exp_record_write) begin
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        if (exp_state[i] == MEM_UNREPAIRABLE) exp_unrepairable = 1;
      end
    end
  endfunction

  // stimulus helpers
  task automatic random_faults(int single_only);
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      int pick;
      pick = $urandom_range(99);
      fault_count[i] = (pick < 40) ? 0 : (pick < 75 || single_only != 0) ? 1 : (pick < 90) ? 2 : 3;
      for (int k = 0; k < fault_count[i]; k++) begin
        bit fresh;
        do begin
          fault_row[i][k] = $urandom_range(rows_of(i) - 1);
          fresh = 1;
          for (int j = 0; j < k; j++) if (fault_row[i][j] == fault_row[i][k]) fresh = 0;
        end while (!fresh);
      end
      spare_bad[i] = single_only == 0 && $urandom_range(99) < 15;
    end
  endtask

  task automatic clear_counts();
    chain_ops     = 0;
    chain_updates = 0;
    bist_starts   = 0;
    irq_seen      = '0;
    record_writes = 0;
  endtask

  task automatic wake();
    @(negedge clk);
    pwr_async  = 1'b1;
    wake_async = 1'b1;
    off_active = 0;
    wake_cycle = cycle;
  endtask

  task automatic wait_ready();
    int unsigned limit;
    limit = cycle + READY_LIMIT;
    while (!mem_ready) begin
      @(posedge clk);
      if (cycle > limit) fail("memory ready did not rise");
    end
    @(negedge clk);
  endtask

  // with until_ready it gives up once memory is ready, since the run is then past the state
  task automatic wait_state(seq_state_e state, output bit reached,
                            input int unsigned cycles = READY_LIMIT, input bit until_ready = 0);
    int unsigned limit;
    limit   = cycle + cycles;
    reached = 0;
    while (cycle < limit) begin
      @(posedge clk);
      if (status[2:0] == state) begin
        reached = 1;
        return;
      end
      if (until_ready && mem_ready) return;
    end
  endtask

  task automatic watch_power_off();
    off_active        = 1;
    off_time          = cycle;
    off_stop_seen     = 0;
    off_snapped       = 0;
    off_record_writes = record_writes;
  endtask

  task automatic end_power_off();
    while (cycle < off_time + ABORT_CYCLES + 4) @(negedge clk);
    wake_async = 1'b0;
    pwr_async  = 1'b1;
    repeat (4) @(posedge clk);
    if (status[2:0] != SEQ_IDLE)
      fail($sformatf("sequencer in state %0d after the power-off", status[2:0]));
    off_active = 0;
  endtask

  task automatic power_off(bit drop_supply);
    @(negedge clk);
    watch_power_off();
    if (drop_supply) pwr_async = 1'b0;
    else wake_async = 1'b0;
    end_power_off();
  endtask

  // falls one cycle apart: request then supply, supply then request, or the
  // request falling, rising with the supply falling, and falling again
  task automatic power_off_apart(int pattern);
    @(negedge clk);
    watch_power_off();
    unique case (pattern)
      0: begin
        wake_async = 1'b0;
        @(negedge clk);
        pwr_async = 1'b0;
      end
      1: begin
        pwr_async = 1'b0;
        @(negedge clk);
        wake_async = 1'b0;
      end
      default: begin
        wake_async = 1'b0;
        @(negedge clk);
        wake_async = 1'b1;
        pwr_async  = 1'b0;
        @(negedge clk);
        wake_async = 1'b0;
      end
    endcase
    end_power_off();
  endtask

  task automatic check_boot();
    checks++;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (live_state[i] != exp_state[i] || int'(live_row[i]) != exp_row[i] || live_timeout[i]) begin
        fail($sformatf(
             "live %0d is state %0d row %0d timeout %0d, expected state %0d row %0d",
             i,
             live_state[i],
             live_row[i],
             live_timeout[i],
             exp_state[i],
             exp_row[i]
             ));
      end
      if (chain_latch[i] != exp_latch[i]) begin
        fail($sformatf("repair latch %0d holds %h, expected %h", i, chain_latch[i], exp_latch[i]));
      end
      if (exp_record_write && (record_state[i] != exp_state[i] || int'(record_row[i]) != exp_row[i]))
        fail($sformatf("record %0d differs from the expected live state", i));
    end
    if (record_writes != int'(exp_record_write))
      fail($sformatf("%0d record writes", record_writes));
    if (chain_updates != exp_updates) begin
      fail($sformatf("%0d chain updates, expected %0d", chain_updates, exp_updates));
    end
    if (irq_seen[IRQ_DONE] != 1'b1) fail("no done interrupt");
    if (irq_seen[IRQ_UNREPAIRABLE] != exp_unrepairable) fail("unrepairable interrupt differs");
    if (irq_seen[IRQ_CHAIN] != exp_chain_fail) fail("chain check interrupt differs");
    if (irq_seen[IRQ_WATCHDOG]) fail("watchdog interrupt");
    if (status[SEQ_STATUS_CHAIN_FAIL] != exp_chain_fail) fail("chain check status differs");
    if (status[SEQ_STATUS_FALLBACK] != exp_fallback) fail("fallback status differs");
    if (status[SEQ_STATUS_WDOG]) fail("watchdog status set");
    if (status[2:0] != SEQ_READY || !status[SEQ_STATUS_READY] || status[SEQ_STATUS_RUNNING]) begin
      fail("status is not ready");
    end
    if (!wake_ack) fail("no acknowledge with memory ready");
    if (exp_first_pass && group_seen[0] != '1) fail("first pass did not take every instance");
    if (exp_rerun_group != '0 && group_seen[1] != exp_rerun_group) fail("re-run group differs");
  endtask

  task automatic boot(bit reload, int broken_op);
    boot_reload = reload;
    break_op    = broken_op;
    break_mem   = $urandom_range(NUM_MEMS - 1);
    clear_counts();
    model_boot(reload);
    wake();
    wait_ready();
    check_boot();
  endtask

  // a boot whose record written by firmware is checked against the reload rules
  task automatic write_record(int invalid_kind);
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      int pick;
      pick = $urandom_range(2);
      record_state[i] = (pick == 0) ? MEM_PASS : (pick == 1) ? MEM_REPAIRED : MEM_UNREPAIRABLE;
      record_row[i] = $urandom_range(rows_of(i) - 1);
    end
    if (invalid_kind != 0) begin
      int victim;
      victim = $urandom_range(NUM_MEMS - 1);
      unique case (invalid_kind)
        1: record_state[victim] = MEM_NOT_RUN;
        2: record_state[victim] = MEM_ALLOCATED;
        3: record_state[victim] = 3'(5 + $urandom_range(2));
        default: begin
          // a row past the smallest instance, still inside the field
          victim = 5;
          record_state[victim] = MEM_REPAIRED;
          record_row[victim] = rows_of(victim) + $urandom_range((1 << ROW_W) - rows_of(victim) - 1);
        end
      endcase
    end
  endtask

  // rst_n changes at the next falling edge, or with reset_at_edge by a
  // nonblocking assignment at the rising edge before it, as from a reset
  // synchronizer. The units sample the same values either way, and the task
  // returns at the falling edge.
  task automatic reset_change(logic value);
    if (reset_at_edge) begin
      if (!clk) @(posedge clk);
      else if ($time % (2 * HALF_PERIOD) != HALF_PERIOD)
        fail("reset change asked for after a rising edge");
      rst_n <= value;
      @(negedge clk);
    end else begin
      @(negedge clk);
      rst_n = value;
    end
  endtask

  task automatic reset_hub(int unsigned cycles = 3);
    reset_change(1'b0);
    for (int count = 1; count <= cycles; count++) begin
      @(posedge clk);
      // the synchronizer releases at the last reset edge
      if (reset_at_edge && count == cycles) rst_n <= 1'b1;
      #1;
      if (mem_ready || wake_ack || rep_shift || rep_update || bist_start || chain_start || seq_stop
          || running || record_write) begin
        fail("outputs active in reset");
      end
    end
    if (reset_at_edge) @(negedge clk);
    else reset_change(1'b1);
    #1;
    if (status != '0) fail("status not zero after reset");
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (live_state[i] != MEM_NOT_RUN || live_row[i] != '0 || live_timeout[i])
        fail($sformatf(
             "live %0d is state %0d row %0d timeout %0d after reset",
             i,
             live_state[i],
             live_row[i],
             live_timeout[i]
             ));
    end
  endtask

  // tests
  task automatic test_boot(int rounds);
    for (int round = 0; round < rounds; round++) begin
      random_faults(0);
      randomize_chain();
      boot(0, -1);
      // start bit while ready: a new run with the acknowledge held
      if ($urandom_range(2) == 0) begin
        random_faults(0);
        clear_counts();
        model_boot(0);
        @(negedge clk);
        start_run = 1'b1;
        @(negedge clk);
        start_run = 1'b0;
        ack_hold  = 1;
        repeat (2) @(posedge clk);
        if (mem_ready) fail("memory ready during a started run");
        wait_ready();
        ack_hold = 0;
        check_boot();
      end
      // start bit during a run is ignored
      if ($urandom_range(3) == 0) begin
        power_off($urandom_range(1));
        random_faults(0);
        clear_counts();
        model_boot(0);
        break_op = -1;
        wake();
        repeat (20 + $urandom_range(200)) @(posedge clk);
        @(negedge clk);
        start_run = 1'b1;
        @(negedge clk);
        start_run = 1'b0;
        wait_ready();
        check_boot();
      end
      power_off($urandom_range(1));
    end
  endtask

  task automatic test_chain(int rounds);
    for (int round = 0; round < rounds; round++) begin
      random_faults(round % 2);
      randomize_chain();
      boot(0, round % 2);
      power_off(0);
    end
  endtask

  task automatic test_reload(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int kind;
      kind = round % 6;
      random_faults(0);
      randomize_chain();
      if (kind == 0) begin
        // record from a run, then a clean reload
        boot(0, -1);
        power_off($urandom_range(1));
      end else if (kind < 5) begin
        write_record(kind);
      end else begin
        write_record(0);
      end
      boot(1, (kind == 5) ? 0 : -1);
      power_off($urandom_range(1));
    end
  endtask

  task automatic test_watchdog(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned run_start;
      int unsigned expiry;
      bit reload;
      logic [NUM_MEMS-1:0][2:0] snap;
      logic [NUM_MEMS-1:0] snap_timeout;
      reload = (round % 3) == 2;
      random_faults(round % 2);
      randomize_chain();
      if (reload) write_record(0);
      wdog_exp = 5'(5 + $urandom_range(5));
      boot_reload = reload;
      break_op = -1;
      clear_counts();
      model_boot(reload);
      wake();
      while (!running) @(posedge clk);
      run_start = cycle;
      while (!seq_timeout && !mem_ready) @(posedge clk);
      if (mem_ready) begin
        // the run finished first
        if ((cycle - run_start) < (1 << wdog_exp)) begin
          @(negedge clk);
          check_boot();
        end else begin
          fail("run outlived its watchdog");
        end
      end else begin
        expiry = cycle - run_start;
        snap = live_state;
        snap_timeout = live_timeout;
        if (expiry < (1 << wdog_exp) || expiry > (1 << wdog_exp) + 2) begin
          fail($sformatf("watchdog after %0d cycles, exponent %0d", expiry, wdog_exp));
        end
        wait_ready();
        checks++;
        for (int i = 0; i < int'(NUM_MEMS); i++) begin
          bit unfinished;
          // a reload clears the live states at its start, so before its update pulse every
          // instance is unfinished whatever the earlier wake left
          unfinished = snap[i] == MEM_NOT_RUN || snap[i] == MEM_ALLOCATED ||
              (reload && chain_updates == 0);
          if (unfinished && (live_state[i] != MEM_UNREPAIRABLE || !live_timeout[i]))
            fail($sformatf("live %0d not timed out", i));
          if (!unfinished && (live_state[i] != snap[i] || live_timeout[i] != snap_timeout[i]))
            fail($sformatf(
                 "live %0d changed by the watchdog from %0d to %0d", i, snap[i], live_state[i]));
        end
        if (record_writes != 0) fail("record written after the watchdog");
        if (!irq_seen[IRQ_WATCHDOG] || irq_seen[IRQ_DONE]) fail("watchdog interrupts differ");
        if (!status[SEQ_STATUS_WDOG] || status[2:0] != SEQ_READY) fail("watchdog status differs");
        if (!wake_ack) fail("no acknowledge after the watchdog");
      end
      power_off($urandom_range(1));
      wdog_exp = BOOT_WDOG_RESET;
    end
  endtask

  // expiry in the cycles around the end of a failing repair chain: an instance
  // that the chain made UNREPAIRABLE must come with the chain check flags
  task automatic test_expiry_at_chain_end();
    int edge_runs;
    edge_runs = 0;
    for (int length = 150; length <= 200; length++) begin
      bit chain_made;
      random_faults(1);
      fault_count[0] = 1;
      randomize_chain();
      wdog_exp = 5'd9;
      boot_reload = 1'b0;
      break_op = 1;
      break_mem = $urandom_range(NUM_MEMS - 1);
      forced_pass_len = length;
      clear_counts();
      wake();
      wait_ready();
      checks++;
      chain_made = 0;
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        if (fault_count[i] == 1 && live_state[i] == MEM_UNREPAIRABLE && !live_timeout[i]) begin
          chain_made = 1;
        end
      end
      if (chain_made && (!irq_seen[IRQ_CHAIN] || !status[SEQ_STATUS_CHAIN_FAIL])) begin
        fail($sformatf(
             "pass of %0d cycles: chain check failure without its interrupt or status", length));
      end
      if (chain_made && irq_seen[IRQ_WATCHDOG]) edge_runs++;
      power_off(0);
    end
    forced_pass_len = -1;
    wdog_exp = BOOT_WDOG_RESET;
    if (edge_runs == 0) fail("no expiry met the end of the repair chain");
  endtask

  // power-off in the cycles around the last repair chain update and the record write
  task automatic test_power_at_phase_end();
    int unsigned targets[2];
    random_faults(1);
    fault_count[0] = 1;
    randomize_chain();
    forced_pass_len = 200;
    boot(0, -1);
    targets[0] = update_cycle - wake_cycle;
    targets[1] = record_cycle - wake_cycle;
    power_off(0);
    foreach (targets[t]) begin
      for (int offset = -6; offset <= 3; offset++) begin
        random_faults(1);
        fault_count[0] = 1;
        randomize_chain();
        break_op = -1;
        clear_counts();
        wake();
        while (cycle < wake_cycle + targets[t] + offset) @(negedge clk);
        power_off($urandom_range(1));
        boot(0, -1);
        power_off($urandom_range(1));
      end
    end
    forced_pass_len = -1;
  endtask

  // one fault in instance 0, a fresh chain and an empty record, reloaded when the target is the reload
  task automatic prepare_phase_run(seq_state_e target);
    random_faults(1);
    fault_count[0] = 1;
    randomize_chain();
    write_record(0);
    boot_reload = target == SEQ_RELOAD;
    break_op = -1;
    clear_counts();
  endtask

  task automatic test_power(int rounds);
    seq_state_e targets[8];
    targets = '{
        SEQ_CHAIN_CLEAR,
        SEQ_FIRST_PASS,
        SEQ_REPAIR_CHAIN,
        SEQ_RERUN,
        SEQ_RELOAD,
        SEQ_READY,
        SEQ_STOPPING,
        SEQ_IDLE
    };
    for (int round = 0; round < rounds; round++) begin
      seq_state_e target;
      bit reached;
      target = targets[round%8];
      prepare_phase_run(target);
      if (target == SEQ_STOPPING) wdog_exp = 5'd8;
      if (target != SEQ_IDLE) begin
        wake();
        wait_state(target, reached);
        if (!reached) fail($sformatf("state %0d not reached", target));
        repeat ((target == SEQ_STOPPING) ? 0 : $urandom_range(30)) @(posedge clk);
      end else begin
        // a request without supply, then the request falls
        @(negedge clk);
        pwr_async  = 1'b0;
        wake_async = 1'b1;
        repeat (10) @(posedge clk);
      end
      power_off(target == SEQ_IDLE ? 0 : $urandom_range(1));
      wdog_exp = BOOT_WDOG_RESET;
      // the next boot is whole again
      random_faults(0);
      boot(0, -1);
      power_off($urandom_range(1));
    end
  endtask

  task automatic test_reset(int rounds);
    for (int round = 0; round < rounds; round++) begin
      random_faults(0);
      randomize_chain();
      clear_counts();
      wake();
      repeat ($urandom_range(600)) @(posedge clk);
      reset_hub();
      // wake already high in the first cycle after reset
      wake_async = (round % 2) == 0;
      @(negedge clk);
      wake_async = 1'b1;
      boot(0, -1);
      power_off($urandom_range(1));
    end
  endtask

  // resets of 1, 2 and 3 cycles, or of +reset_cycles alone, with the wake
  // acknowledged and memory ready, in the first pass and in a repair chain
  // shift; the request and the supply stay high, so a new BIST boot must follow
  // each reset
  task automatic test_reset_short();
    for (int cycles = shortest_reset; cycles <= longest_reset; cycles++) begin
      for (int point = 0; point < 3; point++) begin
        bit reached;
        random_faults(1);
        fault_count[0] = 1;
        randomize_chain();
        if (point == 0) begin
          boot(0, -1);
          if (!mem_ready || !wake_ack) fail("not ready before the reset");
        end else begin
          boot_reload = 1'b0;
          break_op = -1;
          clear_counts();
          wake();
          wait_state(point == 1 ? SEQ_FIRST_PASS : SEQ_REPAIR_CHAIN, reached);
          if (!reached) fail($sformatf("point %0d not reached", point));
          if (point == 1) begin
            repeat (5 + $urandom_range(40)) @(posedge clk);
            if (!bist_busy) fail("march not running at the reset");
          end else begin
            while (!rep_shift) @(posedge clk);
            repeat (3) @(posedge clk);
            if (!rep_shift) fail("repair chain not shifting at the reset");
          end
        end
        reset_hub(cycles);
        boot(0, -1);
        power_off($urandom_range(1));
      end
    end
  endtask

  // a one-cycle reset whose edge meets a power-off request that has just
  // passed the synchronizer, in the first pass and with memory ready; the
  // request stays low, so the hub must stay idle until the next wake
  task automatic test_reset_at_power_off();
    for (int lag = 0; lag < 4; lag++) begin
      for (int point = 0; point < 2; point++) begin
        bit drop_supply;
        bit reached;
        drop_supply = ((lag + point) % 2) == 1;
        random_faults(1);
        fault_count[0] = 1;
        randomize_chain();
        if (point == 0) begin
          boot(0, -1);
        end else begin
          boot_reload = 1'b0;
          break_op = -1;
          clear_counts();
          wake();
          wait_state(SEQ_FIRST_PASS, reached);
          if (!reached) fail("first pass not reached");
          repeat (5 + $urandom_range(20)) @(posedge clk);
          @(negedge clk);
          if (!bist_busy) fail("march not running at the power-off");
        end

        if (drop_supply) pwr_async = 1'b0;
        else wake_async = 1'b0;
        repeat (lag) @(negedge clk);
        reset_hub(1);

        repeat (ABORT_CYCLES) begin
          @(posedge clk);
          if (wake_ack || mem_ready || running || bist_start || chain_start || rep_update
              || record_write)
            fail("hub active after a reset with the power off");
        end
        if (status[2:0] != SEQ_IDLE) fail("sequencer not idle after a reset with the power off");
        checks++;

        random_faults(0);
        boot(0, -1);
        power_off($urandom_range(1));
      end
    end
  endtask

  // a one-cycle reset at the edges around the watchdog expiry of a first
  // pass, found from a run of the same length without a reset; the register
  // file resets the exponent with the hub
  task automatic test_reset_at_expiry();
    localparam logic [BOOT_WDOG_W-1:0] EXPONENT = 5'd7;
    int unsigned expiry;

    random_faults(1);
    randomize_chain();
    wdog_exp = EXPONENT;
    forced_pass_len = 600;
    boot_reload = 1'b0;
    break_op = -1;
    clear_counts();
    wake();
    while (!running) @(posedge clk);
    expiry = 0;
    while (!seq_timeout) begin
      @(posedge clk);
      expiry++;
      if (expiry > (1 << EXPONENT) + 2) fail("no watchdog expiry within its bound");
    end
    if (expiry < (1 << EXPONENT)) fail($sformatf("watchdog after %0d cycles", expiry));
    wait_ready();
    power_off(0);

    for (int offset = -2; offset <= 0; offset++) begin
      random_faults(1);
      randomize_chain();
      wdog_exp = EXPONENT;
      clear_counts();
      wake();
      while (!running) @(posedge clk);
      repeat (int'(expiry) - 1 + offset) @(negedge clk);
      reset_hub(1);
      wdog_exp = BOOT_WDOG_RESET;
      forced_pass_len = -1;
      boot(0, -1);
      forced_pass_len = 600;
      power_off($urandom_range(1));
    end
    forced_pass_len = -1;
  endtask

  // both inputs falling one cycle apart in every phase of a run and with memory ready
  task automatic test_power_apart(int rounds);
    seq_state_e targets[6];
    targets = '{
        SEQ_CHAIN_CLEAR,
        SEQ_FIRST_PASS,
        SEQ_REPAIR_CHAIN,
        SEQ_RERUN,
        SEQ_RELOAD,
        SEQ_READY
    };
    spec_watch = 1;
    for (int round = 0; round < rounds; round++) begin
      for (int pattern = 0; pattern < 3; pattern++) begin
        foreach (targets[t]) begin
          bit reached;
          prepare_phase_run(targets[t]);
          wake();
          if (targets[t] == SEQ_READY) begin
            wait_ready();
            repeat ($urandom_range(10)) @(posedge clk);
          end else begin
            wait_state(targets[t], reached);
            if (!reached) fail($sformatf("state %0d not reached", targets[t]));
            repeat ($urandom_range(30)) @(posedge clk);
          end
          @(negedge clk);
          if (status[2:0] != targets[t]) fail($sformatf("state %0d left before the falls", targets[t]));
          if (targets[t] == SEQ_READY && (!mem_ready || !wake_ack)) fail("not ready before the falls");
          power_off_apart(pattern);

          random_faults(0);
          boot(0, -1);
          power_off($urandom_range(1));
        end
      end
    end
    spec_watch = 0;
  endtask

  // both inputs rise and fall at random times across boots, runs and memory ready
  task automatic test_power_random(int rounds);
    seq_state_e targets[10];
    targets = '{
        SEQ_CHAIN_CLEAR,
        SEQ_FIRST_PASS,
        SEQ_FIRST_PASS,
        SEQ_REPAIR_CHAIN,
        SEQ_REPAIR_CHAIN,
        SEQ_RERUN,
        SEQ_RERUN,
        SEQ_RELOAD,
        SEQ_READY,
        SEQ_READY
    };
    spec_watch = 1;
    for (int round = 0; round < rounds; round++) begin
      random_faults(round % 2);
      if (round % 2 == 0) fault_count[0] = 1;
      randomize_chain();
      write_record(($urandom_range(3) == 0) ? 1 + $urandom_range(3) : 0);
      boot_reload = $urandom_range(2) == 0;
      break_op = -1;
      clear_counts();

      for (int move = 0; move < 60; move++) begin
        int pick;
        pick = $urandom_range(99);

        // time to the next change
        if (wake_async && pwr_async && pick < 55) begin
          bit reached;
          wait_state(targets[$urandom_range(9)], reached, 3000, 1'b1);
          @(negedge clk);
          repeat ($urandom_range(40)) @(negedge clk);
        end else if (pick < 65) begin
          repeat ($urandom_range(4)) @(negedge clk);
        end else if (pick < 85) begin
          repeat (5 + $urandom_range(55)) @(negedge clk);
        end else begin
          repeat (ABORT_CYCLES + $urandom_range(100)) @(negedge clk);
        end

        // which input changes, or both in the same cycle
        pick = $urandom_range(99);
        if (wake_async && pwr_async) begin
          if (pick < 40) wake_async = 1'b0;
          else if (pick < 80) pwr_async = 1'b0;
          else {wake_async, pwr_async} = 2'b00;
        end else if (wake_async || pwr_async) begin
          if (pick < 50) {wake_async, pwr_async} = 2'b11;
          else if (pick < 80) {wake_async, pwr_async} = 2'b00;
          else {wake_async, pwr_async} = ~{wake_async, pwr_async};
        end else begin
          if (pick < 35) wake_async = 1'b1;
          else if (pick < 70) pwr_async = 1'b1;
          else {wake_async, pwr_async} = 2'b11;
        end
      end

      // a later wake makes a whole run
      wake();
      repeat (5 + $urandom_range(50)) @(posedge clk);
      power_off($urandom_range(1));
      boot(boot_reload, -1);
      power_off($urandom_range(1));
    end
    spec_watch = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_memctl_boot";
    void'($urandom(seed));
    reset_at_edge = $test$plusargs("reset_at_edge");
    if ($value$plusargs("reset_cycles=%d", shortest_reset)) longest_reset = shortest_reset;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      fault_count[i] = 0;
      spare_bad[i]   = 0;
      chain_reg[i]   = '0;
      chain_latch[i] = '0;
    end
    randomize_chain();

    repeat (3) @(posedge clk);
    reset_change(1'b1);
    #1;
    if (status != '0) fail("status not zero after reset");

    unique case (test_name)
      "unit_memctl_boot": test_boot(12);
      "unit_memctl_chain": test_chain(8);
      "unit_memctl_reload": test_reload(12);
      "unit_memctl_watchdog": begin
        test_watchdog(9);
        test_expiry_at_chain_end();
      end
      "unit_memctl_power": begin
        test_power(16);
        test_power_at_phase_end();
      end
      "unit_memctl_power_apart": test_power_apart(2);
      "unit_memctl_power_random": test_power_random(10);
      "unit_memctl_reset": test_reset(6);
      "unit_memctl_reset_short": test_reset_short();
      "unit_memctl_reset_power": test_reset_at_power_off();
      "unit_memctl_reset_expiry": test_reset_at_expiry();
      "unit_memctl_all": begin
        test_boot(4);
        test_chain(3);
        test_reload(6);
        test_watchdog(3);
        test_power(6);
        test_reset(2);
      end
      default: fail("unknown test");
    endcase

    $display("%0d checks in %0d cycles", checks, cycle);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
