module tb_regs
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_COL_BITS = 2
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // reset options
  int unsigned shortest_reset = 1;
  int unsigned longest_reset = 3;
  bit reset_at_edge = 0;

  logic pkt_req = 1'b0;
  logic pkt_write = 1'b0;
  reg_addr_t pkt_addr = '0;
  logic [31:0] pkt_wdata = '0;
  logic pkt_done;
  logic [31:0] pkt_rdata;
  rsp_code_e pkt_status;

  logic apb_active = 1'b0;
  logic apb_req;
  logic apb_write = 1'b0;
  reg_addr_t apb_addr = '0;
  logic [31:0] apb_wdata = '0;
  logic apb_done;
  logic [31:0] apb_rdata;
  logic apb_error;

  // as the apb slave does, the request drops while its answer is out
  assign apb_req = apb_active && !apb_done;

  logic [IRQ_W-1:0] irq_events = '0;
  logic seq_running = 1'b0;
  logic [15:0] seq_status = '0;
  logic [NUM_MEMS-1:0][2:0] live_state = '0;
  logic [NUM_MEMS-1:0] live_timeout = '0;
  logic [NUM_MEMS-1:0][15:0] live_row = '0;
  logic record_load = 1'b0;

  logic up_stop_req;
  logic dn_stop_req;
  logic counters_clear;
  logic boot_reload;
  logic start_run;
  logic bg_solid;
  logic bg_checker;
  logic [BOOT_WDOG_W-1:0] wdog_exp;
  logic [3:0] march_len;
  march_elem_t [MARCH_MAX_ELEMS-1:0] march;
  logic [NUM_MEMS-1:0][2:0] record_state;
  logic [NUM_MEMS-1:0][15:0] record_row;
  logic irq;

  sbr_regs #(
      .HUB_ID      (4'd3),
      .NUM_MEMS    (NUM_MEMS),
      .NUM_SEGS    (32),
      .ADDR_W      (ADDR_W),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_pkt_req         (pkt_req),
      .i_pkt_write       (pkt_write),
      .i_pkt_addr        (pkt_addr),
      .i_pkt_wdata       (pkt_wdata),
      .o_pkt_done        (pkt_done),
      .o_pkt_rdata       (pkt_rdata),
      .o_pkt_status      (pkt_status),
      .i_apb_req         (apb_req),
      .i_apb_write       (apb_write),
      .i_apb_addr        (apb_addr),
      .i_apb_wdata       (apb_wdata),
      .o_apb_done        (apb_done),
      .o_apb_rdata       (apb_rdata),
      .o_apb_error       (apb_error),
      .i_up_state        ('0),
      .i_dn_state        ('0),
      .i_up_counters     ('0),
      .i_dn_counters     ('0),
      .i_link_event      (1'b0),
      .i_seq_expected    ('0),
      .i_seq_replay_valid(1'b0),
      .i_irq_events      (irq_events),
      .i_seq_running     (seq_running),
      .i_seq_status      (seq_status),
      .i_live_state      (live_state),
      .i_live_timeout    (live_timeout),
      .i_live_row        (live_row),
      .o_up_stop_req     (up_stop_req),
      .o_dn_stop_req     (dn_stop_req),
      .o_counters_clear  (counters_clear),
      .o_boot_reload     (boot_reload),
      .o_start_run       (start_run),
      .o_bg_solid        (bg_solid),
      .o_bg_checker      (bg_checker),
      .o_wdog_exp        (wdog_exp),
      .o_march_len       (march_len),
      .o_march           (march),
      .o_record_state    (record_state),
      .o_record_row      (record_row),
      .i_record_load     (record_load),
      .i_record_state    (live_state),
      .i_record_row      (live_row),
      .o_irq             (irq)
  );

  string test_name;
  int unsigned checks = 0;

  function automatic void fail(string message);
    $display("FAIL %s at cycle %0d: %s", test_name, cycle, message);
    $finish;
  endfunction

  // byte offsets of the register map
  localparam logic [11:0] BOOT_CTRL = 12'h040;
  localparam logic [11:0] SEQ_STATUS = 12'h044;
  localparam logic [11:0] MARCH_LEN = 12'h048;
  localparam logic [11:0] IRQ_STATUS = 12'h030;
  localparam logic [11:0] IRQ_ENABLE = 12'h034;

  function automatic logic [11:0] march_elem(int e);
    return 12'h060 + 12'(4 * e);
  endfunction

  function automatic logic [11:0] live(int i);
    return 12'h080 + 12'(4 * i);
  endfunction

  function automatic logic [11:0] record(int i);
    return 12'h0C0 + 12'(4 * i);
  endfunction

  // march c- as listed in the register map
  localparam logic [10:0] MARCH_C[8] = '{
      11'h001,
      11'h10C,
      11'h106,
      11'h50C,
      11'h506,
      11'h000,
      11'h000,
      11'h000
  };

  // accesses, started after a negative edge
  task automatic packet(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                        output rsp_code_e status, output logic [31:0] rdata);
    pkt_req   = 1'b1;
    pkt_write = write;
    pkt_addr  = reg_addr_t'(offset >> 2);
    pkt_wdata = wdata;
    @(negedge clk);
    pkt_req = 1'b0;
    if (!pkt_done) fail("packet access not answered in the next cycle");
    status = pkt_status;
    rdata  = pkt_rdata;
  endtask

  task automatic apb(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                     output bit error, output logic [31:0] rdata, output int waits);
    apb_active = 1'b1;
    apb_write  = write;
    apb_addr   = reg_addr_t'(offset >> 2);
    apb_wdata  = wdata;
    waits      = 0;
    do begin
      @(negedge clk);
      waits++;
      if (waits > 4) fail("apb access not answered");
    end while (!apb_done);
    apb_active = 1'b0;
    error = apb_error;
    rdata = apb_rdata;
  endtask

  task automatic expect_read(logic [11:0] offset, logic [31:0] expected, string what);
    rsp_code_e status;
    logic [31:0] rdata;
    packet(1'b0, offset, '0, status, rdata);
    checks++;
    if (status != RSP_OK || rdata !== expected) begin
      fail($sformatf("%s: read %h status %0d, expected %h", what, rdata, status, expected));
    end
  endtask

  task automatic expect_write(logic [11:0] offset, logic [31:0] wdata, rsp_code_e expected,
                              string what);
    rsp_code_e status;
    logic [31:0] rdata;
    packet(1'b1, offset, wdata, status, rdata);
    checks++;
    if (status != expected) begin
      fail($sformatf("%s: write answered %0d, expected %0d", what, status, expected));
    end
  endtask

  // tests
  task automatic test_reset_values();
    expect_read(BOOT_CTRL, 32'h0000_1410, "BOOT_CTRL after reset");
    expect_read(MARCH_LEN, 32'd6, "MARCH_LEN after reset");
    for (int e = 0; e < MARCH_MAX_ELEMS; e++) begin
      expect_read(march_elem(e), 32'(MARCH_C[e]), $sformatf("MARCH_ELEM[%0d] after reset", e));
    end
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      expect_read(record(i), '0, $sformatf("RECORD[%0d] after reset", i));
    end
  endtask

  task automatic test_refusal();
    rsp_code_e status;
    logic [31:0] rdata;

    // refused while the sequencer runs
    seq_running = 1'b1;
    expect_write(BOOT_CTRL, 32'h0000_0531, RSP_REFUSED, "BOOT_CTRL while running");
    expect_write(MARCH_LEN, 32'd3, RSP_REFUSED, "MARCH_LEN while running");
    expect_write(march_elem(2), 32'h7FF, RSP_REFUSED, "MARCH_ELEM while running");
    expect_write(record(1), 32'h0005_0003, RSP_REFUSED, "RECORD while running");
    expect_write(IRQ_ENABLE, 32'h1F, RSP_OK, "IRQ_ENABLE while running");
    seq_running = 1'b0;
    expect_read(BOOT_CTRL, 32'h0000_1410, "BOOT_CTRL after a refused write");
    expect_read(MARCH_LEN, 32'd6, "MARCH_LEN after a refused write");
    expect_read(march_elem(2), 32'(MARCH_C[2]), "MARCH_ELEM after a refused write");
    expect_read(record(1), '0, "RECORD after a refused write");

    // the cycle that writes the record from the live state is not a running cycle
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      live_state[i] = 3'(1 + i % 4);
      live_row[i]   = 16'(17 * i + 5);
    end
    record_load = 1'b1;
    expect_write(BOOT_CTRL, 32'h0000_0A31, RSP_OK, "BOOT_CTRL in the record write cycle");
    record_load = 1'b1;
    expect_write(MARCH_LEN, 32'd4, RSP_OK, "MARCH_LEN in the record write cycle");
    record_load = 1'b1;
    expect_write(march_elem(7), 32'h5A5, RSP_OK, "MARCH_ELEM in the record write cycle");
    record_load = 1'b0;
    expect_read(BOOT_CTRL, 32'h0000_0A31, "BOOT_CTRL written in the record write cycle");
    expect_read(MARCH_LEN, 32'd4, "MARCH_LEN written in the record write cycle");
    expect_read(march_elem(7), 32'h5A5, "MARCH_ELEM written in the record write cycle");

    // a record write meeting the record load must not hide the run's result
    record_load = 1'b1;
    packet(1'b1, record(3), 32'h0123_0001, status, rdata);
    record_load = 1'b0;
    checks++;
    if (status == RSP_OK) fail("RECORD write answered OK in the record write cycle");
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      expect_read(record(i), {live_row[i] & 16'((1 << ROW_W) - 1), 13'd0, live_state[i]}, $sformatf(
                  "RECORD[%0d] after the record write", i));
    end
  endtask

  task automatic test_fields();
    // row fields keep ROW_W bits
    expect_write(record(0), 32'hFFFF_FFFF, RSP_OK, "RECORD with every bit set");
    expect_read(record(0), {16'((1 << ROW_W) - 1), 13'd0, 3'd7}, "RECORD row field");
    live_state[2]   = 3'd4;
    live_timeout[2] = 1'b1;
    live_row[2]     = 16'h01A5;
    expect_read(live(2), 32'h01A5_0014, "LIVE with its timeout flag");

    // unmapped and read-only
    expect_write(live(0), 32'h1, RSP_BAD_ADDR, "write to LIVE");
    expect_write(SEQ_STATUS, 32'h1, RSP_BAD_ADDR, "write to SEQ_STATUS");
    if (NUM_MEMS < MAX_MEMS) begin
      rsp_code_e status;
      logic [31:0] rdata;
      packet(1'b0, live(NUM_MEMS), '0, status, rdata);
      checks++;
      if (status != RSP_BAD_ADDR || rdata != '0) fail("LIVE past the last instance is mapped");
    end

    // start bit: one pulse, reads as zero
    @(negedge clk);
    expect_write(BOOT_CTRL, 32'h0000_1412, RSP_OK, "start bit");
    if (!start_run) fail("no start pulse after the write");
    @(negedge clk);
    if (start_run) fail("start pulse longer than one cycle");
    expect_read(BOOT_CTRL, 32'h0000_1410, "BOOT_CTRL after the start bit");
  endtask

  task automatic test_collision();
    bit error;
    logic [31:0] rdata;
    int waits;

    // packet and apb in the same cycle: the packet first, the apb one cycle later
    fork
      begin
        rsp_code_e status;
        packet(1'b1, IRQ_ENABLE, 32'h03, status, rdata);
      end
      apb(1'b1, IRQ_ENABLE, 32'h0C, error, rdata, waits);
    join
    checks++;
    if (error || waits != 2) fail($sformatf("apb after a collision: %0d cycles", waits));
    expect_read(IRQ_ENABLE, 32'h0C, "IRQ_ENABLE after the collision");

    // a refused apb write reports PSLVERR and reads return zero with it
    seq_running = 1'b1;
    apb(1'b1, MARCH_LEN, 32'd2, error, rdata, waits);
    checks++;
    if (!error || waits != 1) fail("refused apb write");
    seq_running = 1'b0;
    apb(1'b0, 12'h3FC, '0, error, rdata, waits);
    checks++;
    if (!error || rdata != '0) fail("unmapped apb read");
  endtask

  task automatic test_irq();
    // an event and a clear of the same bit in the same cycle leave it set
    expect_write(IRQ_ENABLE, 32'h0F, RSP_OK, "IRQ_ENABLE");
    irq_events = 5'b00110;
    @(negedge clk);
    irq_events = 5'b00010;
    expect_write(IRQ_STATUS, 32'h1F, RSP_OK, "IRQ_STATUS clear");
    irq_events = '0;
    expect_read(IRQ_STATUS, 32'h02, "IRQ_STATUS after an event met the clear");
    if (!irq) fail("no interrupt with an enabled bit set");
    expect_write(IRQ_STATUS, 32'h02, RSP_OK, "IRQ_STATUS clear");
    @(negedge clk);
    if (irq) fail("interrupt with every bit clear");
  endtask

  // rst_n changes at the next falling edge, or with reset_at_edge by a
  // nonblocking assignment at the rising edge before it, as from a reset
  // synchronizer. The register file samples the same value either way.
  task automatic reset_change(logic value);
    if (reset_at_edge) begin
      @(posedge clk);
      rst_n <= value;
      @(negedge clk);
    end else begin
      @(negedge clk);
      rst_n = value;
    end
  endtask

  // kinds of access at the last reset edge
  typedef enum int {
    AT_RESET_NONE,
    AT_RESET_PACKET,
    AT_RESET_APB,
    AT_RESET_BOTH,
    AT_RESET_APB_HELD
  } reset_access_e;

  // A master reset with the hub drops its request at the last reset edge by
  // its own flop. The held case is an APB master outside the hub, which keeps
  // its access phase from before the first reset edge until it is answered.
  task automatic reset_with_access(int unsigned cycles, reset_access_e kind);
    bit error;
    logic [31:0] rdata;
    int waits;

    reset_change(1'b0);
    for (int count = 1; count <= cycles; count++) begin
      if (count == 1 && kind == AT_RESET_APB_HELD) begin
        apb_active = 1'b1;
        apb_write  = 1'b1;
        apb_addr   = reg_addr_t'(MARCH_LEN >> 2);
        apb_wdata  = 32'd3;
      end
      if (count == cycles && kind != AT_RESET_APB_HELD && kind != AT_RESET_NONE) begin
        if (kind != AT_RESET_APB) begin
          pkt_req   = 1'b1;
          pkt_write = 1'b1;
          pkt_addr  = reg_addr_t'(BOOT_CTRL >> 2);
          pkt_wdata = 32'h0000_0531;
        end
        if (kind != AT_RESET_PACKET) begin
          apb_active = 1'b1;
          apb_write  = 1'b1;
          apb_addr   = reg_addr_t'(MARCH_LEN >> 2);
          apb_wdata  = 32'd2;
        end
      end
      @(posedge clk);
      if (count == cycles) begin
        if (reset_at_edge) rst_n <= 1'b1;
        if (kind != AT_RESET_APB_HELD) begin
          pkt_req    <= 1'b0;
          apb_active <= 1'b0;
        end
      end
      #1;
      if (pkt_done || apb_done || start_run || irq) fail("outputs active in reset");
    end
    if (reset_at_edge) @(negedge clk);
    else reset_change(1'b1);

    if (kind != AT_RESET_APB_HELD) begin
      repeat (2) begin
        checks++;
        if (pkt_done || apb_done) fail("access at the reset edge answered after reset");
        @(negedge clk);
      end
    end else begin
      waits = 0;
      while (!apb_done) begin
        @(negedge clk);
        waits++;
        if (waits > 4) fail("apb access held through the reset not answered");
      end
      apb_active = 1'b0;
      checks++;
      if (apb_error) fail("apb access held through the reset answered with an error");
    end
  endtask

  // resets of 1, 2 and 3 cycles, or of +reset_cycles alone, with registers
  // away from their reset values and an access at the last reset edge
  task automatic test_reset_access();
    for (int unsigned cycles = shortest_reset; cycles <= longest_reset; cycles++) begin
      for (int kind = AT_RESET_NONE; kind <= AT_RESET_APB_HELD; kind++) begin
        expect_write(BOOT_CTRL, 32'h0000_0A31, RSP_OK, "BOOT_CTRL before the reset");
        expect_write(MARCH_LEN, 32'd4, RSP_OK, "MARCH_LEN before the reset");
        reset_with_access(cycles, reset_access_e'(kind));
        expect_read(BOOT_CTRL, 32'h0000_1410, $sformatf(
                    "BOOT_CTRL after a reset of %0d with access %0d", cycles, kind));
        expect_read(MARCH_LEN, (kind == AT_RESET_APB_HELD) ? 32'd3 : 32'd6, $sformatf(
                    "MARCH_LEN after a reset of %0d with access %0d", cycles, kind));
        for (int i = 0; i < int'(NUM_MEMS); i++) begin
          expect_read(record(i), '0, $sformatf("RECORD[%0d] after reset", i));
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_memctl_regs";
    reset_at_edge = $test$plusargs("reset_at_edge");
    if ($value$plusargs("reset_cycles=%d", shortest_reset)) longest_reset = shortest_reset;
    repeat (2) @(posedge clk);
    @(negedge clk);
    reset_change(1'b1);

    unique case (test_name)
      "unit_memctl_regs": begin
        test_reset_values();
        test_refusal();
        test_fields();
        test_collision();
        test_irq();
      end
      "unit_memctl_regs_reset": test_reset_access();
      default: fail("unknown test");
    endcase

    $display("%0d checks in %0d cycles", checks, cycle);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
