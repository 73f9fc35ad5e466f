`timescale 1ns / 1ps

// the synthesized netlist of the default build in place of one sbr_top of the chain testbench
module sbr_top_gl #(
    parameter logic [3:0] HUB_ID = 4'd0,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2048},
    parameter int unsigned MEM_COL_BITS = 2,
    parameter int unsigned NUM_SEGS = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_up_rx,
    output logic                      o_up_tx,
    input  logic                      i_dn_rx,
    output logic                      o_dn_tx,
    input  logic                      i_pwr_good,
    input  logic                      i_wake_req,
    output logic                      o_wake_ack,
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [        11:0]       i_paddr,
    input  logic [        31:0]       i_pwdata,
    output logic [        31:0]       o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    output logic                      o_irq,
    output logic                      o_mem_ready,
    output logic [  ADDR_W-1:0]       o_tb_addr,
    output logic [        31:0]       o_tb_wdata,
    output logic                      o_tb_we,
    output logic [NUM_MEMS-1:0]       o_tb_sel,
    input  logic [NUM_MEMS-1:0][31:0] i_tb_rdata,
    output logic                      o_rep_shift,
    output logic                      o_rep_sdi,
    output logic                      o_rep_update,
    input  logic                      i_rep_sdo,
    output logic [NUM_SEGS-1:0]       o_seg_sel,
    output logic                      o_seg_capture,
    output logic                      o_seg_shift,
    output logic                      o_seg_update,
    output logic                      o_seg_tdi,
    input  logic [NUM_SEGS-1:0]       i_seg_tdo,
    input  logic [NUM_SEGS-1:0]       i_seg_busy
);

  // Outputs reach the testbench 50 ps after the clock edge. The netlist has no
  // delays, so a model that samples an output on the same edge would otherwise
  // race the flip-flop behind it.
  localparam time OUT_DELAY = 50ps;

  // default build only
  if (HUB_ID != 4'd0 || NUM_MEMS != 8 || ADDR_W != 11 || MEM_COL_BITS != 2 || NUM_SEGS != 32)
  begin : g_not_default
    $error("the netlist is the default build (HUB_ID 0, 8 instances, 32 segments)");
  end
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_words
    if (MEM_WORDS[m] != 2048) begin : g_not_default
      $error("the netlist is the default build, 2,048 words per instance");
    end
  end

  logic                up_tx;
  logic                dn_tx;
  logic                wake_ack;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;
  logic                mem_ready;
  logic [  ADDR_W-1:0] tb_addr;
  logic [        31:0] tb_wdata;
  logic                tb_we;
  logic [NUM_MEMS-1:0] tb_sel;
  logic                rep_shift;
  logic                rep_sdi;
  logic                rep_update;
  logic [NUM_SEGS-1:0] seg_sel;
  logic                seg_capture;
  logic                seg_shift;
  logic                seg_update;
  logic                seg_tdi;

  sbr_top_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_up_rx      (i_up_rx),
      .o_up_tx      (up_tx),
      .i_dn_rx      (i_dn_rx),
      .o_dn_tx      (dn_tx),
      .i_pwr_good   (i_pwr_good),
      .i_wake_req   (i_wake_req),
      .o_wake_ack   (wake_ack),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .o_mem_ready  (mem_ready),
      .o_tb_addr    (tb_addr),
      .o_tb_wdata   (tb_wdata),
      .o_tb_we      (tb_we),
      .o_tb_sel     (tb_sel),
      .i_tb_rdata   (i_tb_rdata),
      .o_rep_shift  (rep_shift),
      .o_rep_sdi    (rep_sdi),
      .o_rep_update (rep_update),
      .i_rep_sdo    (i_rep_sdo),
      .o_seg_sel    (seg_sel),
      .o_seg_capture(seg_capture),
      .o_seg_shift  (seg_shift),
      .o_seg_update (seg_update),
      .o_seg_tdi    (seg_tdi),
      .i_seg_tdo    (i_seg_tdo),
      .i_seg_busy   (i_seg_busy)
  );

  assign #OUT_DELAY o_up_tx       = up_tx;
  assign #OUT_DELAY o_dn_tx       = dn_tx;
  assign #OUT_DELAY o_wake_ack    = wake_ack;
  assign #OUT_DELAY o_prdata      = prdata;
  assign #OUT_DELAY o_pready      = pready;
  assign #OUT_DELAY o_pslverr     = pslverr;
  assign #OUT_DELAY o_irq         = irq;
  assign #OUT_DELAY o_mem_ready   = mem_ready;
  assign #OUT_DELAY o_tb_addr     = tb_addr;
  assign #OUT_DELAY o_tb_wdata    = tb_wdata;
  assign #OUT_DELAY o_tb_we       = tb_we;
  assign #OUT_DELAY o_tb_sel      = tb_sel;
  assign #OUT_DELAY o_rep_shift   = rep_shift;
  assign #OUT_DELAY o_rep_sdi     = rep_sdi;
  assign #OUT_DELAY o_rep_update  = rep_update;
  assign #OUT_DELAY o_seg_sel     = seg_sel;
  assign #OUT_DELAY o_seg_capture = seg_capture;
  assign #OUT_DELAY o_seg_shift   = seg_shift;
  assign #OUT_DELAY o_seg_update  = seg_update;
  assign #OUT_DELAY o_seg_tdi     = seg_tdi;

endmodule
