module tb_bist_env
  import sbr_pkg::*;
  import tb_bist_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2048},
    parameter int unsigned MEM_COL_BITS = 2,
    parameter bit SIZE_DEFAULT = 1'b0,
    parameter string NAME = "env"
) (
    input logic i_clk
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned PASS_LIMIT = 2_000_000;

  typedef march_elem_t [MARCH_MAX_ELEMS-1:0] program_t;

  int errors = 0;

  // stimulus
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [NUM_MEMS-1:0] group = '0;
  logic [NUM_MEMS-1:0] drop;
  logic stop = 1'b0;
  logic [3:0] march_len = 4'd0;
  program_t march = '0;
  logic bg_solid = 1'b1;
  logic bg_checker = 1'b0;

  // unit outputs
  logic busy;
  logic done;
  logic fail;
  logic [MEM_INDEX_W-1:0] fail_mem;
  logic [ROW_W-1:0] fail_row;
  logic [ADDR_W-1:0] tb_addr;
  logic [31:0] tb_wdata;
  logic tb_we;
  logic [NUM_MEMS-1:0] tb_sel;
  logic [NUM_MEMS-1:0][31:0] tb_rdata;

  // with SIZE_DEFAULT the unit takes its own instance sizes, which MEM_WORDS must then match
  if (SIZE_DEFAULT) begin : g_size_default
    sbr_bist #(
        .NUM_MEMS    (NUM_MEMS),
        .ADDR_W      (ADDR_W),
        .MEM_COL_BITS(MEM_COL_BITS)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (rst_n),
        .i_start     (start),
        .i_group     (group),
        .i_drop      (drop),
        .i_stop      (stop),
        .i_march_len (march_len),
        .i_march     (march),
        .i_bg_solid  (bg_solid),
        .i_bg_checker(bg_checker),
        .o_busy      (busy),
        .o_done      (done),
        .o_fail      (fail),
        .o_fail_mem  (fail_mem),
        .o_fail_row  (fail_row),
        .o_tb_addr   (tb_addr),
        .o_tb_wdata  (tb_wdata),
        .o_tb_we     (tb_we),
        .o_tb_sel    (tb_sel),
        .i_tb_rdata  (tb_rdata)
    );
  end else begin : g_size_given
    sbr_bist #(
        .NUM_MEMS    (NUM_MEMS),
        .ADDR_W      (ADDR_W),
        .MEM_WORDS   (MEM_WORDS),
        .MEM_COL_BITS(MEM_COL_BITS)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (rst_n),
        .i_start     (start),
        .i_group     (group),
        .i_drop      (drop),
        .i_stop      (stop),
        .i_march_len (march_len),
        .i_march     (march),
        .i_bg_solid  (bg_solid),
        .i_bg_checker(bg_checker),
        .o_busy      (busy),
        .o_done      (done),
        .o_fail      (fail),
        .o_fail_mem  (fail_mem),
        .o_fail_row  (fail_row),
        .o_tb_addr   (tb_addr),
        .o_tb_wdata  (tb_wdata),
        .o_tb_we     (tb_we),
        .o_tb_sel    (tb_sel),
        .i_tb_rdata  (tb_rdata)
    );
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR %s: %s", NAME, text);
  endfunction

  // sram instances behind the test bus
  // Read data changes only on a read of the instance and holds through writes.
  sram_image mems[NUM_MEMS];

  initial begin
    for (int i = 0; i < NUM_MEMS; i++) mems[i] = new(MEM_WORDS[i]);
  end

  // the bus is taken as valid from the edge after the first reset edge
  bit bus_live = 1'b0;

  always @(posedge i_clk) begin
    for (int i = 0; i < NUM_MEMS; i++) begin
      if (bus_live && tb_sel[i] === 1'b1) begin
        if (tb_addr >= ADDR_W'(MEM_WORDS[i]) && MEM_WORDS[i] < 2 ** ADDR_W) begin
          error($sformatf("instance %0d selected at address %0d, size %0d", i, tb_addr, MEM_WORDS[i]
                ));
        end else if (tb_we) begin
          mems[i].write(int'(tb_addr), tb_wdata);
        end else begin
          tb_rdata[i] <= mems[i].read(int'(tb_addr));
        end
      end
    end
    if (!rst_n) bus_live = 1'b1;
  end

  // expected operations and fails, from the march applied to copies of the images
  bus_op_t exp_ops[NUM_MEMS][$];
  fail_t exp_fails[NUM_MEMS][$];
  int unsigned exp_fail_total;

  task automatic build_expected(logic [NUM_MEMS-1:0] members, int unsigned length,
                                program_t march_program, bit solid, bit checkerboard);
    sram_image image[NUM_MEMS];
    int unsigned top = 0;
    int unsigned elements = (length > MARCH_MAX_ELEMS) ? MARCH_MAX_ELEMS : length;
    bit backgrounds[$];

    for (int i = 0; i < NUM_MEMS; i++) begin
      image[i] = mems[i].copy();
      exp_ops[i].delete();
      exp_fails[i].delete();
      if (members[i] && MEM_WORDS[i] > top) top = MEM_WORDS[i];
    end
    exp_fail_total = 0;

    if (solid || !checkerboard) backgrounds.push_back(1'b0);
    if (checkerboard) backgrounds.push_back(1'b1);

    foreach (backgrounds[b]) begin
      for (int e = 0; e < elements; e++) begin
        for (int step = 0; step < top; step++) begin
          int unsigned addr = march_program[e].down ? top - 1 - step : step;
          for (int j = 0; j <= march_program[e].last_op; j++) begin
            march_op_t op = march_program[e].ops[j];
            logic [31:0] word = background_word(
                backgrounds[b], addr, MEM_COL_BITS
            ) ^ {32{op.invert}};
            for (int i = 0; i < NUM_MEMS; i++) begin
              if (members[i] && addr < MEM_WORDS[i]) begin
                bus_op_t expected;
                expected.we   = op.write;
                expected.addr = addr;
                expected.data = op.write ? word : 32'h0;
                exp_ops[i].push_back(expected);
                if (op.write) begin
                  image[i].write(addr, word);
                end else if (image[i].read(addr) !== word) begin
                  fail_t entry;
                  entry.row   = addr >> MEM_COL_BITS;
                  entry.order = exp_fail_total++;
                  exp_fails[i].push_back(entry);
                end
              end
            end
          end
        end
      end
    end
  endtask

  // bus and result monitor
  logic [NUM_MEMS-1:0] pass_group = '0;
  logic [NUM_MEMS-1:0] dropped = '0;
  bit monitor_on = 1'b0;
  bit stopped = 1'b0;
  bit pass_over = 1'b0;
  bit reset_seen = 1'b0;
  int last_order = -1;
  int unsigned done_count = 0;
  int unsigned fail_count = 0;
  int unsigned cycle = 0;

  always @(posedge i_clk) begin
    cycle++;

    // idle from the first edge of reset
    if (reset_seen && (tb_sel !== '0 || busy !== 1'b0 || done !== 1'b0 || fail !== 1'b0)) begin
      error($sformatf(
            "outputs not idle in reset: sel %b busy %b done %b fail %b", tb_sel, busy, done, fail));
    end
    reset_seen = !rst_n;

    if (rst_n && !reset_seen) begin
      if ($isunknown({busy, done, fail, tb_sel})) error("unknown control output");
      if (!busy && tb_sel != '0) error("select while idle");

      for (int i = 0; i < NUM_MEMS; i++) begin
        if (tb_sel[i]) begin
          bus_op_t expected;
          if (!monitor_on || !pass_group[i] || dropped[i] || stopped) begin
            error($sformatf(
                  "instance %0d selected outside its pass (dropped %b stopped %b)",
                  i,
                  dropped[i],
                  stopped
                  ));
          end else if (exp_ops[i].size() == 0) begin
            error($sformatf("instance %0d: operation beyond the march", i));
          end else begin
            expected = exp_ops[i].pop_front();
            if (tb_we !== expected.we || int'(tb_addr) != expected.addr ||
                (expected.we && tb_wdata !== expected.data)) begin
              error($sformatf(
                    "instance %0d: bus %s addr %0d data %h, expected %s addr %0d data %h",
                    i,
                    tb_we ? "write" : "read",
                    tb_addr,
                    tb_wdata,
                    expected.we ? "write" : "read",
                    expected.addr,
                    expected.data
                    ));
            end
          end
        end
      end

      if (fail) begin
        fail_count++;
        if (stopped) error("fail after a stop");
        if (pass_over) error("fail after done");
        if (fail_mem >= NUM_MEMS) begin
          error($sformatf("fail of instance %0d", fail_mem));
        end else if (exp_fails[fail_mem].size() == 0) begin
          error($sformatf("unexpected fail: instance %0d row %0d", fail_mem, fail_row));
        end else begin
          fail_t expected;
          expected = exp_fails[fail_mem].pop_front();
          if (int'(fail_row) != expected.row) begin
            error($sformatf(
                  "fail of instance %0d at row %0d, expected row %0d",
                  fail_mem,
                  fail_row,
                  expected.row
                  ));
          end
          if (int'(expected.order) <= last_order) error("fail reported out of order");
          last_order = expected.order;
        end
      end

      if (done) begin
        if (stopped) error("done after a stop");
        if (pass_over) error("second done");
        done_count++;
        pass_over = 1'b1;
      end

      // stop and drop take effect from the next cycle
      if (stop) stopped = 1'b1;
      dropped = dropped | drop;
    end
  end

  // allocator stand-in: drop an instance some cycles after its second failing row
  bit allocate_on = 1'b0;
  bit has_row[NUM_MEMS];
  int unsigned first_row[NUM_MEMS];
  int drop_wait[NUM_MEMS];
  logic [NUM_MEMS-1:0] drop_forced = '0;
  logic [NUM_MEMS-1:0] drop_auto = '0;

  always @(posedge i_clk) begin
    if (!allocate_on) begin
      drop_auto = '0;
      for (int i = 0; i < NUM_MEMS; i++) begin
        has_row[i]   = 1'b0;
        drop_wait[i] = 0;
      end
    end else begin
      for (int i = 0; i < NUM_MEMS; i++) begin
        if (drop_wait[i] > 0) begin
          drop_wait[i]--;
          if (drop_wait[i] == 0) drop_auto[i] = 1'b1;
        end
      end
      if (rst_n && fail && fail_mem < NUM_MEMS) begin
        if (!has_row[fail_mem]) begin
          has_row[fail_mem]   = 1'b1;
          first_row[fail_mem] = fail_row;
        end else if (first_row[fail_mem] != fail_row && drop_wait[fail_mem] == 0 &&
                     !drop_auto[fail_mem]) begin
          drop_wait[fail_mem] = $urandom_range(2);
          if (drop_wait[fail_mem] == 0) drop_auto[fail_mem] = 1'b1;
        end
      end
    end
    drop <= drop_forced | drop_auto;
  end

  // pass control
  // with hold the task returns in the last reset cycle, so that start_pass with
  // at_reset_end can end the reset
  task automatic reset_unit(int unsigned cycles, bit hold = 1'b0);
    @(posedge i_clk);
    rst_n <= 1'b0;
    start <= 1'b0;
    stop  <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    if (!hold) rst_n <= 1'b1;
  endtask

  task automatic clear_drops();
    allocate_on = 1'b0;
    drop_forced = '0;
    repeat (3) @(posedge i_clk);
  endtask

  // Sets up the pass and raises start at the next edge. With at_reset_end the
  // start goes with the end of reset, so it lands in the first cycle after it.
  task automatic start_pass(logic [NUM_MEMS-1:0] members, int unsigned length,
                            program_t march_program, bit solid, bit checkerboard,
                            bit at_reset_end = 1'b0);
    build_expected(members, length, march_program, solid, checkerboard);
    if (!at_reset_end) @(posedge i_clk);
    group <= members;
    march_len <= 4'(length);
    march <= march_program;
    bg_solid <= solid;
    bg_checker <= checkerboard;
    start <= 1'b1;
    if (at_reset_end) rst_n <= 1'b1;
    pass_group = members;
    dropped = drop;
    stopped = 1'b0;
    pass_over = 1'b0;
    last_order = -1;
    done_count = 0;
    fail_count = 0;
    monitor_on = 1'b1;
    @(posedge i_clk);
    start <= 1'b0;
  endtask

  // Waits for done and returns the cycles from the edge that took the start
  // to the edge that saw done.
  task automatic wait_done(output int unsigned cycles);
    cycles = 0;
    while (done !== 1'b1 && cycles < PASS_LIMIT) begin
      @(posedge i_clk);
      cycles++;
    end
    if (done !== 1'b1) error("no done");
    repeat (2) @(posedge i_clk);
    if (busy) error("busy after done");
  endtask

  task automatic check_complete();
    for (int i = 0; i < NUM_MEMS; i++) begin
      if (pass_group[i] && !dropped[i]) begin
        if (exp_ops[i].size() != 0) begin
          error($sformatf("instance %0d: %0d operations missing", i, exp_ops[i].size()));
        end
        if (exp_fails[i].size() != 0) begin
          error($sformatf(
                "instance %0d: %0d fails missing, next row %0d",
                i,
                exp_fails[i].size(),
                exp_fails[i][0].row
                ));
        end
      end
    end
    if (done_count != 1) error($sformatf("%0d done pulses", done_count));
  endtask

  task automatic run_pass(logic [NUM_MEMS-1:0] members, int unsigned length,
                          program_t march_program, bit solid, bit checkerboard,
                          output int unsigned cycles);
    start_pass(members, length, march_program, solid, checkerboard);
    wait_done(cycles);
    check_complete();
    monitor_on = 1'b0;
  endtask

  // stimulus helpers
  function automatic program_t random_program();
    program_t march_program;
    for (int e = 0; e < MARCH_MAX_ELEMS; e++) begin
      march_program[e].down = 1'($urandom_range(1));
      march_program[e].last_op = 2'($urandom_range(3));
      for (int j = 0; j < MARCH_MAX_OPS; j++) begin
        march_program[e].ops[j] = march_op_t'(2'($urandom_range(3)));
      end
    end
    return march_program;
  endfunction

  function automatic void clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) mems[i].faults.delete();
  endfunction

  function automatic void random_fault(int unsigned mem);
    fault_kind_e kind = fault_kind_e'($urandom_range(2));
    int unsigned addr = $urandom_range(MEM_WORDS[mem] - 1);
    int unsigned aggressor = $urandom_range(MEM_WORDS[mem] - 1);
    if (aggressor == addr) aggressor = (addr + 1) % MEM_WORDS[mem];
    mems[mem].add_fault(kind, addr, $urandom_range(31), 1'($urandom_range(1)), aggressor,
                        $urandom_range(31));
  endfunction

  function automatic logic [NUM_MEMS-1:0] random_group();
    logic [NUM_MEMS-1:0] members;
    do members = NUM_MEMS'($urandom()); while (members == '0);
    return members;
  endfunction

  function automatic void expect_fails(string what);
    if (exp_fail_total == 0) error($sformatf("%s: the faults give no fail", what));
  endfunction

  // tests
  task automatic test_march_c(logic [NUM_MEMS-1:0] members, int unsigned k);
    int unsigned cycles;
    int unsigned bound = MEM_WORDS[0] * (1 + 4 * ((k > 2) ? k : 2) + k) + 16;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) begin
      if (members[i]) begin
        mems[i].add_fault(FAULT_STUCK, 17 + 64 * i, i, 1'b1);
        mems[i].add_fault(FAULT_TRANSITION, 1000 + i, 31 - i, 1'b0);
        mems[i].add_fault(FAULT_COUPLING, 300 + i, 3, 1'b0, 301 + i, 3);
        mems[i].add_fault(FAULT_COUPLING, 700, 9, 1'b1, 696, 0);
      end
    end
    reset_unit(3);
    start_pass(members, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b0);
    expect_fails("march c-");
    wait_done(cycles);
    check_complete();
    $display("%s: march c- over %0d instances: %0d cycles (bound %0d), %0d fails", NAME, k, cycles,
             bound, fail_count);
    if (cycles > bound) error($sformatf("%0d cycles, bound %0d", cycles, bound));
  endtask

  // march c- over every instance with faults in the first and the last word
  task automatic test_full_size();
    int unsigned cycles;
    logic [NUM_MEMS-1:0] all = '1;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) begin
      mems[i].add_fault(FAULT_STUCK, 0, i, 1'b1);
      mems[i].add_fault(FAULT_STUCK, MEM_WORDS[i] - 1, 31 - i, 1'b1);
    end
    reset_unit(2);
    start_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b0);
    expect_fails("first and last word");
    wait_done(cycles);
    check_complete();
    $display("%s: march c- over %0d instances of %0d words: %0d cycles, %0d fails", NAME, NUM_MEMS,
             MEM_WORDS[0], cycles, fail_count);
    monitor_on = 1'b0;
  endtask

  task automatic test_backgrounds();
    int unsigned cycles;
    logic [NUM_MEMS-1:0] all = '1;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) begin
      repeat (3) random_fault(i);
      mems[i].add_fault(FAULT_COUPLING, 8 * i + 4, 7, 1'b1, 8 * i, 7);
    end
    reset_unit(2);
    for (int mode = 0; mode < 4; mode++) begin
      bit solid = mode[0];
      bit checkerboard = mode[1];
      run_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, solid, checkerboard, cycles);
      $display("%s: solid %0d checkerboard %0d: %0d cycles, %0d fails", NAME, solid, checkerboard,
               cycles, fail_count);
    end
  endtask

  task automatic test_programs();
    int unsigned cycles;
    program_t march_program;
    logic [NUM_MEMS-1:0] all = '1;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) random_fault(i);
    mems[0].add_fault(FAULT_STUCK, MEM_WORDS[0] - 1, 0, 1'b1);
    reset_unit(2);

    // empty program, then one above eight elements
    run_pass(all, 0, MARCH_C_MINUS, 1'b1, 1'b1, cycles);
    if (fail_count != 0 || cycles > 4) error($sformatf("empty program took %0d cycles", cycles));
    march_program = random_program();
    run_pass(all, 13, march_program, 1'b1, 1'b0, cycles);

    // four reads in a row, then four writes, both orders
    march_program = '0;
    march_program[0] = '{down: 1'b1, last_op: 2'd3, ops: '{OP_W1, OP_W0, OP_W1, OP_W0}};
    march_program[1] = '{down: 1'b0, last_op: 2'd3, ops: '{OP_R1, OP_R1, OP_R1, OP_R1}};
    march_program[2] = '{down: 1'b1, last_op: 2'd3, ops: '{OP_R0, OP_W0, OP_R1, OP_W1}};
    march_program[3] = '{down: 1'b0, last_op: 2'd2, ops: '{OP_NONE, OP_W0, OP_R0, OP_R0}};
    march_program[4] = '{down: 1'b1, last_op: 2'd0, ops: '{OP_NONE, OP_NONE, OP_NONE, OP_R0}};
    run_pass(all, 5, march_program, 1'b1, 1'b1, cycles);
    expect_fails("custom program");

    // a read of the power-up contents fails almost every word
    march_program = '0;
    march_program[0] = '{down: 1'b0, last_op: 2'd0, ops: '{OP_NONE, OP_NONE, OP_NONE, OP_R0}};
    for (int i = 0; i < NUM_MEMS; i++) begin
      for (int a = 0; a < MEM_WORDS[i]; a++) mems[i].data[a] = $urandom();
    end
    run_pass(all, 1, march_program, 1'b0, 1'b1, cycles);
    expect_fails("power-up read");

    // random programs over random groups
    for (int n = 0; n < 6; n++) begin
      march_program = random_program();
      run_pass(random_group(), $urandom_range(1, 9), march_program, 1'($urandom_range(1)),
               1'($urandom_range(1)), cycles);
    end
  endtask

  task automatic test_drop(logic [NUM_MEMS-1:0] largest);
    int unsigned cycles;
    logic [NUM_MEMS-1:0] all = '1;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) begin
      mems[i].add_fault(FAULT_STUCK, 5, 0, 1'b1);
      mems[i].add_fault(FAULT_STUCK, MEM_WORDS[i] - 9, 1, 1'b0);
      mems[i].add_fault(FAULT_TRANSITION, MEM_WORDS[i] / 2, 2, 1'b1);
    end
    reset_unit(2);

    // the allocator drops on the second failing row
    clear_drops();
    allocate_on = 1'b1;
    run_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b1, cycles);
    if (dropped != all) error($sformatf("dropped %b, expected every instance", dropped));
    $display("%s: allocator drops: %0d cycles, %0d fails", NAME, cycles, fail_count);

    // the largest instances leave in mid-element, so the range shrinks
    clear_drops();
    start_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b0);
    repeat (MEM_WORDS[0] * 3 + 7) @(posedge i_clk);
    drop_forced = largest;
    wait_done(cycles);
    check_complete();
    $display("%s: largest dropped: %0d cycles", NAME, cycles);

    // every instance leaves
    clear_drops();
    start_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b0);
    repeat (MEM_WORDS[0] + 3) @(posedge i_clk);
    drop_forced = all;
    wait_done(cycles);
    check_complete();
    clear_drops();
  endtask

  task automatic test_stop();
    int unsigned cycles;
    logic [NUM_MEMS-1:0] all = '1;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) repeat (2) random_fault(i);
    reset_unit(2);
    for (int n = 0; n < 4; n++) begin
      int unsigned at = (n == 0) ? 1 : $urandom_range(2 * MEM_WORDS[0] * 10, 2);
      start_pass(random_group(), MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b1);
      repeat (at) @(posedge i_clk);
      stop <= 1'b1;
      @(posedge i_clk);
      stop <= 1'b0;
      repeat (20) @(posedge i_clk);
      if (busy || done_count != 0) error("busy or done after a stop");
      monitor_on = 1'b0;
      $display("%s: stopped %0d cycles after the start, %0d fails before it", NAME, at, fail_count);
    end

    // a stop while idle does nothing, and the next pass is whole
    @(posedge i_clk);
    stop <= 1'b1;
    @(posedge i_clk);
    stop <= 1'b0;
    run_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b0, 1'b1, cycles);
  endtask

  task automatic test_reset();
    int unsigned cycles;
    logic [NUM_MEMS-1:0] all = '1;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) repeat (2) random_fault(i);

    // start in the first cycle after the power-up reset
    @(posedge i_clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge i_clk);
    start_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b0, 1'b1);
    wait_done(cycles);
    check_complete();
    monitor_on = 1'b0;

    // reset in mid-pass, then start with the end of reset
    for (int n = 0; n < 3; n++) begin
      start_pass(random_group(), MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b1);
      repeat ($urandom_range(MEM_WORDS[0] * 12, 1)) @(posedge i_clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(4, 1)) @(posedge i_clk);
      start_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b0, 1'b1);
      wait_done(cycles);
      check_complete();
      monitor_on = 1'b0;
    end
  endtask

  // resets of 1, 2 and 3 cycles in mid-element and right after a fail report,
  // each followed by a whole pass started in the first cycle after it
  task automatic test_reset_short();
    int unsigned cycles;
    logic [NUM_MEMS-1:0] all = '1;
    clear_faults();
    for (int i = 0; i < NUM_MEMS; i++) repeat (2) random_fault(i);
    reset_unit(2);
    for (int length = 1; length <= 3; length++) begin
      for (int point = 0; point < 2; point++) begin
        start_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'(point));
        if (point == 0) begin
          repeat (MEM_WORDS[0] * 3 + 5 * length) @(posedge i_clk);
        end else begin
          while (fail !== 1'b1) @(posedge i_clk);
        end
        if (!busy) error("pass not running at the reset");
        reset_unit(length, 1'b1);
        start_pass(all, MARCH_C_MINUS_LEN, MARCH_C_MINUS, 1'b1, 1'b0, 1'b1);
        wait_done(cycles);
        check_complete();
        monitor_on = 1'b0;
        $display("%s: %0d-cycle reset %s, then a whole pass of %0d cycles", NAME, length,
                 point == 0 ? "in mid-element" : "after a fail", cycles);
      end
    end
  endtask

  task automatic test_random(int unsigned passes);
    int unsigned cycles;
    reset_unit(2);
    for (int n = 0; n < passes; n++) begin
      program_t march_program = ($urandom_range(3) == 0) ? MARCH_C_MINUS : random_program();
      int unsigned length = ($urandom_range(3) == 0) ? MARCH_C_MINUS_LEN : $urandom_range(0, 10);
      logic [NUM_MEMS-1:0] members = random_group();
      bit solid = 1'($urandom_range(1));
      bit checkerboard = 1'($urandom_range(1));
      clear_faults();
      for (int i = 0; i < NUM_MEMS; i++) repeat ($urandom_range(3)) random_fault(i);
      clear_drops();
      allocate_on = ($urandom_range(1) == 1);
      if ($urandom_range(4) == 0) begin
        start_pass(members, length, march_program, solid, checkerboard);
        repeat ($urandom_range(MEM_WORDS[0] * 4, 1)) @(posedge i_clk);
        stop <= 1'b1;
        @(posedge i_clk);
        stop <= 1'b0;
        repeat (4) @(posedge i_clk);
        if (busy) error("busy after a stop");
        monitor_on = 1'b0;
      end else begin
        run_pass(members, length, march_program, solid, checkerboard, cycles);
      end
    end
    clear_drops();
  endtask

endmodule
