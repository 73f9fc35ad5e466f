`timescale 1ns / 1ps

// the synthesized companion netlist in place of one sbr_lbist of the chain testbench
module sbr_lbist_gl #(
    parameter int unsigned NUM_CHAINS = 32
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_pwr_good,
    input  logic                  i_wake_req,
    input  logic                  i_ctl_sel,
    input  logic                  i_dat_sel,
    input  logic                  i_seg_capture,
    input  logic                  i_seg_shift,
    input  logic                  i_seg_update,
    input  logic                  i_seg_tdi,
    output logic                  o_ctl_tdo,
    output logic                  o_dat_tdo,
    output logic                  o_dat_busy,
    output logic                  o_test_mode,
    output logic                  o_scan_en,
    output logic                  o_clk_en,
    output logic [NUM_CHAINS-1:0] o_chain_si,
    input  logic [NUM_CHAINS-1:0] i_chain_so
);

  // The netlist has no delays. Its outputs reach the hub and the domain model
  // 50 ps after the clock edge, so that a flip-flop there that samples them on
  // the same edge takes the old value, as it does behind the RTL.
  localparam time OUT_DELAY = 50ps;

  // size of the synthesis run (make synth-lbist)
  localparam int unsigned NETLIST_CHAINS = 32;

  if (NUM_CHAINS != NETLIST_CHAINS) begin : g_wrong_size
    $error(
        "the companion netlist has %0d chains, the instance asks for %0d",
        NETLIST_CHAINS,
        NUM_CHAINS
    );
  end

  logic                  ctl_tdo;
  logic                  dat_tdo;
  logic                  dat_busy;
  logic                  test_mode;
  logic                  scan_en;
  logic                  clk_en;
  logic [NUM_CHAINS-1:0] chain_si;

  sbr_lbist_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pwr_good   (i_pwr_good),
      .i_wake_req   (i_wake_req),
      .i_ctl_sel    (i_ctl_sel),
      .i_dat_sel    (i_dat_sel),
      .i_seg_capture(i_seg_capture),
      .i_seg_shift  (i_seg_shift),
      .i_seg_update (i_seg_update),
      .i_seg_tdi    (i_seg_tdi),
      .o_ctl_tdo    (ctl_tdo),
      .o_dat_tdo    (dat_tdo),
      .o_dat_busy   (dat_busy),
      .o_test_mode  (test_mode),
      .o_scan_en    (scan_en),
      .o_clk_en     (clk_en),
      .o_chain_si   (chain_si),
      .i_chain_so   (i_chain_so)
  );

  assign #OUT_DELAY o_ctl_tdo   = ctl_tdo;
  assign #OUT_DELAY o_dat_tdo   = dat_tdo;
  assign #OUT_DELAY o_dat_busy  = dat_busy;
  assign #OUT_DELAY o_test_mode = test_mode;
  assign #OUT_DELAY o_scan_en   = scan_en;
  assign #OUT_DELAY o_clk_en    = clk_en;
  assign #OUT_DELAY o_chain_si  = chain_si;

endmodule
