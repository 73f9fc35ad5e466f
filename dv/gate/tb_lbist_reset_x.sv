`timescale 1ns / 1ps

// the companion netlist alone from unknown state through one reset, with every input idle
module tb_lbist_reset_x;

  localparam real PERIOD_NS = 2.0833;
  localparam int unsigned NUM_CHAINS = 32;
  localparam int unsigned CHECK_CYCLES = 2_000;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'bx;
  logic                         ctl_tdo;
  logic                         dat_tdo;
  logic                         dat_busy;
  logic                         test_mode;
  logic                         scan_en;
  logic                         clk_en;
  logic        [NUM_CHAINS-1:0] chain_si;
  logic        [NUM_CHAINS-1:0] chain_so = '0;

  int unsigned                  reset_cycles;
  int unsigned                  errors = 0;

  always #(PERIOD_NS / 2.0) clk = !clk;

  sbr_lbist_netlist dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_pwr_good   (1'b1),
      .i_wake_req   (1'b0),
      .i_ctl_sel    (1'b0),
      .i_dat_sel    (1'b0),
      .i_seg_capture(1'b0),
      .i_seg_shift  (1'b0),
      .i_seg_update (1'b0),
      .i_seg_tdi    (1'b0),
      .o_ctl_tdo    (ctl_tdo),
      .o_dat_tdo    (dat_tdo),
      .o_dat_busy   (dat_busy),
      .o_test_mode  (test_mode),
      .o_scan_en    (scan_en),
      .o_clk_en     (clk_en),
      .o_chain_si   (chain_si),
      .i_chain_so   (chain_so)
  );

  function automatic void report(string when, string what);
    errors++;
    if (errors <= 10) begin
      $display(
          "%s: %s: test_mode %b scan_en %b clk_en %b chain_si %h ctl_tdo %b dat_tdo %b dat_busy %b",
          when, what, test_mode, scan_en, clk_en, chain_si, ctl_tdo, dat_tdo, dat_busy);
    end
  endfunction

  // every output known; in reset and in IDLE the domain outputs low and the data segment busy
  function automatic void check_outputs(string when, bit in_reset);
    if ($isunknown({test_mode, scan_en, clk_en, chain_si, ctl_tdo, dat_tdo, dat_busy})) begin
      report(when, "unknown output");
    end else if (test_mode || scan_en || clk_en || chain_si != '0 || !dat_busy) begin
      report(when, "domain output high or data segment not busy");
    end else if (in_reset && (ctl_tdo || dat_tdo)) begin
      report(when, "segment output high in reset");
    end
  endfunction

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;

    // reset low from the first edge on, changed between edges
    @(negedge clk);
    rst_n = 1'b0;
    for (int cycle = 0; cycle < reset_cycles; cycle++) begin
      @(posedge clk);
      #(PERIOD_NS / 4.0);
      check_outputs($sformatf("reset cycle %0d", cycle), 1'b1);
    end
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(PERIOD_NS / 4.0);
      check_outputs($sformatf("cycle %0d after reset", cycle), 1'b0);
    end

    if (errors == 0) begin
      $display("PASS lbist_reset_x: every output known for %0d cycles after a reset of %0d cycles",
               CHECK_CYCLES, reset_cycles);
    end else begin
      $display("FAIL lbist_reset_x: %0d cycles with an unknown or wrong output", errors);
      $error("companion output unknown or wrong after reset");
    end
    $finish;
  end

endmodule
