`timescale 1ns / 1ps

// the netlist alone from unknown state through one reset, with every input idle
module tb_reset_x;

  localparam real PERIOD_NS = 2.0833;
  localparam int unsigned NUM_MEMS = 8;
  localparam int unsigned ADDR_W = 11;
  localparam int unsigned NUM_SEGS = 32;
  localparam int unsigned CHECK_CYCLES = 2_000;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'bx;
  logic                          up_tx;
  logic                          dn_tx;
  logic                          wake_ack;
  logic        [           31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          mem_ready;
  logic        [     ADDR_W-1:0] tb_addr;
  logic        [           31:0] tb_wdata;
  logic                          tb_we;
  logic        [   NUM_MEMS-1:0] tb_sel;
  logic                          rep_shift;
  logic                          rep_sdi;
  logic                          rep_update;
  logic        [   NUM_SEGS-1:0] seg_sel;
  logic                          seg_capture;
  logic                          seg_shift;
  logic                          seg_update;
  logic                          seg_tdi;
  logic        [NUM_MEMS*32-1:0] tb_rdata = '0;
  logic        [   NUM_SEGS-1:0] seg_tdo = '0;
  logic        [   NUM_SEGS-1:0] seg_busy = '0;

  int unsigned                   reset_cycles;
  int unsigned                   errors = 0;

  always #(PERIOD_NS / 2.0) clk = !clk;

  sbr_top_netlist dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_up_rx      (1'b0),
      .o_up_tx      (up_tx),
      .i_dn_rx      (1'b0),
      .o_dn_tx      (dn_tx),
      .i_pwr_good   (1'b1),
      .i_wake_req   (1'b0),
      .o_wake_ack   (wake_ack),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      (12'h000),
      .i_pwdata     (32'h0000_0000),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .o_mem_ready  (mem_ready),
      .o_tb_addr    (tb_addr),
      .o_tb_wdata   (tb_wdata),
      .o_tb_we      (tb_we),
      .o_tb_sel     (tb_sel),
      .i_tb_rdata   (tb_rdata),
      .o_rep_shift  (rep_shift),
      .o_rep_sdi    (rep_sdi),
      .o_rep_update (rep_update),
      .i_rep_sdo    (1'b0),
      .o_seg_sel    (seg_sel),
      .o_seg_capture(seg_capture),
      .o_seg_shift  (seg_shift),
      .o_seg_update (seg_update),
      .o_seg_tdi    (seg_tdi),
      .i_seg_tdo    (seg_tdo),
      .i_seg_busy   (seg_busy)
  );

  function automatic void check_known(string when);
    if ($isunknown(
            {
              up_tx,
              dn_tx,
              tb_sel,
              tb_we,
              rep_shift,
              rep_update,
              seg_sel,
              seg_capture,
              seg_shift,
              seg_update,
              mem_ready,
              wake_ack,
              irq,
              pready,
              pslverr
            }
        )) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "%s: unknown control output: up_tx %b dn_tx %b tb_sel %b tb_we %b rep_shift %b rep_update %b",
            when, up_tx, dn_tx, tb_sel, tb_we, rep_shift, rep_update);
        $display(
            "%s:   seg_sel %b capture %b shift %b update %b mem_ready %b wake_ack %b irq %b pready %b pslverr %b",
            when, seg_sel, seg_capture, seg_shift, seg_update, mem_ready, wake_ack, irq, pready,
            pslverr);
      end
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
      check_known($sformatf("reset cycle %0d", cycle));
    end
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(PERIOD_NS / 4.0);
      check_known($sformatf("cycle %0d after reset", cycle));
    end

    if (errors == 0) begin
      $display(
          "PASS reset_x: every control output known for %0d cycles after a reset of %0d cycles",
          CHECK_CYCLES, reset_cycles);
    end else begin
      $display("FAIL reset_x: %0d cycles with an unknown control output", errors);
      $error("unknown control output after reset");
    end
    $finish;
  end

endmodule
