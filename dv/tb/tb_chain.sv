`timescale 1ns / 1ps

module tb_chain;
  import sbr_pkg::*;
  import sbr_model_pkg::*;
  import sbr_mem_model_pkg::*;
  import sbr_lbist_model_pkg::*;

  localparam int unsigned NUM_HUBS = 3;
  localparam int unsigned LAST_HUB = NUM_HUBS - 1;

  // clocks: the tester runs at 480 MHz, hub 0 1.5% fast, hub 2 0.5% slow
  localparam real TESTER_PERIOD_NS = 2.0833;
  localparam real HUB0_PERIOD_NS = TESTER_PERIOD_NS / 1.015;
  localparam real HUB1_PERIOD_NS = TESTER_PERIOD_NS;
  localparam real HUB2_PERIOD_NS = TESTER_PERIOD_NS / 0.995;

  // hub builds
  localparam logic [3:0] HUB0_ID = 4'd1;
  localparam int unsigned HUB0_MEMS = 2;
  localparam int unsigned HUB0_ADDR_W = 9;
  localparam int unsigned HUB0_SEGS = 8;
  localparam int unsigned HUB0_WORDS[HUB0_MEMS] = '{512, 256};
`ifdef SBR_HUB1_ID
  localparam logic [3:0] HUB1_ID = `SBR_HUB1_ID;
`else
  localparam logic [3:0] HUB1_ID = 4'd2;
`endif
  localparam int unsigned HUB1_MEMS = 8;
  localparam int unsigned HUB1_ADDR_W = 11;
  localparam int unsigned HUB1_SEGS = 32;
  localparam int unsigned HUB1_WORDS[HUB1_MEMS] = '{default: 2048};
  localparam logic [3:0] HUB2_ID = 4'd3;
  localparam int unsigned HUB2_MEMS = 4;
  localparam int unsigned HUB2_ADDR_W = 10;
  localparam int unsigned HUB2_SEGS = 64;
  localparam int unsigned HUB2_WORDS[HUB2_MEMS] = '{1024, 512, 1024, 256};
  localparam int unsigned COL_BITS = 2;

  // time limits in tester cycles
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned LINK_TIMEOUT = 20_000;
  localparam int unsigned RSP_TIMEOUT = 12_000;
  localparam int unsigned QUIET_CYCLES = 5_000;
  localparam int unsigned NEIGHBOUR_RESET_CYCLES = 400;
  localparam longint unsigned DEFAULT_WATCHDOG = 1_500_000;

  localparam int unsigned MODE_GOOD = 0;
  localparam int unsigned MODE_STOMP = 1;
  localparam int unsigned MODE_BAD_CRC = 2;
  localparam int unsigned MODE_ABORT = 3;
  localparam int unsigned ST_GOOD = 0;

  localparam logic [31:0] LINK_STATUS_MID = 32'h0000_1313;
  localparam logic [31:0] LINK_STATUS_LAST = 32'h0000_0013;

  // clocks and resets

  logic clk_ref = 1'b0;
  logic clk0 = 1'b0;
  logic clk1 = 1'b0;
  logic clk2 = 1'b0;
  logic rst0_n = 1'b0;
  logic rst1_n = 1'b0;
  logic rst2_n = 1'b0;

  // +hop_ppm=N makes every hub N ppm faster than the sender upstream of it
  real hub_period_ns[3] = '{HUB0_PERIOD_NS, HUB1_PERIOD_NS, HUB2_PERIOD_NS};
  int hop_ppm = 0;
  bit hop_ppm_set = 1'b0;

  initial begin
    if ($value$plusargs("hop_ppm=%d", hop_ppm)) begin
      hop_ppm_set = 1'b1;
      for (int h = 0; h < 3; h++) begin
        hub_period_ns[h] = TESTER_PERIOD_NS / ((1.0 + real'(hop_ppm) * 1.0e-6) ** (h + 1));
      end
    end
  end

  initial forever #(TESTER_PERIOD_NS / 2.0) clk_ref = !clk_ref;
  initial begin
    #0.37;
    forever #(hub_period_ns[0] / 2.0) clk0 = !clk0;
  end
  initial begin
    #0.81;
    forever #(hub_period_ns[1] / 2.0) clk1 = !clk1;
  end
  initial begin
    #1.29;
    forever #(hub_period_ns[2] / 2.0) clk2 = !clk2;
  end

  longint unsigned ref_cycle = 0;
  always @(posedge clk_ref) ref_cycle++;

  // serial wires

  logic tester_tx;
  logic tester_rx;
  logic up0_tx;
  logic dn0_tx;
  logic up1_rx;
  logic up1_tx;
  logic dn0_rx;
  logic dn1_tx;
  logic up2_rx;
  logic up2_tx;
  logic dn1_rx;
  logic dn2_tx;

  sbr_tester #(
      .CLK_PERIOD_NS(TESTER_PERIOD_NS),
      .SEED(7)
  ) tester (
      .o_tx(tester_tx),
      .i_rx(tester_rx)
  );

  sbr_wire #(
      .SEED(5)
  ) wire_0t (
      .i_a(up0_tx),
      .o_b(tester_rx)
  );

  sbr_wire #(
      .SEED(11)
  ) wire_01 (
      .i_a(dn0_tx),
      .o_b(up1_rx)
  );

  sbr_wire #(
      .SEED(13)
  ) wire_10 (
      .i_a(up1_tx),
      .o_b(dn0_rx)
  );

  sbr_wire #(
      .SEED(17)
  ) wire_12 (
      .i_a(dn1_tx),
      .o_b(up2_rx)
  );

  sbr_wire #(
      .SEED(19)
  ) wire_21 (
      .i_a(up2_tx),
      .o_b(dn1_rx)
  );

  tb_chain_monitor #(.HALF_NS(4.0 * TESTER_PERIOD_NS)) mon_cmd (.i_wire(tester_tx));

  tb_chain_monitor #(.HALF_NS(4.0 * HUB0_PERIOD_NS)) mon_rsp (.i_wire(up0_tx));

  // hub 0 toward hub 1, and hub 1's answers toward hub 0
  tb_chain_monitor #(.HALF_NS(4.0 * HUB0_PERIOD_NS)) mon_dn0 (.i_wire(dn0_tx));

  tb_chain_monitor #(.HALF_NS(4.0 * HUB1_PERIOD_NS)) mon_up1 (.i_wire(up1_tx));

  // hub 1 toward hub 2
  tb_chain_monitor #(.HALF_NS(4.0 * HUB1_PERIOD_NS)) mon_dn1 (.i_wire(dn1_tx));

  initial begin
    #0.01;
    if (hop_ppm_set) begin
      mon_rsp.set_half_ns(4.0 * hub_period_ns[0]);
      mon_dn0.set_half_ns(4.0 * hub_period_ns[0]);
      mon_up1.set_half_ns(4.0 * hub_period_ns[1]);
      mon_dn1.set_half_ns(4.0 * hub_period_ns[1]);
    end
  end

  // whether the first XOFF of hub 0 toward hub 1 met an answer of hub 1 in progress
  bit xoff_probe = 1'b0;
  bit xoff_in_packet = 1'b0;

  always @(mon_dn0.n_xoff) begin
    if (xoff_probe) begin
      xoff_in_packet = mon_up1.in_packet;
      xoff_probe = 1'b0;
    end
  end

  // per-hub signals

  logic [NUM_HUBS-1:0] psel = '0;
  logic [NUM_HUBS-1:0] penable = '0;
  logic [NUM_HUBS-1:0] pwrite = '0;
  logic [11:0] paddr[NUM_HUBS] = '{default: '0};
  logic [31:0] pwdata[NUM_HUBS] = '{default: '0};
  logic [31:0] prdata[NUM_HUBS];
  logic [NUM_HUBS-1:0] pready;
  logic [NUM_HUBS-1:0] pslverr;

  logic [NUM_HUBS-1:0] pwr_good;
  logic [NUM_HUBS-1:0] wake_req;
  logic [NUM_HUBS-1:0] rep_sdo;
  logic [HUB0_MEMS-1:0][31:0] tb_rdata0;
  logic [HUB1_MEMS-1:0][31:0] tb_rdata1;
  logic [HUB2_MEMS-1:0][31:0] tb_rdata2;
  logic [NUM_HUBS-1:0] wake_ack;
  logic [NUM_HUBS-1:0] mem_ready;
  logic [NUM_HUBS-1:0] irq;
  logic [NUM_HUBS-1:0] tb_we;
  logic [NUM_HUBS-1:0] rep_shift;
  logic [NUM_HUBS-1:0] rep_sdi;
  logic [NUM_HUBS-1:0] rep_update;
  logic [NUM_HUBS-1:0] seg_capture;
  logic [NUM_HUBS-1:0] seg_shift;
  logic [NUM_HUBS-1:0] seg_update;
  logic [NUM_HUBS-1:0] seg_tdi;
  logic [NUM_HUBS-1:0] any_tb_sel;
  logic [NUM_HUBS-1:0] any_seg_sel;

  logic [HUB0_ADDR_W-1:0] tb_addr0;
  logic [31:0] tb_wdata0;
  logic [HUB0_MEMS-1:0] tb_sel0;
  logic [HUB0_SEGS-1:0] seg_sel0;
  logic [HUB1_ADDR_W-1:0] tb_addr1;
  logic [31:0] tb_wdata1;
  logic [HUB1_MEMS-1:0] tb_sel1;
  logic [HUB1_SEGS-1:0] seg_sel1;
  logic [HUB2_ADDR_W-1:0] tb_addr2;
  logic [31:0] tb_wdata2;
  logic [HUB2_MEMS-1:0] tb_sel2;
  logic [HUB2_SEGS-1:0] seg_sel2;
  logic [HUB0_SEGS-1:0] seg_tdo0;
  logic [HUB1_SEGS-1:0] seg_tdo1;
  logic [HUB2_SEGS-1:0] seg_tdo2;
  logic [HUB0_SEGS-1:0] seg_busy0;
  logic [HUB1_SEGS-1:0] seg_busy1;
  logic [HUB2_SEGS-1:0] seg_busy2;

  assign any_tb_sel  = {|tb_sel2, |tb_sel1, |tb_sel0};
  assign any_seg_sel = {|seg_sel2, |seg_sel1, |seg_sel0};

  // hubs

  sbr_top #(
      .HUB_ID(HUB0_ID),
      .NUM_MEMS(HUB0_MEMS),
      .ADDR_W(HUB0_ADDR_W),
      .MEM_WORDS(HUB0_WORDS),
      .MEM_COL_BITS(COL_BITS),
      .NUM_SEGS(HUB0_SEGS)
  ) hub0 (
      .i_clk(clk0),
      .i_rst_n(rst0_n),
      .i_up_rx(tester_tx),
      .o_up_tx(up0_tx),
      .i_dn_rx(dn0_rx),
      .o_dn_tx(dn0_tx),
      .i_pwr_good(pwr_good[0]),
      .i_wake_req(wake_req[0]),
      .o_wake_ack(wake_ack[0]),
      .i_psel(psel[0]),
      .i_penable(penable[0]),
      .i_pwrite(pwrite[0]),
      .i_paddr(paddr[0]),
      .i_pwdata(pwdata[0]),
      .o_prdata(prdata[0]),
      .o_pready(pready[0]),
      .o_pslverr(pslverr[0]),
      .o_irq(irq[0]),
      .o_mem_ready(mem_ready[0]),
      .o_tb_addr(tb_addr0),
      .o_tb_wdata(tb_wdata0),
      .o_tb_we(tb_we[0]),
      .o_tb_sel(tb_sel0),
      .i_tb_rdata(tb_rdata0),
      .o_rep_shift(rep_shift[0]),
      .o_rep_sdi(rep_sdi[0]),
      .o_rep_update(rep_update[0]),
      .i_rep_sdo(rep_sdo[0]),
      .o_seg_sel(seg_sel0),
      .o_seg_capture(seg_capture[0]),
      .o_seg_shift(seg_shift[0]),
      .o_seg_update(seg_update[0]),
      .o_seg_tdi(seg_tdi[0]),
      .i_seg_tdo(seg_tdo0),
      .i_seg_busy(seg_busy0)
  );

  // a gate-level run puts the netlist in place of hub 1
`ifndef SBR_HUB1_TOP
`define SBR_HUB1_TOP sbr_top
`endif
  `SBR_HUB1_TOP #(
      .HUB_ID(HUB1_ID),
      .NUM_MEMS(HUB1_MEMS),
      .ADDR_W(HUB1_ADDR_W),
      .MEM_WORDS(HUB1_WORDS),
      .MEM_COL_BITS(COL_BITS),
      .NUM_SEGS(HUB1_SEGS)
  ) hub1 (
      .i_clk(clk1),
      .i_rst_n(rst1_n),
      .i_up_rx(up1_rx),
      .o_up_tx(up1_tx),
      .i_dn_rx(dn1_rx),
      .o_dn_tx(dn1_tx),
      .i_pwr_good(pwr_good[1]),
      .i_wake_req(wake_req[1]),
      .o_wake_ack(wake_ack[1]),
      .i_psel(psel[1]),
      .i_penable(penable[1]),
      .i_pwrite(pwrite[1]),
      .i_paddr(paddr[1]),
      .i_pwdata(pwdata[1]),
      .o_prdata(prdata[1]),
      .o_pready(pready[1]),
      .o_pslverr(pslverr[1]),
      .o_irq(irq[1]),
      .o_mem_ready(mem_ready[1]),
      .o_tb_addr(tb_addr1),
      .o_tb_wdata(tb_wdata1),
      .o_tb_we(tb_we[1]),
      .o_tb_sel(tb_sel1),
      .i_tb_rdata(tb_rdata1),
      .o_rep_shift(rep_shift[1]),
      .o_rep_sdi(rep_sdi[1]),
      .o_rep_update(rep_update[1]),
      .i_rep_sdo(rep_sdo[1]),
      .o_seg_sel(seg_sel1),
      .o_seg_capture(seg_capture[1]),
      .o_seg_shift(seg_shift[1]),
      .o_seg_update(seg_update[1]),
      .o_seg_tdi(seg_tdi[1]),
      .i_seg_tdo(seg_tdo1),
      .i_seg_busy(seg_busy1)
  );

  sbr_top #(
      .HUB_ID(HUB2_ID),
      .NUM_MEMS(HUB2_MEMS),
      .ADDR_W(HUB2_ADDR_W),
      .MEM_WORDS(HUB2_WORDS),
      .MEM_COL_BITS(COL_BITS),
      .NUM_SEGS(HUB2_SEGS)
  ) hub2 (
      .i_clk(clk2),
      .i_rst_n(rst2_n),
      .i_up_rx(up2_rx),
      .o_up_tx(up2_tx),
      .i_dn_rx(1'b0),
      .o_dn_tx(dn2_tx),
      .i_pwr_good(pwr_good[2]),
      .i_wake_req(wake_req[2]),
      .o_wake_ack(wake_ack[2]),
      .i_psel(psel[2]),
      .i_penable(penable[2]),
      .i_pwrite(pwrite[2]),
      .i_paddr(paddr[2]),
      .i_pwdata(pwdata[2]),
      .o_prdata(prdata[2]),
      .o_pready(pready[2]),
      .o_pslverr(pslverr[2]),
      .o_irq(irq[2]),
      .o_mem_ready(mem_ready[2]),
      .o_tb_addr(tb_addr2),
      .o_tb_wdata(tb_wdata2),
      .o_tb_we(tb_we[2]),
      .o_tb_sel(tb_sel2),
      .i_tb_rdata(tb_rdata2),
      .o_rep_shift(rep_shift[2]),
      .o_rep_sdi(rep_sdi[2]),
      .o_rep_update(rep_update[2]),
      .i_rep_sdo(rep_sdo[2]),
      .o_seg_sel(seg_sel2),
      .o_seg_capture(seg_capture[2]),
      .o_seg_shift(seg_shift[2]),
      .o_seg_update(seg_update[2]),
      .o_seg_tdi(seg_tdi[2]),
      .i_seg_tdo(seg_tdo2),
      .i_seg_busy(seg_busy2)
  );

  // logic bist companions on hub 1 and hub 2, each with a domain model on its chains

  localparam int unsigned FIRST_LBIST_HUB = 1;
  localparam int unsigned LBIST1_CHAINS = 32;
  localparam int unsigned LBIST2_CHAINS = 40;
  localparam int unsigned LBIST1_CTL_SEG = 28;
  localparam int unsigned LBIST1_DAT_SEG = 29;
  localparam int unsigned LBIST2_CTL_SEG = 60;
  localparam int unsigned LBIST2_DAT_SEG = 61;
  localparam int unsigned CHAIN_MAX_CELLS = 64;

  logic [HUB1_SEGS-1:0] bank_tdo1;
  logic [HUB2_SEGS-1:0] bank_tdo2;
  logic [LAST_HUB:FIRST_LBIST_HUB] lbist_ctl_tdo;
  logic [LAST_HUB:FIRST_LBIST_HUB] lbist_dat_tdo;
  logic [LAST_HUB:FIRST_LBIST_HUB] lbist_dat_busy;
  logic [LAST_HUB:FIRST_LBIST_HUB] lbist_test_mode;
  logic [LAST_HUB:FIRST_LBIST_HUB] lbist_scan_en;
  logic [LAST_HUB:FIRST_LBIST_HUB] lbist_clk_en;
  logic [LAST_HUB:FIRST_LBIST_HUB] domain_wake;
  logic [LBIST1_CHAINS-1:0] chain_si1;
  logic [LBIST1_CHAINS-1:0] chain_so1;
  logic [LBIST2_CHAINS-1:0] chain_si2;
  logic [LBIST2_CHAINS-1:0] chain_so2;
  logic [HUB1_SEGS-1:0] lbist_seg_busy1;
  logic [HUB2_SEGS-1:0] lbist_seg_busy2;

  function automatic bit is_lbist_segment(int unsigned h, int unsigned s);
    case (h)
      1: return s == LBIST1_CTL_SEG || s == LBIST1_DAT_SEG;
      2: return s == LBIST2_CTL_SEG || s == LBIST2_DAT_SEG;
      default: return 1'b0;
    endcase
  endfunction

  // the companion segments take the place of the segment models' bits
  always_comb begin
    seg_tdo1 = bank_tdo1;
    seg_tdo1[LBIST1_CTL_SEG] = lbist_ctl_tdo[1];
    seg_tdo1[LBIST1_DAT_SEG] = lbist_dat_tdo[1];
    seg_tdo2 = bank_tdo2;
    seg_tdo2[LBIST2_CTL_SEG] = lbist_ctl_tdo[2];
    seg_tdo2[LBIST2_DAT_SEG] = lbist_dat_tdo[2];
  end

  // busy bits of the data segments, for the hubs' i_seg_busy
  assign lbist_seg_busy1 = HUB1_SEGS'(lbist_dat_busy[1]) << LBIST1_DAT_SEG;
  assign lbist_seg_busy2 = HUB2_SEGS'(lbist_dat_busy[2]) << LBIST2_DAT_SEG;

  assign domain_wake = pwr_good[LAST_HUB:FIRST_LBIST_HUB] & wake_req[LAST_HUB:FIRST_LBIST_HUB];

  // a gate-level run puts the companion netlist in place of hub 1's companion
`ifndef SBR_LBIST1_TOP
`define SBR_LBIST1_TOP sbr_lbist
`endif
  `SBR_LBIST1_TOP #(
      .NUM_CHAINS(LBIST1_CHAINS)
  ) lbist1 (
      .i_clk(clk1),
      .i_rst_n(rst1_n),
      .i_pwr_good(pwr_good[1]),
      .i_wake_req(wake_req[1]),
      .i_ctl_sel(seg_sel1[LBIST1_CTL_SEG]),
      .i_dat_sel(seg_sel1[LBIST1_DAT_SEG]),
      .i_seg_capture(seg_capture[1]),
      .i_seg_shift(seg_shift[1]),
      .i_seg_update(seg_update[1]),
      .i_seg_tdi(seg_tdi[1]),
      .o_ctl_tdo(lbist_ctl_tdo[1]),
      .o_dat_tdo(lbist_dat_tdo[1]),
      .o_dat_busy(lbist_dat_busy[1]),
      .o_test_mode(lbist_test_mode[1]),
      .o_scan_en(lbist_scan_en[1]),
      .o_clk_en(lbist_clk_en[1]),
      .o_chain_si(chain_si1),
      .i_chain_so(chain_so1)
  );

  sbr_domain #(
      .NUM_CHAINS(LBIST1_CHAINS),
      .MAX_LENGTH(CHAIN_MAX_CELLS)
  ) domain1 (
      .i_clk(clk1),
      .i_wake(domain_wake[1]),
      .i_test_mode(lbist_test_mode[1]),
      .i_scan_en(lbist_scan_en[1]),
      .i_clk_en(lbist_clk_en[1]),
      .i_chain_si(chain_si1),
      .o_chain_so(chain_so1)
  );

  sbr_lbist #(
      .NUM_CHAINS(LBIST2_CHAINS)
  ) lbist2 (
      .i_clk(clk2),
      .i_rst_n(rst2_n),
      .i_pwr_good(pwr_good[2]),
      .i_wake_req(wake_req[2]),
      .i_ctl_sel(seg_sel2[LBIST2_CTL_SEG]),
      .i_dat_sel(seg_sel2[LBIST2_DAT_SEG]),
      .i_seg_capture(seg_capture[2]),
      .i_seg_shift(seg_shift[2]),
      .i_seg_update(seg_update[2]),
      .i_seg_tdi(seg_tdi[2]),
      .o_ctl_tdo(lbist_ctl_tdo[2]),
      .o_dat_tdo(lbist_dat_tdo[2]),
      .o_dat_busy(lbist_dat_busy[2]),
      .o_test_mode(lbist_test_mode[2]),
      .o_scan_en(lbist_scan_en[2]),
      .o_clk_en(lbist_clk_en[2]),
      .o_chain_si(chain_si2),
      .i_chain_so(chain_so2)
  );

  sbr_domain #(
      .NUM_CHAINS(LBIST2_CHAINS),
      .MAX_LENGTH(CHAIN_MAX_CELLS)
  ) domain2 (
      .i_clk(clk2),
      .i_wake(domain_wake[2]),
      .i_test_mode(lbist_test_mode[2]),
      .i_scan_en(lbist_scan_en[2]),
      .i_clk_en(lbist_clk_en[2]),
      .i_chain_si(chain_si2),
      .o_chain_so(chain_so2)
  );

  // segments behind each hub

  localparam int unsigned SEG_MAX_BITS = 4096;

  // lengths from 1 to 4,096 bits, the boundaries of the shift tests first
  function automatic int unsigned segment_bits(int unsigned h, int unsigned s);
    int unsigned hub0[8] = '{1, 31, 32, 33, 255, 256, 257, 4096};
    int unsigned first[10] = '{1, 31, 32, 33, 255, 256, 257, 4095, 4096, 4096};
    if (h == 0) return hub0[s];
    if (h == 1 && s < 8) return first[9-s];
    if (h == 2 && s < 10) return first[s];
    if (h == 2 && s == 63) return 4096;
    return ((s * 32'd2654435761 + h * 32'd40503) >> 8) % 4096 + 1;
  endfunction

  sbr_segment_bank #(
      .NUM_SEGS(HUB0_SEGS),
      .MAX_LENGTH(SEG_MAX_BITS)
  ) segments0 (
      .i_clk(clk0),
      .i_sel(seg_sel0),
      .i_capture(seg_capture[0]),
      .i_shift(seg_shift[0]),
      .i_update(seg_update[0]),
      .i_tdi(seg_tdi[0]),
      .o_tdo(seg_tdo0)
  );

  sbr_segment_bank #(
      .NUM_SEGS(HUB1_SEGS),
      .MAX_LENGTH(SEG_MAX_BITS)
  ) segments1 (
      .i_clk(clk1),
      .i_sel(seg_sel1),
      .i_capture(seg_capture[1]),
      .i_shift(seg_shift[1]),
      .i_update(seg_update[1]),
      .i_tdi(seg_tdi[1]),
      .o_tdo(bank_tdo1)
  );

  sbr_segment_bank #(
      .NUM_SEGS(HUB2_SEGS),
      .MAX_LENGTH(SEG_MAX_BITS)
  ) segments2 (
      .i_clk(clk2),
      .i_sel(seg_sel2),
      .i_capture(seg_capture[2]),
      .i_shift(seg_shift[2]),
      .i_update(seg_update[2]),
      .i_tdi(seg_tdi[2]),
      .o_tdo(bank_tdo2)
  );

  // segment busy inputs, low but for the companions' data segments
  assign seg_busy0 = '0;
  assign seg_busy1 = lbist_seg_busy1;
  assign seg_busy2 = lbist_seg_busy2;

  // unrolled, these loops copy a 4,096-bit mask into the C++ once per segment
  initial begin
    /*verilator unroll_disable*/
    for (int s = 0; s < HUB0_SEGS; s++) segments0.set_length(s, segment_bits(0, s));
    /*verilator unroll_disable*/
    for (int s = 0; s < HUB1_SEGS; s++) segments1.set_length(s, segment_bits(1, s));
    /*verilator unroll_disable*/
    for (int s = 0; s < HUB2_SEGS; s++) segments2.set_length(s, segment_bits(2, s));
  end

  // segment state by hub

  logic [SEG_MAX_BITS-1:0] seg_capture_value[NUM_HUBS][MAX_SEGS];

  function automatic void seg_load_capture(int unsigned h, int unsigned s,
                                           logic [SEG_MAX_BITS-1:0] value);
    seg_capture_value[h][s] = value;
    case (h)
      0: segments0.set_capture_value(s, value);
      1: segments1.set_capture_value(s, value);
      default: segments2.set_capture_value(s, value);
    endcase
  endfunction

  function automatic logic [SEG_MAX_BITS-1:0] seg_shift_hw(int unsigned h, int unsigned s);
    case (h)
      0: return segments0.shift_reg[s];
      1: return segments1.shift_reg[s];
      default: return segments2.shift_reg[s];
    endcase
  endfunction

  function automatic logic [SEG_MAX_BITS-1:0] seg_update_hw(int unsigned h, int unsigned s);
    case (h)
      0: return segments0.update_reg[s];
      1: return segments1.update_reg[s];
      default: return segments2.update_reg[s];
    endcase
  endfunction

  function automatic int unsigned seg_updates_hw(int unsigned h, int unsigned s);
    case (h)
      0: return segments0.updates[s];
      1: return segments1.updates[s];
      default: return segments2.updates[s];
    endcase
  endfunction

  function automatic int unsigned seg_conflicts_hw(int unsigned h, int unsigned s);
    case (h)
      0: return segments0.conflicts[s];
      1: return segments1.conflicts[s];
      default: return segments2.conflicts[s];
    endcase
  endfunction

  // sram instances and power controllers behind each hub

  sbr_sram_set #(
      .HUB(0),
      .NUM_MEMS(HUB0_MEMS),
      .ADDR_W(HUB0_ADDR_W),
      .MEM_WORDS(HUB0_WORDS),
      .COL_BITS(COL_BITS)
  ) srams0 (
      .i_clk(clk0),
      .i_rst_n(rst0_n),
      .i_tb_addr(tb_addr0),
      .i_tb_wdata(tb_wdata0),
      .i_tb_we(tb_we[0]),
      .i_tb_sel(tb_sel0),
      .o_tb_rdata(tb_rdata0),
      .i_rep_shift(rep_shift[0]),
      .i_rep_sdi(rep_sdi[0]),
      .i_rep_update(rep_update[0]),
      .o_rep_sdo(rep_sdo[0])
  );

  sbr_sram_set #(
      .HUB(1),
      .NUM_MEMS(HUB1_MEMS),
      .ADDR_W(HUB1_ADDR_W),
      .MEM_WORDS(HUB1_WORDS),
      .COL_BITS(COL_BITS)
  ) srams1 (
      .i_clk(clk1),
      .i_rst_n(rst1_n),
      .i_tb_addr(tb_addr1),
      .i_tb_wdata(tb_wdata1),
      .i_tb_we(tb_we[1]),
      .i_tb_sel(tb_sel1),
      .o_tb_rdata(tb_rdata1),
      .i_rep_shift(rep_shift[1]),
      .i_rep_sdi(rep_sdi[1]),
      .i_rep_update(rep_update[1]),
      .o_rep_sdo(rep_sdo[1])
  );

  sbr_sram_set #(
      .HUB(2),
      .NUM_MEMS(HUB2_MEMS),
      .ADDR_W(HUB2_ADDR_W),
      .MEM_WORDS(HUB2_WORDS),
      .COL_BITS(COL_BITS)
  ) srams2 (
      .i_clk(clk2),
      .i_rst_n(rst2_n),
      .i_tb_addr(tb_addr2),
      .i_tb_wdata(tb_wdata2),
      .i_tb_we(tb_we[2]),
      .i_tb_sel(tb_sel2),
      .o_tb_rdata(tb_rdata2),
      .i_rep_shift(rep_shift[2]),
      .i_rep_sdi(rep_sdi[2]),
      .i_rep_update(rep_update[2]),
      .o_rep_sdo(rep_sdo[2])
  );

  sbr_power #(
      .HUB(0),
      .NUM_MEMS(HUB0_MEMS),
      .NUM_SEGS(HUB0_SEGS)
  ) power0 (
      .i_clk(clk0),
      .i_rst_n(rst0_n),
      .o_pwr_good(pwr_good[0]),
      .o_wake_req(wake_req[0]),
      .i_wake_ack(wake_ack[0]),
      .i_mem_ready(mem_ready[0]),
      .i_tb_sel(tb_sel0),
      .i_rep_shift(rep_shift[0]),
      .i_rep_update(rep_update[0]),
      .i_seg_sel(seg_sel0),
      .i_seg_update(seg_update[0]),
      .i_psel(psel[0]),
      .i_penable(penable[0]),
      .i_pwrite(pwrite[0]),
      .i_paddr(paddr[0]),
      .i_prdata(prdata[0]),
      .i_pready(pready[0])
  );

  sbr_power #(
      .HUB(1),
      .NUM_MEMS(HUB1_MEMS),
      .NUM_SEGS(HUB1_SEGS)
  ) power1 (
      .i_clk(clk1),
      .i_rst_n(rst1_n),
      .o_pwr_good(pwr_good[1]),
      .o_wake_req(wake_req[1]),
      .i_wake_ack(wake_ack[1]),
      .i_mem_ready(mem_ready[1]),
      .i_tb_sel(tb_sel1),
      .i_rep_shift(rep_shift[1]),
      .i_rep_update(rep_update[1]),
      .i_seg_sel(seg_sel1),
      .i_seg_update(seg_update[1]),
      .i_psel(psel[1]),
      .i_penable(penable[1]),
      .i_pwrite(pwrite[1]),
      .i_paddr(paddr[1]),
      .i_prdata(prdata[1]),
      .i_pready(pready[1])
  );

  sbr_power #(
      .HUB(2),
      .NUM_MEMS(HUB2_MEMS),
      .NUM_SEGS(HUB2_SEGS)
  ) power2 (
      .i_clk(clk2),
      .i_rst_n(rst2_n),
      .o_pwr_good(pwr_good[2]),
      .o_wake_req(wake_req[2]),
      .i_wake_ack(wake_ack[2]),
      .i_mem_ready(mem_ready[2]),
      .i_tb_sel(tb_sel2),
      .i_rep_shift(rep_shift[2]),
      .i_rep_update(rep_update[2]),
      .i_seg_sel(seg_sel2),
      .i_seg_update(seg_update[2]),
      .i_psel(psel[2]),
      .i_penable(penable[2]),
      .i_pwrite(pwrite[2]),
      .i_paddr(paddr[2]),
      .i_prdata(prdata[2]),
      .i_pready(pready[2])
  );

  // result bookkeeping

  string test_name = "none";
  bit failed = 1'b0;
  string first_reason = "";
  int unsigned error_count = 0;
  bit finished = 1'b0;
  longint unsigned watchdog_limit = DEFAULT_WATCHDOG;

  function automatic void fail(string reason);
    error_count++;
    if (!failed) first_reason = reason;
    failed = 1'b1;
    $display("[cycle %0d] error: %s", ref_cycle, reason);
  endfunction

  function automatic void note(string text);
    $display("[cycle %0d] %s", ref_cycle, text);
  endfunction

  task automatic finish_test();
    finished = 1'b1;
    if (failed) begin
      $display("FAIL %s: %s%s", test_name, first_reason, (error_count > 1) ? $sformatf
               (" (and %0d more)", error_count - 1) : "");
      $error("test failed");
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  endtask

  always @(posedge clk_ref) begin
    if (!finished && ref_cycle > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", ref_cycle));
      finish_test();
    end
  end

  // checks on the pins that hold in every test of this chain

  bit [NUM_HUBS-1:0] pin_error_seen = '0;

  function automatic void pin_check(int unsigned h, bit cond, string what);
    if (!cond && !pin_error_seen[h]) begin
      pin_error_seen[h] = 1'b1;
      fail($sformatf("hub %0d: %s", h, what));
    end
  endfunction

  // set by the shift tests from an accepted commit until its end has been checked
  bit [NUM_HUBS-1:0] seg_commit_open = '0;

  // the sequencer only starts on a wake request; the segments move only for an accepted commit
  function automatic void idle_pins(int unsigned h);
    pin_check(h, mem_error_count[h] == 0, {"memory side: ", mem_first_error[h]});
    pin_check(h,
              seg_commit_open[h] || (any_seg_sel[h] === 1'b0 && seg_shift[h] === 1'b0 &&
                                     seg_update[h] === 1'b0 && seg_capture[h] === 1'b0),
              "segment interface active without a commit");
  endfunction

  // while in reset, from the second cycle on, every send wire and control output is low
  function automatic void reset_pins(int unsigned h, bit up_tx, bit dn_tx);
    pin_check(h, up_tx === 1'b0 && dn_tx === 1'b0, "send wire not low in reset");
    pin_check(h, pready[h] === 1'b0, "o_pready not low in reset");
    pin_check(h, irq[h] === 1'b0 && mem_ready[h] === 1'b0 && wake_ack[h] === 1'b0,
              "irq, mem_ready or wake_ack not low in reset");
  endfunction

  int unsigned reset_age[NUM_HUBS] = '{default: 0};

  always @(negedge clk0) begin
    reset_age[0] = rst0_n ? 0 : reset_age[0] + 1;
    if (reset_age[0] >= 2) reset_pins(0, up0_tx, dn0_tx);
    else if (rst0_n) idle_pins(0);
  end
  always @(negedge clk1) begin
    reset_age[1] = rst1_n ? 0 : reset_age[1] + 1;
    if (reset_age[1] >= 2) reset_pins(1, up1_tx, dn1_tx);
    else if (rst1_n) idle_pins(1);
  end
  always @(negedge clk2) begin
    reset_age[2] = rst2_n ? 0 : reset_age[2] + 1;
    if (reset_age[2] >= 2) reset_pins(2, up2_tx, dn2_tx);
    else if (rst2_n) idle_pins(2);
  end

  // clock helpers

  task automatic ref_cycles(int unsigned n);
    repeat (n) @(posedge clk_ref);
  endtask

  // a hub clock edge plus a small offset, so that every flop has settled
  task automatic hub_edge(int unsigned h, real offset_ns = 0.1);
    case (h)
      0: @(posedge clk0);
      1: @(posedge clk1);
      default: @(posedge clk2);
    endcase
    #(offset_ns);
  endtask

  task automatic set_reset(int unsigned h, logic value);
    case (h)
      0: rst0_n = value;
      1: rst1_n = value;
      default: rst2_n = value;
    endcase
  endtask

  // i_rst_n changes 0.1 ns after a rising edge, or with +reset_at_edge by a nonblocking assignment
  // at the edge as a reset synchronizer flop drives it. The hub samples the old value either way.
  bit reset_at_edge = 1'b0;

  task automatic drive_reset(int unsigned h, logic value);
    if (reset_at_edge) begin
      case (h)
        0: @(posedge clk0) rst0_n <= value;
        1: @(posedge clk1) rst1_n <= value;
        default: @(posedge clk2) rst2_n <= value;
      endcase
      #0.1;
    end else begin
      hub_edge(h);
      set_reset(h, value);
    end
  endtask

  // apb master per hub

  // The transfer and check tasks below are called from many places. Each call only
  // hands its arguments to one serving process, because the simulator would
  // otherwise copy the whole task body into every caller. The handshakes loop on an event
  // control instead of using wait(), because the open simulator wakes a process blocked in
  // wait() at every evaluation of every time step.
  bit apb_req = 1'b0;
  int unsigned apb_hub;
  bit apb_write_bit;
  logic [11:0] apb_addr;
  logic [31:0] apb_wdata;
  bit apb_at_once;
  logic [31:0] apb_rdata;
  bit apb_err;
  int unsigned apb_waits;

  // starts in the cycle after the next edge of the hub clock; returns after the ready edge
  task automatic apb_xfer(int unsigned h, bit write, logic [11:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err, output int unsigned waits,
                          input bit at_once = 1'b0);
    while (apb_req) @(apb_req);
    apb_hub = h;
    apb_write_bit = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_at_once = at_once;
    apb_req = 1'b1;
    while (apb_req) @(apb_req);
    rdata = apb_rdata;
    err   = apb_err;
    waits = apb_waits;
  endtask

  initial begin
    forever begin
      while (!apb_req) @(apb_req);
      apb_serve(apb_hub, apb_write_bit, apb_addr, apb_wdata, apb_rdata, apb_err, apb_waits,
                apb_at_once);
      apb_req = 1'b0;
    end
  end

  task automatic apb_serve(int unsigned h, bit write, logic [11:0] addr, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err, output int unsigned waits,
                           input bit at_once);
    if (!at_once) hub_edge(h);
    psel[h] = 1'b1;
    penable[h] = 1'b0;
    pwrite[h] = write;
    paddr[h] = addr;
    pwdata[h] = wdata;
    hub_edge(h);
    penable[h] = 1'b1;
    waits = 0;
    forever begin
      #0.1;
      if (pready[h] === 1'b1) begin
        rdata = prdata[h];
        err   = pslverr[h];
        hub_edge(h);
        break;
      end
      waits++;
      if (waits > 64) begin
        fail($sformatf("hub %0d: apb transfer to %03h not ready after 64 cycles", h, addr));
        rdata = 'x;
        err   = 1'b1;
        break;
      end
      hub_edge(h);
    end
    psel[h] = 1'b0;
    penable[h] = 1'b0;
  endtask

  task automatic apb_read(int unsigned h, int unsigned word_addr, output logic [31:0] data,
                          output bit err);
    int unsigned waits;
    apb_xfer(h, 1'b0, 12'(word_addr << 2), '0, data, err, waits);
  endtask

  bit check_req = 1'b0;
  bit check_write;
  int unsigned check_hub;
  int unsigned check_addr;
  logic [31:0] check_data;
  string check_what;

  task automatic apb_check_read(int unsigned h, int unsigned word_addr, string what);
    while (check_req) @(check_req);
    check_write = 1'b0;
    check_hub   = h;
    check_addr  = word_addr;
    check_what  = what;
    check_req   = 1'b1;
    while (check_req) @(check_req);
  endtask

  task automatic apb_check_write(int unsigned h, int unsigned word_addr, logic [31:0] data,
                                 string what);
    while (check_req) @(check_req);
    check_write = 1'b1;
    check_hub   = h;
    check_addr  = word_addr;
    check_data  = data;
    check_what  = what;
    check_req   = 1'b1;
    while (check_req) @(check_req);
  endtask

  initial begin
    forever begin
      while (!check_req) @(check_req);
      if (check_write) apb_serve_check_write(check_hub, check_addr, check_data, check_what);
      else apb_serve_check_read(check_hub, check_addr, check_what);
      check_req = 1'b0;
    end
  end

  // apb read checked against the model, with one wait state
  task automatic apb_serve_check_read(int unsigned h, int unsigned word_addr, string what);
    logic [31:0] data;
    logic [31:0] expect_data;
    logic [31:0] mask;
    bit err;
    bit expect_err;
    int unsigned waits;
    expect_err = model_apb_read(h, 12'(word_addr << 2), expect_data, mask);
    apb_xfer(h, 1'b0, 12'(word_addr << 2), '0, data, err, waits);
    if (err !== expect_err || ((data ^ expect_data) & mask) != 0 || $isunknown(data & mask)) begin
      fail($sformatf(
           "hub %0d apb read %s (%03h): data %08h err %0d, expected %08h err %0d mask %08h",
           h,
           what,
           word_addr << 2,
           data,
           err,
           expect_data,
           expect_err,
           mask
           ));
    end
    if (waits != 1)
      fail($sformatf("hub %0d apb read %s: %0d wait states, expected 1", h, what, waits));
  endtask

  task automatic apb_serve_check_write(int unsigned h, int unsigned word_addr, logic [31:0] data,
                                       string what);
    logic [31:0] unused;
    bit err;
    bit expect_err;
    int unsigned waits;
    expect_err = model_apb_write(h, 12'(word_addr << 2), data);
    apb_xfer(h, 1'b1, 12'(word_addr << 2), data, unused, err, waits);
    if (err !== expect_err) begin
      fail($sformatf(
           "hub %0d apb write %s (%03h): err %0d, expected %0d",
           h,
           what,
           word_addr << 2,
           err,
           expect_err
           ));
    end
    if (waits != 1)
      fail($sformatf("hub %0d apb write %s: %0d wait states, expected 1", h, what, waits));
  endtask

  // packets

  word_t rx_flat[$];
  int unsigned rx_len[$];
  int unsigned rx_status[$];
  int unsigned rx_bad = 0;
  bit collector_on = 1'b0;

  // the tester keeps received packets in order; move them into the testbench
  initial begin
    word_t words[$];
    int unsigned status;
    bit got;
    while (!collector_on) @(collector_on);
    forever begin
      tester.get_packet(words, status, 64, got);
      if (got) begin
        foreach (words[i]) rx_flat.push_back(words[i]);
        rx_len.push_back(words.size());
        rx_status.push_back(status);
      end
    end
  end

  task automatic pop_rsp(output word_t words[$], output int unsigned status, output bit got,
                         input int unsigned timeout_cycles);
    int unsigned waited = 0;
    words = {};
    got = 1'b0;
    status = 0;
    while (rx_len.size() == 0 && waited < timeout_cycles) begin
      @(posedge clk_ref);
      waited++;
    end
    if (rx_len.size() == 0) return;
    status = rx_status.pop_front();
    for (int i = rx_len.pop_front(); i > 0; i--) words.push_back(rx_flat.pop_front());
    got = 1'b1;
  endtask

  task automatic send(word_t words[$], int unsigned mode = MODE_GOOD);
    tester.send_packet(words, mode);
  endtask

  function automatic string show(word_t words[$]);
    string text = "";
    foreach (words[i]) text = {text, $sformatf("%s%08h", (i == 0) ? "" : " ", words[i])};
    return text;
  endfunction

  function automatic void build_cmd(output word_t words[$], input int unsigned hop,
                                    int unsigned opcode, int unsigned seq, int unsigned arg,
                                    input word_t payload[$] = {});
    words = {cmd_header(hop, opcode, payload.size(), seq, arg)};
    foreach (payload[i]) words.push_back(payload[i]);
  endfunction

  function automatic void ping_cmd(output word_t words[$], input int unsigned hop,
                                   int unsigned seq);
    build_cmd(words, hop, OP_PING, seq, 0);
  endfunction

  function automatic void read_cmd(output word_t words[$], input int unsigned hop,
                                   int unsigned addr, int unsigned seq);
    build_cmd(words, hop, OP_REG_READ, seq, addr);
  endfunction

  function automatic void write_cmd(output word_t words[$], input int unsigned hop,
                                    int unsigned addr, logic [31:0] data, int unsigned seq);
    build_cmd(words, hop, OP_REG_WRITE, seq, addr, '{data});
  endfunction

  // payload mask of a register read, from the model
  function automatic logic [31:0] read_mask(word_t cmd[$]);
    int unsigned hub;
    int unsigned hop_in;
    bit no_route;
    logic [31:0] data;
    logic [31:0] mask;
    if (hdr_opcode(cmd[0]) != OP_REG_READ) return '1;
    model_route(hdr_hop(cmd[0]), hub, no_route, hop_in);
    if (no_route) return '1;
    void'(model_reg_read(hub, hdr_arg(cmd[0]) & 12'h3ff, data, mask));
    return mask;
  endfunction

  function automatic bit rsp_matches(word_t expect_words[$], word_t got[$], logic [31:0] mask,
                                     output string reason);
    reason = "";
    if (got.size() != expect_words.size()) begin
      reason = $sformatf("%0d words, expected %0d", got.size(), expect_words.size());
      return 1'b0;
    end
    foreach (got[i]) begin
      logic [31:0] m = (i == 1) ? mask : '1;
      if ($isunknown(got[i]) || ((got[i] ^ expect_words[i]) & m) != 0) begin
        reason = $sformatf("word %0d is %08h, expected %08h", i, got[i], expect_words[i]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // the model behind one serving process, for the same reason
  bit predict_req = 1'b0;
  word_t predict_cmd[$];
  bit predict_commit;
  int unsigned predict_hub;
  word_t predict_rsp[$];

  task automatic predict(word_t cmd[$], bit commit, output int unsigned hub, output word_t rsp[$]);
    while (predict_req) @(predict_req);
    predict_cmd = cmd;
    predict_commit = commit;
    predict_req = 1'b1;
    while (predict_req) @(predict_req);
    hub = predict_hub;
    rsp = predict_rsp;
  endtask

  initial begin
    forever begin
      while (!predict_req) @(predict_req);
      model_command(predict_cmd, predict_commit, predict_hub, predict_rsp);
      predict_req = 1'b0;
    end
  end

  bit expect_req = 1'b0;
  string expect_what;
  word_t expect_cmd_words[$];
  int unsigned expect_timeout;

  task automatic expect_cmd(string what, word_t cmd[$], int unsigned timeout_cycles = RSP_TIMEOUT);
    while (expect_req) @(expect_req);
    expect_what = what;
    expect_cmd_words = cmd;
    expect_timeout = timeout_cycles;
    expect_req = 1'b1;
    while (expect_req) @(expect_req);
  endtask

  initial begin
    forever begin
      while (!expect_req) @(expect_req);
      serve_expect_cmd(expect_what, expect_cmd_words, expect_timeout);
      expect_req = 1'b0;
    end
  end

  // one command, one response, checked against the model, which then commits it
  task automatic serve_expect_cmd(string what, word_t cmd[$], int unsigned timeout_cycles);
    word_t expect_words[$];
    word_t got_words[$];
    int unsigned hub;
    int unsigned status;
    bit got;
    string reason;
    logic [31:0] mask = read_mask(cmd);
    predict(cmd, 1'b0, hub, expect_words);
    send(cmd);
    pop_rsp(got_words, status, got, timeout_cycles);
    if (!got) begin
      fail($sformatf(
           "%s: no response to %s within %0d cycles, expected %s",
           what,
           show(
               cmd
           ),
           timeout_cycles,
           show(
               expect_words
           )
           ));
    end else if (status != ST_GOOD) begin
      fail($sformatf("%s: response %s arrived with status %0d", what, show(got_words), status));
    end else if (!rsp_matches(expect_words, got_words, mask, reason)) begin
      fail($sformatf(
           "%s: command %s got %s, expected %s (%s)",
           what,
           show(
               cmd
           ),
           show(
               got_words
           ),
           show(
               expect_words
           ),
           reason
           ));
    end
    predict(cmd, 1'b1, hub, expect_words);
  endtask

  // a command that must not be answered
  task automatic expect_silence(string what, word_t cmd[$], int unsigned mode,
                                int unsigned wait_cycles = QUIET_CYCLES);
    word_t got_words[$];
    int unsigned status;
    bit got;
    send(cmd, mode);
    pop_rsp(got_words, status, got, wait_cycles);
    if (got)
      fail($sformatf("%s: unexpected response %s (status %0d)", what, show(got_words), status));
  endtask

  task automatic expect_ping(int unsigned hop);
    word_t cmd[$];
    ping_cmd(cmd, hop, 8'h40 + hop);
    expect_cmd($sformatf("ping hop %0d", hop), cmd);
  endtask

  task automatic expect_read(int unsigned h, int unsigned addr, string what = "");
    word_t cmd[$];
    read_cmd(cmd, h, addr, $urandom_range(255));
    expect_cmd($sformatf("hub %0d read %s%03h", h, what, addr), cmd);
  endtask

  task automatic expect_write(int unsigned h, int unsigned addr, logic [31:0] data,
                              string what = "");
    word_t cmd[$];
    write_cmd(cmd, h, addr, data, model_seq_expected(h));
    expect_cmd($sformatf("hub %0d write %s%03h", h, what, addr), cmd);
  endtask

  // sequence state through apb, against the model
  task automatic check_seq_state(int unsigned h, string what);
    apb_check_read(h, REG_SEQ_STATE, {"SEQ_STATE ", what});
  endtask

  task automatic check_counters(int unsigned h, string what);
    apb_check_read(h, REG_UP_ERRORS, {"UP_ERRORS ", what});
    apb_check_read(h, REG_DN_ERRORS, {"DN_ERRORS ", what});
  endtask

  // o_irq follows enabled status bits
  task automatic check_irq(int unsigned h);
    logic [31:0] status;
    logic [31:0] enable;
    bit err;
    apb_read(h, REG_IRQ_STATUS, status, err);
    apb_read(h, REG_IRQ_ENABLE, enable, err);
    hub_edge(h);
    if (irq[h] !== |(status[4:0] & enable[4:0])) begin
      fail($sformatf(
           "hub %0d: o_irq %b with IRQ_STATUS %02h and IRQ_ENABLE %02h",
           h,
           irq[h],
           status[4:0],
           enable[4:0]
           ));
    end
  endtask

  // bring-up

  function automatic void model_setup();
    model_init(NUM_HUBS);
    model_config(0, HUB0_ID, HUB0_MEMS, HUB0_ADDR_W, COL_BITS, HUB0_SEGS);
    model_config(1, HUB1_ID, HUB1_MEMS, HUB1_ADDR_W, COL_BITS, HUB1_SEGS);
    model_config(2, HUB2_ID, HUB2_MEMS, HUB2_ADDR_W, COL_BITS, HUB2_SEGS);
    foreach (HUB0_WORDS[m]) model_set_mem_words(0, m, HUB0_WORDS[m]);
    foreach (HUB1_WORDS[m]) model_set_mem_words(1, m, HUB1_WORDS[m]);
    foreach (HUB2_WORDS[m]) model_set_mem_words(2, m, HUB2_WORDS[m]);
    for (int h = 0; h < NUM_HUBS; h++) model_reset(h);
  endfunction

  function automatic logic [31:0] rest_link_status(int unsigned h);
    return (h == LAST_HUB) ? LINK_STATUS_LAST : LINK_STATUS_MID;
  endfunction

  function automatic void model_links_up(int unsigned h);
    model_set_links(h, 1'b1, 1'b1, h != LAST_HUB, h != LAST_HUB);
  endfunction

  // poll LINK_STATUS through apb until it shows the trained value
  task automatic wait_hub_links(int unsigned h, int unsigned timeout_cycles, output bit ok,
                                output longint unsigned at_cycle);
    logic [31:0] data;
    bit err;
    longint unsigned start = ref_cycle;
    ok = 1'b0;
    while (ref_cycle - start < timeout_cycles) begin
      apb_read(h, REG_LINK_STATUS, data, err);
      if (data === rest_link_status(h) && !err) begin
        ok = 1'b1;
        break;
      end
    end
    at_cycle = ref_cycle;
    if (!ok) begin
      fail($sformatf(
           "hub %0d: LINK_STATUS %08h after %0d cycles, expected %08h",
           h,
           data,
           timeout_cycles,
           rest_link_status(
               h
           )
           ));
    end
  endtask

  longint unsigned trained_cycle[NUM_HUBS];
  longint unsigned tester_up_cycle;

  // the segment models act on the pins at the first clock edge of reset, which the hub drives low
  // only after that edge, so they start from zero once every hub holds its pins low
  function automatic void segments_power_up();
    segments0.clear();
    segments1.clear();
    segments2.clear();
  endfunction

  task automatic bring_up();
    bit up;
    bit ok;
    model_setup();
    ref_cycles(RESET_CYCLES);
    segments_power_up();
    fork
      drive_reset(0, 1'b1);
      drive_reset(1, 1'b1);
      drive_reset(2, 1'b1);
    join
    collector_on = 1'b1;
    tester.wait_link_up(LINK_TIMEOUT, up);
    tester_up_cycle = ref_cycle;
    if (!up) fail("tester link not up after reset");
    for (int h = 0; h < NUM_HUBS; h++) begin
      wait_hub_links(h, LINK_TIMEOUT, ok, trained_cycle[h]);
      model_links_up(h);
    end
  endtask

  // reset one hub alone and keep the model in step; the neighbours see errors on that link
  task automatic reset_hub(int unsigned h, int unsigned cycles);
    reset_hub_begin(h);
    repeat (cycles) hub_edge(h);
    reset_hub_end(h);
  endtask

  task automatic reset_hub_begin(int unsigned h);
    drive_reset(h, 1'b0);
    model_set_links(h, 1'b0, 1'b0, 1'b0, 1'b0);
    if (h > 0) begin
      model_set_dn_link(h - 1, 1'b0, 1'b0);
      model_counters_unknown(h - 1);
    end
    if (h < LAST_HUB) begin
      model_set_up_link(h + 1, 1'b0, 1'b0);
      model_counters_unknown(h + 1);
    end
  endtask

  task automatic reset_hub_end(int unsigned h);
    drive_reset(h, 1'b1);
    model_reset(h);
  endtask

  // the neighbours of a hub in reset drop their links to it and answer for it with NO_ROUTE
  task automatic check_while_in_reset(int unsigned h);
    word_t cmd[$];
    if (h > 0) apb_check_read(h - 1, REG_LINK_STATUS, "LINK_STATUS of the hub before one in reset");
    if (h < LAST_HUB)
      apb_check_read(h + 1, REG_LINK_STATUS, "LINK_STATUS of the hub after one in reset");
    if (h == 0) begin
      if (tester.link_up()) fail("tester link still up with hub 0 in reset");
    end else begin
      for (int hop = h; hop < NUM_HUBS; hop++) begin
        ping_cmd(cmd, hop, 8'ha0 + hop);
        expect_cmd($sformatf("ping hop %0d with hub %0d in reset", hop, h), cmd);
      end
    end
  endtask

  // every link touching hub h trained again
  task automatic wait_links_after_reset(int unsigned h, output bit ok);
    bit up;
    bit hub_ok;
    longint unsigned at;
    ok = 1'b1;
    if (h == 0) begin
      tester.wait_link_up(LINK_TIMEOUT, up);
      if (!up) begin
        fail("tester link not up again after the hub 0 reset");
        ok = 1'b0;
      end
    end
    for (int k = (h == 0) ? 0 : h - 1; k <= h + 1 && k < NUM_HUBS; k++) begin
      wait_hub_links(k, LINK_TIMEOUT, hub_ok, at);
      if (!hub_ok) ok = 1'b0;
      model_links_up(k);
    end
  endtask

  // tests

  task automatic test_link_train();
    logic [31:0] data;
    bit err;
    note($sformatf("tester link up at cycle %0d", tester_up_cycle));
    for (int h = 0; h < NUM_HUBS; h++) begin
      note($sformatf("hub %0d links trained by cycle %0d", h, trained_cycle[h]));
      apb_check_read(h, REG_LINK_STATUS, "LINK_STATUS");
      check_counters(h, "after training");
      apb_check_read(h, REG_IRQ_STATUS, "IRQ_STATUS after training");
      check_seq_state(h, "after reset");
    end
    // credits at rest and quiet lines for a while
    ref_cycles(4 * 1024);
    for (int h = 0; h < NUM_HUBS; h++) begin
      apb_check_read(h, REG_LINK_STATUS, "LINK_STATUS after 4096 cycles");
      check_counters(h, "after 4096 idle cycles");
    end
    if (tester.n_frame_errors != 0 || tester.n_crc_errors != 0) begin
      fail($sformatf(
           "tester counted %0d framing and %0d crc errors on an idle link",
           tester.n_frame_errors,
           tester.n_crc_errors
           ));
    end
    for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
  endtask

  task automatic test_ping();
    word_t cmd[$];
    for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
    for (int h = 0; h < NUM_HUBS; h++) begin
      // echoed sequence numbers, wrong lengths and undefined opcodes
      ping_cmd(cmd, h, 8'hff);
      expect_cmd($sformatf("hub %0d ping seq ff", h), cmd);
      build_cmd(cmd, h, OP_PING, 8'h12, 0, '{32'hdead_beef});
      expect_cmd($sformatf("hub %0d ping with a payload", h), cmd);
      for (int op = 6; op < 16; op += 3) begin
        build_cmd(cmd, h, op, 8'h30 + op, 12'habc);
        expect_cmd($sformatf("hub %0d opcode %0d", h, op), cmd);
      end
      check_seq_state(h, "after idempotent commands");
    end
  endtask

  task automatic test_reg_read();
    int unsigned unmapped[] = '{
        12'h002,
        12'h003,
        12'h009,
        12'h00a,
        12'h00b,
        12'h00e,
        12'h00f,
        12'h013,
        12'h017,
        12'h040,
        12'h100,
        12'h3ff
    };
    int unsigned mems[NUM_HUBS] = '{HUB0_MEMS, HUB1_MEMS, HUB2_MEMS};
    word_t cmd[$];
    for (int h = 0; h < NUM_HUBS; h++) begin
      expect_read(h, REG_ID, "ID ");
      expect_read(h, REG_PARAM, "PARAM ");
      expect_read(h, REG_LINK_STATUS, "LINK_STATUS ");
      expect_read(h, REG_LINK_CTRL, "LINK_CTRL ");
      expect_read(h, REG_UP_ERRORS, "UP_ERRORS ");
      expect_read(h, REG_DN_ERRORS, "DN_ERRORS ");
      expect_read(h, REG_SEQ_STATE, "SEQ_STATE ");
      expect_read(h, REG_IRQ_STATUS, "IRQ_STATUS ");
      expect_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE ");
      expect_read(h, REG_BOOT_CTRL, "BOOT_CTRL ");
      expect_read(h, REG_SEQ_STATUS, "SEQ_STATUS ");
      expect_read(h, REG_MARCH_LEN, "MARCH_LEN ");
      for (int e = 0; e < 8; e++) expect_read(h, REG_MARCH_ELEM0 + e, "MARCH_ELEM ");
      expect_read(h, REG_LIVE0, "LIVE ");
      expect_read(h, REG_LIVE0 + mems[h] - 1, "LIVE ");
      expect_read(h, REG_RECORD0 + mems[h] - 1, "RECORD ");
      if (mems[h] < 16) begin
        expect_read(h, REG_LIVE0 + mems[h], "LIVE past NUM_MEMS ");
        expect_read(h, REG_RECORD0 + mems[h], "RECORD past NUM_MEMS ");
      end
      foreach (unmapped[i]) expect_read(h, unmapped[i], "unmapped ");
      read_cmd(cmd, h, 12'h400 | REG_ID, 8'h77);
      expect_cmd($sformatf("hub %0d read with argument bit 10", h), cmd);
      read_cmd(cmd, h, 12'h800 | REG_PARAM, 8'h78);
      expect_cmd($sformatf("hub %0d read with argument bit 11", h), cmd);
      build_cmd(cmd, h, OP_REG_READ, 8'h79, REG_ID, '{32'h0});
      expect_cmd($sformatf("hub %0d read with a payload", h), cmd);
      // the same registers through apb, once the last answer's credits are back
      ref_cycles(256);
      apb_check_read(h, REG_ID, "ID");
      apb_check_read(h, REG_PARAM, "PARAM");
      apb_check_read(h, REG_LINK_STATUS, "LINK_STATUS");
      apb_check_read(h, REG_BOOT_CTRL, "BOOT_CTRL");
      apb_check_read(h, REG_MARCH_ELEM0 + 3, "MARCH_ELEM3");
      apb_check_read(h, REG_SEQ_STATUS, "SEQ_STATUS");
      apb_check_read(h, 12'h002, "unmapped 002");
      apb_check_read(h, REG_LIVE0 + mems[h], "LIVE past NUM_MEMS");
      apb_check_read(h, 12'h3ff, "unmapped 3ff");
    end
  endtask

  task automatic test_reg_write();
    int unsigned mems[NUM_HUBS] = '{HUB0_MEMS, HUB1_MEMS, HUB2_MEMS};
    word_t cmd[$];
    for (int h = 0; h < NUM_HUBS; h++) begin
      expect_write(h, REG_IRQ_ENABLE, 32'hffff_ff15, "IRQ_ENABLE ");
      expect_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE ");
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE");
      check_irq(h);
      expect_write(h, REG_MARCH_ELEM0 + 3, 32'hffff_f7ff, "MARCH_ELEM3 ");
      expect_write(h, REG_MARCH_ELEM0 + 7, 32'h0000_02ab, "MARCH_ELEM7 ");
      expect_read(h, REG_MARCH_ELEM0 + 3, "MARCH_ELEM3 ");
      expect_read(h, REG_MARCH_ELEM0 + 7, "MARCH_ELEM7 ");
      apb_check_read(h, REG_MARCH_ELEM0 + 7, "MARCH_ELEM7");
      expect_write(h, REG_MARCH_LEN, 32'h0000_0003, "MARCH_LEN ");
      expect_read(h, REG_MARCH_LEN, "MARCH_LEN ");
      expect_write(h, REG_BOOT_CTRL, 32'hffff_ffff, "BOOT_CTRL ");
      expect_read(h, REG_BOOT_CTRL, "BOOT_CTRL ");
      expect_write(h, REG_RECORD0 + mems[h] - 1, 32'hffff_fffb, "RECORD ");
      expect_read(h, REG_RECORD0 + mems[h] - 1, "RECORD ");
      expect_write(h, REG_IRQ_STATUS, 32'h0000_001f, "IRQ_STATUS ");
      expect_read(h, REG_IRQ_STATUS, "IRQ_STATUS ");
      // read-only and unmapped words are executed with BAD_ADDR and advance the sequence
      expect_write(h, REG_ID, 32'h0, "ID ");
      expect_write(h, REG_SEQ_STATE, 32'h0, "SEQ_STATE ");
      expect_write(h, REG_LIVE0, 32'h0, "LIVE ");
      expect_write(h, 12'h00e, 32'h0, "unmapped ");
      if (mems[h] < 16) expect_write(h, REG_RECORD0 + mems[h], 32'h1, "RECORD past NUM_MEMS ");
      write_cmd(cmd, h, 12'h400 | REG_IRQ_ENABLE, 32'h0, model_seq_expected(h));
      expect_cmd($sformatf("hub %0d write with argument bit 10", h), cmd);
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE after a write with argument bit 10");
      check_seq_state(h, "after writes");
      // downstream stop bit with counter clear; clear reads back as zero
      expect_write(h, REG_LINK_CTRL, 32'h0000_0102, "LINK_CTRL downstream stop ");
      expect_read(h, REG_LINK_CTRL, "LINK_CTRL ");
      expect_write(h, REG_LINK_CTRL, 32'h0000_0000, "LINK_CTRL ");
      expect_read(h, REG_LINK_CTRL, "LINK_CTRL ");
    end

    // upstream stop on hub 1 halts commands past hub 0; apb clears it
    begin
      word_t got_words[$];
      int unsigned status;
      bit got;
      bit err;
      expect_write(1, REG_LINK_CTRL, 32'h1, "LINK_CTRL upstream stop ");
      apb_check_read(1, REG_LINK_CTRL, "LINK_CTRL upstream stop");
      ping_cmd(cmd, 1, 8'h5a);
      send(cmd);
      pop_rsp(got_words, status, got, 3 * 1024);
      if (got)
        fail($sformatf(
             "ping of hub 1 answered while its upstream stop bit is set: %s", show(got_words)));
      apb_check_write(1, REG_LINK_CTRL, 32'h0, "LINK_CTRL clear upstream stop");
      pop_rsp(got_words, status, got, RSP_TIMEOUT);
      if (!got) fail("ping of hub 1 not answered after the upstream stop bit was cleared");
      expect_ping(2);
      // upstream stop on hub 0 stops the tester
      expect_write(0, REG_LINK_CTRL, 32'h1, "LINK_CTRL upstream stop ");
      ref_cycles(512);
      if (mon_rsp.n_xoff == 0) fail("hub 0 sent no XOFF with its upstream stop bit set");
      ping_cmd(cmd, 0, 8'h5b);
      send(cmd);
      pop_rsp(got_words, status, got, 3 * 1024);
      if (got) fail("ping of hub 0 answered while its upstream stop bit is set");
      apb_check_write(0, REG_LINK_CTRL, 32'h0, "LINK_CTRL clear upstream stop");
      pop_rsp(got_words, status, got, RSP_TIMEOUT);
      if (!got) fail("ping of hub 0 not answered after the upstream stop bit was cleared");
      if (mon_rsp.n_xon == 0) fail("hub 0 sent no XON after its upstream stop bit was cleared");
    end
    for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
  endtask

  task automatic test_hop_past_end();
    word_t cmd[$];
    for (int hop = NUM_HUBS; hop < 16; hop++) begin
      ping_cmd(cmd, hop, hop);
      expect_cmd($sformatf("ping hop %0d", hop), cmd);
    end
    write_cmd(cmd, NUM_HUBS, REG_IRQ_ENABLE, 32'h1f, model_seq_expected(LAST_HUB));
    expect_cmd("write with hop 3", cmd);
    build_cmd(cmd, 9, 4'hf, 8'h01, 12'h123);
    expect_cmd("undefined opcode with hop 9", cmd);
    build_cmd(cmd, 4, OP_REG_READ, 8'h02, REG_ID, '{32'h1, 32'h2});
    expect_cmd("read with a wrong length and hop 4", cmd);
    check_seq_state(LAST_HUB, "after a write past the last hub");
    apb_check_read(LAST_HUB, REG_IRQ_ENABLE, "IRQ_ENABLE after a write past the last hub");
    for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
  endtask

  task automatic test_bad_crc();
    word_t cmd[$];
    // local packet
    write_cmd(cmd, 0, REG_IRQ_ENABLE, 32'h3, model_seq_expected(0));
    expect_silence("bad crc to hub 0", cmd, MODE_BAD_CRC);
    model_count(0, PORT_UP, 0);
    apb_check_read(0, REG_IRQ_ENABLE, "IRQ_ENABLE after a bad crc");
    check_seq_state(0, "after a bad crc");
    check_counters(0, "after a bad crc");
    apb_check_read(0, REG_IRQ_STATUS, "IRQ_STATUS after a bad crc");
    expect_cmd("retry of the bad crc write", cmd);
    apb_check_read(0, REG_IRQ_ENABLE, "IRQ_ENABLE after the retry");

    // forwarded once: crc error at hub 0, stomped at hub 1
    write_cmd(cmd, 1, REG_IRQ_ENABLE, 32'h5, model_seq_expected(1));
    expect_silence("bad crc to hub 1", cmd, MODE_BAD_CRC);
    model_count(0, PORT_UP, 0);
    model_count(1, PORT_UP, 1);
    for (int h = 0; h < 2; h++) check_counters(h, "after a bad crc to hub 1");
    apb_check_read(1, REG_IRQ_ENABLE, "IRQ_ENABLE after a bad crc");
    check_seq_state(1, "after a bad crc");
    expect_cmd("retry of the bad crc write to hub 1", cmd);

    // forwarded twice: stomped at hubs 1 and 2
    write_cmd(cmd, 2, REG_IRQ_ENABLE, 32'h6, model_seq_expected(2));
    expect_silence("bad crc to hub 2", cmd, MODE_BAD_CRC);
    model_count(0, PORT_UP, 0);
    model_count(1, PORT_UP, 1);
    model_count(2, PORT_UP, 1);
    for (int h = 0; h < NUM_HUBS; h++) check_counters(h, "after a bad crc to hub 2");
    check_seq_state(2, "after a bad crc");
    expect_cmd("retry of the bad crc write to hub 2", cmd);

    // stomped by the tester
    write_cmd(cmd, 0, REG_IRQ_ENABLE, 32'h9, model_seq_expected(0));
    expect_silence("stomped packet to hub 0", cmd, MODE_STOMP);
    model_count(0, PORT_UP, 1);
    check_counters(0, "after a stomped packet");
    expect_cmd("retry of the stomped write", cmd);

    // counter clear
    expect_write(0, REG_LINK_CTRL, 32'h100, "LINK_CTRL counter clear ");
    check_counters(0, "after counter clear");
    for (int h = 0; h < NUM_HUBS; h++) begin
      apb_check_read(h, REG_IRQ_STATUS, "IRQ_STATUS with a link error");
      expect_write(h, REG_IRQ_ENABLE, 32'h10, "IRQ_ENABLE ");
      check_irq(h);
      expect_write(h, REG_IRQ_STATUS, 32'h10, "IRQ_STATUS clear ");
      check_irq(h);
    end
  endtask

  task automatic test_abort();
    word_t cmd[$];
    for (int h = 0; h < NUM_HUBS; h++) begin
      write_cmd(cmd, h, REG_IRQ_ENABLE, 32'h11 + h, model_seq_expected(h));
      expect_silence($sformatf("abort to hub %0d", h), cmd, MODE_ABORT);
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE after an abort");
      check_seq_state(h, "after an abort");
      for (int k = 0; k <= h; k++) check_counters(k, "after an abort");
      expect_cmd($sformatf("retry of the aborted write to hub %0d", h), cmd);
      build_cmd(cmd, h, OP_PING, 8'h21, 0);
      expect_silence($sformatf("aborted ping to hub %0d", h), cmd, MODE_ABORT);
      expect_ping(h);
    end
  endtask

  task automatic test_seq_retry();
    word_t cmd[$];
    word_t retry[$];
    bit err;
    for (int h = 0; h < NUM_HUBS; h++) begin
      seq_t e = model_seq_expected(h);
      write_cmd(retry, h, REG_IRQ_ENABLE, 32'h0a, e);
      expect_cmd($sformatf("hub %0d write seq %0d", h, e), retry);
      apb_check_write(h, REG_IRQ_ENABLE, 32'h05, "IRQ_ENABLE between write and retry");
      expect_cmd($sformatf("hub %0d retry seq %0d", h, e), retry);
      expect_cmd($sformatf("hub %0d second retry seq %0d", h, e), retry);
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE after retries (not executed again)");
      write_cmd(cmd, h, REG_IRQ_ENABLE, 32'h1f, e + 8'd3);
      expect_cmd($sformatf("hub %0d write seq E+2", h), cmd);
      write_cmd(cmd, h, REG_IRQ_ENABLE, 32'h1f, e - 8'd1);
      expect_cmd($sformatf("hub %0d write seq E-2", h), cmd);
      build_cmd(cmd, h, OP_REG_WRITE, e + 8'd1, REG_IRQ_ENABLE, '{32'h1f, 32'h1f});
      expect_cmd($sformatf("hub %0d write with two payload flits", h), cmd);
      expect_cmd($sformatf("hub %0d retry after rejected commands", h), retry);
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE after rejected writes");
      check_seq_state(h, "after rejected writes");
      // a write that executes with BAD_ADDR is cached like any other
      write_cmd(cmd, h, REG_PARAM, 32'h1, model_seq_expected(h));
      expect_cmd($sformatf("hub %0d write to PARAM", h), cmd);
      expect_cmd($sformatf("hub %0d retry of the write to PARAM", h), cmd);
      expect_cmd($sformatf("hub %0d old retry", h), retry);
      expect_write(h, REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE ");
      check_seq_state(h, "at the end");
    end
  endtask

  task automatic test_seq_reset();
    word_t cmd[$];
    bit ok;
    for (int h = 0; h < NUM_HUBS; h++) begin
      write_cmd(cmd, h, REG_IRQ_ENABLE, 32'h0c, model_seq_expected(h));
      expect_cmd($sformatf("hub %0d write before reset", h), cmd);
      expect_write(h, REG_IRQ_ENABLE, 32'h03, "IRQ_ENABLE ");
      write_cmd(cmd, h, REG_IRQ_ENABLE, 32'h03, model_seq_last(h));
      reset_hub(h, NEIGHBOUR_RESET_CYCLES);
      wait_links_after_reset(h, ok);
      check_seq_state(h, "after reset");
      expect_cmd($sformatf("hub %0d retry across its reset (SEQ_ERR, expected 0)", h), cmd);
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE after reset and retry");
      write_cmd(cmd, h, REG_IRQ_ENABLE, 32'h03, 0);
      expect_cmd($sformatf("hub %0d write seq 0 after reset", h), cmd);
      expect_cmd($sformatf("hub %0d retry seq 0 after reset", h), cmd);
      check_seq_state(h, "after the first write after reset");
    end
  endtask

  // pipelined writes through the wrap of the sequence number
  task automatic test_seq_wrap();
    localparam int unsigned HUB = 1;
    localparam int unsigned WINDOW = 3;
    int unsigned total = 260;
    int unsigned sent = 0;
    int unsigned received = 0;
    word_t expect_words[$];
    word_t expect_flat[$];
    word_t got_words[$];
    word_t cmd[$];
    int unsigned status;
    int unsigned hub;
    bit got;
    bit ok;
    string reason;
    while (received < total && !failed) begin
      // stop at the wrap until the retry across it has been tried
      while (sent < total && sent - received < WINDOW && (sent != 256 || received >= 256)) begin
        write_cmd(cmd, HUB, REG_MARCH_ELEM0 + sent % 8, 32'(sent), model_seq_expected(HUB));
        predict(cmd, 1'b1, hub, expect_words);
        expect_flat.push_back(expect_words[0]);
        send(cmd);
        sent++;
      end
      pop_rsp(got_words, status, got, RSP_TIMEOUT);
      if (!got) begin
        fail($sformatf("write %0d of %0d: no response", received, total));
        break;
      end
      expect_words = {expect_flat.pop_front()};
      if (status != ST_GOOD || !rsp_matches(expect_words, got_words, '1, reason)) begin
        fail($sformatf(
             "write %0d: got %s status %0d, expected %s",
             received,
             show(
                 got_words
             ),
             status,
             show(
                 expect_words
             )
             ));
      end
      received++;
      // at the wrap, E skips 0 and a retry of 255 is still a retry
      if (received == 256 && !failed) begin
        check_seq_state(HUB, "after 256 writes");
        write_cmd(cmd, HUB, REG_MARCH_ELEM0 + 255 % 8, 32'd255, 8'd255);
        expect_cmd("retry of seq 255 with E = 1", cmd);
        write_cmd(cmd, HUB, REG_MARCH_ELEM0, 32'd0, 8'd0);
        expect_cmd("seq 0 after the wrap (SEQ_ERR)", cmd);
      end
    end
    check_seq_state(HUB, "after the wrap");
    write_cmd(cmd, HUB, REG_MARCH_ELEM0, 32'h0, model_seq_last(HUB));
    expect_cmd("retry of the last write after the wrap", cmd);
    write_cmd(cmd, HUB, REG_MARCH_ELEM0, 32'h0, 8'd255);
    expect_cmd("seq 255 after the wrap (SEQ_ERR)", cmd);
    for (int e = 0; e < 8; e++)
      apb_check_read(HUB, REG_MARCH_ELEM0 + e, "MARCH_ELEM after the wrap");
    // hub reset at a wrapped sequence: the retry gets SEQ_ERR with 0
    write_cmd(cmd, HUB, REG_MARCH_ELEM0, 32'h0, model_seq_last(HUB));
    reset_hub(HUB, NEIGHBOUR_RESET_CYCLES);
    wait_links_after_reset(HUB, ok);
    expect_cmd("retry across the reset after the wrap", cmd);
    check_seq_state(HUB, "after reset");
  endtask

  // commands to every hub with the tester's receive side held, then released
  task automatic burst(int unsigned per_hub, int unsigned hold_cycles, bit use_stop,
                       output int unsigned order[$]);
    word_t expect_flat[NUM_HUBS][$];
    int unsigned expect_len[NUM_HUBS][$];
    word_t cmd[$];
    word_t expect_words[$];
    word_t got_words[$];
    int unsigned status;
    int unsigned hub;
    int unsigned total = per_hub * NUM_HUBS;
    int unsigned starts_stopped = 0;
    bit got;
    string reason;
    order = {};
    if (use_stop) begin
      // XOFF reaches hub 0 within a symbol and its decode
      tester.set_stop(1'b1);
      ref_cycles(300);
      starts_stopped = mon_rsp.n_start;
    end else begin
      tester.set_hold(1'b1);
    end
    for (int i = 0; i < per_hub; i++) begin
      for (int h = NUM_HUBS - 1; h >= 0; h--) begin
        if ((i + h) % 3 == 0) ping_cmd(cmd, h, 8'(16 * h + i));
        else if ((i + h) % 3 == 1) read_cmd(cmd, h, REG_MARCH_ELEM0 + i % 8, 8'(16 * h + i));
        else write_cmd(cmd, h, REG_MARCH_ELEM0 + i % 8, 32'(100 * h + i), model_seq_expected(h));
        predict(cmd, 1'b1, hub, expect_words);
        foreach (expect_words[k]) expect_flat[h].push_back(expect_words[k]);
        expect_len[h].push_back(expect_words.size());
        send(cmd);
      end
    end
    // commands wait on held responses, so the sends cannot all finish before the release
    ref_cycles(hold_cycles);
    if (use_stop) begin
      if (mon_rsp.n_start != starts_stopped) begin
        fail($sformatf(
             "hub 0 started %0d responses while the tester sent XOFF",
             mon_rsp.n_start - starts_stopped
             ));
      end
      tester.set_stop(1'b0);
    end else begin
      tester.set_hold(1'b0);
    end
    for (int n = 0; n < total; n++) begin
      int unsigned from;
      pop_rsp(got_words, status, got, RSP_TIMEOUT);
      if (!got) begin
        fail($sformatf("burst: %0d of %0d responses arrived", n, total));
        break;
      end
      from = NUM_HUBS;
      for (int h = 0; h < NUM_HUBS; h++) begin
        if (got_words.size() > 0 && got_words[0][31:28] == model_pkg_hub_id(h)) from = h;
      end
      if (status != ST_GOOD || from == NUM_HUBS || expect_len[from].size() == 0) begin
        fail($sformatf("burst: unexpected response %s status %0d", show(got_words), status));
        continue;
      end
      order.push_back(from);
      expect_words = {};
      for (int k = expect_len[from].pop_front(); k > 0; k--) begin
        expect_words.push_back(expect_flat[from].pop_front());
      end
      if (!rsp_matches(expect_words, got_words, '1, reason)) begin
        fail($sformatf(
             "burst: hub %0d response out of order or wrong: got %s, expected %s",
             from,
             show(
                 got_words
             ),
             show(
                 expect_words
             )
             ));
      end
    end
    pop_rsp(got_words, status, got, 2048);
    if (got) fail($sformatf("burst: extra response %s", show(got_words)));
  endtask

  function automatic logic [3:0] model_pkg_hub_id(int unsigned h);
    return cfg_hub_id[h];
  endfunction

  function automatic string show_order(int unsigned order[$]);
    string text = "";
    foreach (order[i]) text = {text, $sformatf("%0d", order[i])};
    return text;
  endfunction

  task automatic test_merge();
    int unsigned order[$];
    burst(6, 4096, 1'b0, order);
    note($sformatf("arrival order by hub: %s", show_order(order)));
    for (int h = 0; h < NUM_HUBS; h++) check_seq_state(h, "after the burst");
    burst(6, 0, 1'b0, order);
    note($sformatf("arrival order by hub without hold: %s", show_order(order)));
    for (int h = 0; h < NUM_HUBS; h++) check_seq_state(h, "after the second burst");
  endtask

  task automatic test_hold();
    int unsigned order[$];
    burst(4, 8192, 1'b0, order);
    note($sformatf("arrival order by hub: %s", show_order(order)));
    for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
  endtask

  task automatic test_xoff_tester();
    int unsigned order[$];
    int unsigned xoff_before = mon_cmd.n_xoff;
    burst(4, 3000, 1'b1, order);
    note($sformatf(
         "arrival order by hub: %s, XOFF sent %0d", show_order(order), mon_cmd.n_xoff - xoff_before
         ));
    if (mon_cmd.n_xoff - xoff_before < 5) begin
      fail($sformatf("tester sent %0d XOFF symbols in 3000 cycles", mon_cmd.n_xoff - xoff_before));
    end
    for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
  endtask

  // expected answers in any order across hubs, in order per hub
  word_t outstanding_flat[$];
  int unsigned outstanding_len[$];

  task automatic expect_any(word_t cmd[$]);
    word_t expect_words[$];
    int unsigned hub;
    predict(cmd, 1'b1, hub, expect_words);
    foreach (expect_words[i]) outstanding_flat.push_back(expect_words[i]);
    outstanding_len.push_back(expect_words.size());
  endtask

  // take one response off the outstanding list; 0 when none arrived
  task automatic collect_any(string what, int unsigned timeout_cycles, output bit got);
    word_t got_words[$];
    int unsigned status;
    int unsigned offset = 0;
    string reason;
    pop_rsp(got_words, status, got, timeout_cycles);
    if (!got) return;
    foreach (outstanding_len[i]) begin
      word_t candidate[$];
      for (int k = 0; k < outstanding_len[i]; k++) candidate.push_back(outstanding_flat[offset+k]);
      if (status == ST_GOOD && rsp_matches(candidate, got_words, '1, reason)) begin
        for (int k = 0; k < outstanding_len[i]; k++) outstanding_flat.delete(offset);
        outstanding_len.delete(i);
        return;
      end
      offset += outstanding_len[i];
    end
    fail($sformatf("%s: unexpected response %s (status %0d)", what, show(got_words), status));
  endtask

  // hub 0 stops hub 1's responses while hub 1 is answering, then clears the stop
  task automatic test_xoff_dn();
    word_t cmd[$];
    bit got;
    int unsigned delays[] = '{0, 400, 800, 1600};
    int unsigned hits = 0;
    foreach (delays[d]) begin
      string what = $sformatf("xoff_dn delay %0d", delays[d]);
      ping_cmd(cmd, 1, 8'h60 + d);
      expect_any(cmd);
      send(cmd);
      ref_cycles(delays[d]);
      write_cmd(cmd, 0, REG_LINK_CTRL, 32'h2, model_seq_expected(0));
      expect_any(cmd);
      xoff_in_packet = 1'b0;
      xoff_probe = 1'b1;
      send(cmd);
      // the stop answer comes; hub 1's ping answer only if it had started
      for (int n = 0; n < 2 && outstanding_len.size() > 0; n++) begin
        collect_any(what, (n == 0) ? RSP_TIMEOUT : 2048, got);
        if (!got && n == 0) fail($sformatf("%s: no answer to the stop write", what));
      end
      if (xoff_probe) fail($sformatf("%s: hub 0 sent no XOFF toward hub 1", what));
      xoff_probe = 1'b0;
      if (xoff_in_packet) hits++;
      note($sformatf(
           "%s: XOFF met hub 1 %s", what, xoff_in_packet ? "sending an answer" : "between answers"
           ));
      // hub 1 is stopped toward hub 0; its next answer waits
      read_cmd(cmd, 1, REG_ID, 8'h70 + d);
      expect_any(cmd);
      send(cmd);
      ref_cycles(3000);
      if (outstanding_len.size() < 1 || rx_len.size() != 0) begin
        fail($sformatf("%s: hub 1 answered while hub 0 held its downstream stop", what));
      end
      // the clearing write passes hub 0's merge, then hub 1's answers follow
      write_cmd(cmd, 0, REG_LINK_CTRL, 32'h0, model_seq_expected(0));
      expect_any(cmd);
      send(cmd);
      while (outstanding_len.size() > 0 && !failed) begin
        collect_any(what, RSP_TIMEOUT, got);
        if (!got)
          fail($sformatf(
               "%s: %0d answers missing after the stop was cleared", what, outstanding_len.size()));
      end
      outstanding_flat.delete();
      outstanding_len.delete();
    end
    if (hits == 0) fail("no XOFF met hub 1 in the middle of an answer");
    for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
    apb_check_read(0, REG_LINK_CTRL, "LINK_CTRL at the end");
  endtask

  // mid-traffic reset of one hub; each command is retried until an acceptable answer
  task automatic test_reset_hub(int unsigned target);
    localparam int unsigned ROUNDS = 8;
    word_t cmd[NUM_HUBS][$];
    bit pending[NUM_HUBS];
    bit executed[NUM_HUBS];
    int unsigned attempts[NUM_HUBS];
    word_t got_words[$];
    word_t expect_words[$];
    int unsigned status;
    int unsigned hub;
    int unsigned no_routes = 0;
    int unsigned lost = 0;
    int unsigned bad_rx = 0;
    bit got;
    bit ok;
    bit reset_done = 1'b0;
    string reason;
    for (int h = 0; h < NUM_HUBS; h++) expect_write(h, REG_IRQ_ENABLE, 32'h1b, "IRQ_ENABLE ");

    for (int round = 0; round < ROUNDS && !failed; round++) begin
      // new commands for hubs that answered; idempotent ones toward the reset hub
      for (int h = 0; h < NUM_HUBS; h++) begin
        if (!pending[h]) begin
          if (h == target || (round % 2) == 0)
            read_cmd(cmd[h], h, REG_MARCH_ELEM0 + round % 8, round);
          else write_cmd(cmd[h], h, REG_MARCH_ELEM0 + round % 8, 32'(round), model_seq_expected(h));
          pending[h]  = 1'b1;
          executed[h] = 1'b0;
          attempts[h] = 0;
        end
      end
      for (int h = NUM_HUBS - 1; h >= 0; h--) begin
        send(cmd[h]);
        attempts[h]++;
      end
      fork
        if (round == 2) begin
          ref_cycles(600 + 137 * target);
          reset_hub(target, NEIGHBOUR_RESET_CYCLES);
          // predict the normal route; NO_ROUTE and loss are the accepted alternatives
          for (int h = 0; h < NUM_HUBS; h++) model_links_up(h);
          reset_done = 1'b1;
        end
      join_none
      // collect until every hub answered or the round times out
      for (int n = 0; n < 3 * NUM_HUBS; n++) begin
        bit any_pending = 1'b0;
        for (int h = 0; h < NUM_HUBS; h++) any_pending |= pending[h];
        if (!any_pending) break;
        pop_rsp(got_words, status, got, RSP_TIMEOUT);
        if (!got) break;
        if (status != ST_GOOD) begin
          bad_rx++;
          continue;
        end
        begin
          bit matched = 1'b0;
          for (int h = 0; h < NUM_HUBS && !matched; h++) begin
            if (pending[h]) begin
              predict(cmd[h], 1'b0, hub, expect_words);
              if (rsp_matches(
                      expect_words, got_words, '1, reason
                  ) || (executed[h] && got_words.size() == 1 && got_words[0] == seq_cached_for(
                      cmd[h]
                  ))) begin
                if (!executed[h]) predict(cmd[h], 1'b1, hub, expect_words);
                matched = 1'b1;
                pending[h] = 1'b0;
              end else if (got_words.size() == 1 && got_words[0][27:24] == RSP_NO_ROUTE &&
                           got_words[0][19:12] == hdr_seq(
                      cmd[h][0]
                  ) && got_words[0][11:0] == h - target + 1 && target > 0 && h >= target &&
                      got_words[0][31:28] == cfg_hub_id[target-1]) begin
                // the packet met the reset hub's link down at the hub before it
                matched = 1'b1;
                no_routes++;
              end
            end
          end
          if (!matched) begin
            fail($sformatf(
                 "reset_hub%0d: response %s matches no pending command", target, show(got_words)));
          end
        end
      end
      while (round == 2 && !reset_done) @(posedge clk_ref);
      if (round == 2) begin
        wait_links_after_reset(target, ok);
        // reset values are back on the reset hub only
        for (int h = 0; h < NUM_HUBS; h++)
        apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE after one reset");
        check_seq_state(target, "after reset");
        // a state-changing command in flight to the reset hub may have been lost with it
        for (int h = 0; h < NUM_HUBS; h++) begin
          if (pending[h] && h == target) executed[h] = 1'b0;
        end
      end
      for (int h = 0; h < NUM_HUBS; h++) begin
        if (pending[h]) begin
          lost++;
          if (attempts[h] > 4)
            fail($sformatf(
                 "reset_hub%0d: hub %0d command %s never answered", target, h, show(cmd[h])));
        end
      end
    end
    note($sformatf(
         "reset_hub%0d: %0d NO_ROUTE answers, %0d lost attempts, %0d bad packets",
         target,
         no_routes,
         lost,
         bad_rx
         ));

    // a packet at the first moment the links are up again
    begin
      longint unsigned released;
      word_t ping[$];
      int unsigned prev = (target == 0) ? 0 : target - 1;
      logic [31:0] data_prev;
      logic [31:0] data_hub;
      bit err;
      reset_hub_begin(target);
      repeat (NEIGHBOUR_RESET_CYCLES) hub_edge(target);
      check_while_in_reset(target);
      reset_hub_end(target);
      released = ref_cycle;
      forever begin
        bit prev_up;
        bit hub_up;
        apb_read(prev, REG_LINK_STATUS, data_prev, err);
        apb_read(target, REG_LINK_STATUS, data_hub, err);
        prev_up = (target == 0) ? tester.link_up() : data_prev[9];
        hub_up  = data_hub[1];
        if (prev_up && hub_up) break;
        if (ref_cycle - released > LINK_TIMEOUT) begin
          fail($sformatf("reset_hub%0d: links not up again", target));
          break;
        end
      end
      note($sformatf("reset_hub%0d: links up %0d cycles after reset", target, ref_cycle - released
           ));
      model_links_up(prev);
      model_links_up(target);
      ping_cmd(ping, target, 8'h99);
      expect_cmd($sformatf("ping of hub %0d in the first cycle its links are up", target), ping);
      wait_links_after_reset(target, ok);
      for (int h = 0; h < NUM_HUBS; h++) expect_ping(h);
    end
  endtask

  // reset of hub 1 or 2 while commands to it, or through it, are on the wires or in its buffers

  localparam int unsigned BUSY_RESET_CYCLES = 900;
  localparam int unsigned BUSY_PROBE_CYCLES = 300;
  localparam int unsigned BUSY_START_OFFSET = 300;
  localparam int unsigned BUSY_ATTEMPT_CYCLES = 16_000;
  localparam int unsigned BUSY_MAX_ATTEMPTS = 12;
  localparam int unsigned BUSY_BACKOFF_CYCLES = 512;
  localparam int unsigned BUSY_BEFORE = 4;
  localparam int unsigned BUSY_AFTER = 6;

  bit busy_trigger = 1'b0;
  int unsigned busy_start_count;
  bit busy_probe = 1'b0;
  bit busy_hold = 1'b0;
  bit busy_down = 1'b0;
  bit busy_first_req = 1'b0;
  bit busy_first_done = 1'b0;
  word_t busy_first_cmd[$];
  bit busy_links_back = 1'b0;
  longint unsigned busy_links_at = 0;

  function automatic int unsigned busy_wire_starts(int unsigned target);
    return (target == 1) ? mon_dn0.n_start : mon_dn1.n_start;
  endfunction

  // the answer over a fully trained chain; the model's own link state is left as it was
  function automatic void busy_model(word_t cmd[$], bit commit, output word_t rsp[$]);
    bit saved[NUM_HUBS];
    int unsigned hub;
    for (int h = 0; h < NUM_HUBS; h++) begin
      saved[h] = hw_dn_tx_up[h];
      hw_dn_tx_up[h] = (h != LAST_HUB);
    end
    model_command(cmd, commit, hub, rsp);
    for (int h = 0; h < NUM_HUBS; h++) hw_dn_tx_up[h] = saved[h];
  endfunction

  function automatic void busy_next_cmd(int unsigned h, bit write, output word_t cmd[$]);
    int unsigned addr;
    case ($urandom_range(
        3
    ))
      0: addr = REG_IRQ_ENABLE;
      1: addr = REG_MARCH_LEN;
      default: addr = REG_MARCH_ELEM0 + $urandom_range(7);
    endcase
    if (write) write_cmd(cmd, h, addr, $urandom, model_seq_expected(h));
    else if ($urandom_range(3) == 0) read_cmd(cmd, h, REG_SEQ_STATE, $urandom_range(255));
    else read_cmd(cmd, h, addr, $urandom_range(255));
  endfunction

  // the reset itself, timed from the write to the target entering the wire into it
  task automatic busy_reset(int unsigned target);
    int unsigned prev = target - 1;
    logic [31:0] data_prev;
    logic [31:0] data_hub;
    longint unsigned released;
    bit err;
    bit ok;
    wait (busy_trigger);
    // for hub 1 the write follows the command to hub 2 on the same wire
    while (busy_wire_starts(target) < busy_start_count + NUM_HUBS - target) @(posedge clk_ref);
    ref_cycles(BUSY_START_OFFSET);
    note($sformatf("reset_busy_hub%0d: reset asserted with a write on its upstream wire", target));
    reset_hub_begin(target);
    busy_down = 1'b1;

    // neighbours have lost lock by now
    repeat (BUSY_PROBE_CYCLES) hub_edge(target);
    busy_probe = 1'b1;
    // only the port facing the reset hub; the other one may be carrying answers
    apb_read(prev, REG_LINK_STATUS, data_prev, err);
    if (data_prev[12:8] !== 5'd0)
      fail($sformatf(
           "reset_busy_hub%0d: hub %0d LINK_STATUS %08h, downstream port not DOWN",
           target,
           prev,
           data_prev
           ));
    if (target < LAST_HUB) begin
      apb_read(target + 1, REG_LINK_STATUS, data_hub, err);
      if (data_hub[4:0] !== 5'd0)
        fail($sformatf(
             "reset_busy_hub%0d: hub %0d LINK_STATUS %08h, upstream port not DOWN",
             target,
             target + 1,
             data_hub
             ));
    end
    repeat (BUSY_RESET_CYCLES - BUSY_PROBE_CYCLES) hub_edge(target);
    busy_hold = 1'b1;
    reset_hub_end(target);
    released = ref_cycle;

    // reset values, before any packet can reach the hub
    check_seq_state(target, "after a reset under traffic");
    apb_check_read(target, REG_IRQ_ENABLE, "IRQ_ENABLE after reset");
    apb_check_read(target, REG_MARCH_LEN, "MARCH_LEN after reset");
    apb_check_read(target, REG_BOOT_CTRL, "BOOT_CTRL after reset");
    apb_check_read(target, REG_LINK_CTRL, "LINK_CTRL after reset");
    for (int e = 0; e < 8; e++)
      apb_check_read(target, REG_MARCH_ELEM0 + e, "MARCH_ELEM after reset");

    // a command in the first cycle both send sides toward and from the hub are up
    forever begin
      apb_read(prev, REG_LINK_STATUS, data_prev, err);
      apb_read(target, REG_LINK_STATUS, data_hub, err);
      if (data_prev[9] && data_hub[1]) break;
      if (ref_cycle - released > LINK_TIMEOUT) begin
        fail($sformatf("reset_busy_hub%0d: links not up again", target));
        break;
      end
    end
    note($sformatf(
         "reset_busy_hub%0d: links up %0d cycles after reset", target, ref_cycle - released));
    model_links_up(prev);
    model_links_up(target);
    read_cmd(busy_first_cmd, target, REG_SEQ_STATE, 8'h5a);
    busy_first_req = 1'b1;
    wait (busy_first_done);
    busy_hold = 1'b0;
    wait_links_after_reset(target, ok);
    if (!ok) fail($sformatf("reset_busy_hub%0d: links not trained again", target));
    busy_links_at   = ref_cycle;
    busy_links_back = 1'b1;
  endtask

  task automatic test_reset_busy(int unsigned target);
    word_t cmd[NUM_HUBS][$];
    word_t last_rsp[NUM_HUBS][$];
    bit pending[NUM_HUBS];
    bit executed[NUM_HUBS];
    bit is_write[NUM_HUBS];
    bit across[NUM_HUBS];
    int unsigned attempts[NUM_HUBS];
    longint unsigned sent_at[NUM_HUBS];
    longint unsigned due_at[NUM_HUBS];
    int unsigned done_before[NUM_HUBS];
    int unsigned done_after[NUM_HUBS];
    bit probe_sent[NUM_HUBS];
    bit probe_no_route[NUM_HUBS];
    int unsigned early[NUM_HUBS];
    bit first_sent = 1'b0;
    longint unsigned first_at = 0;
    word_t first_rsp[$];
    int unsigned retries = 0;
    int unsigned no_routes = 0;
    int unsigned late = 0;
    int unsigned bad_rx = 0;
    int unsigned seq_err_zero = 0;
    int unsigned mems[NUM_HUBS] = '{HUB0_MEMS, HUB1_MEMS, HUB2_MEMS};
    word_t got_words[$];
    int unsigned status;
    bit got;
    string reason;
    void'($urandom(target));
    busy_first_done = 1'b0;

    // a sequence number above 0 on every hub, so that 0 can only come from the reset
    for (int h = 0; h < NUM_HUBS; h++) expect_write(h, REG_IRQ_ENABLE, 32'h1b, "IRQ_ENABLE ");
    for (int h = 0; h < NUM_HUBS; h++) begin
      pending[h] = 1'b0;
      done_before[h] = 0;
      done_after[h] = 0;
      probe_sent[h] = 1'b0;
      probe_no_route[h] = 1'b0;
      across[h] = 1'b0;
      early[h] = 0;
    end

    fork
      busy_reset(target);
    join_none

    while (!failed) begin
      bit all_done = 1'b1;
      bit armed = 1'b1;

      // arm the reset once the hubs at and behind the target are quiet
      for (int h = 0; h < NUM_HUBS; h++) armed &= done_before[h] >= BUSY_BEFORE;
      if (armed && !busy_trigger) begin
        bit quiet = 1'b1;
        for (int h = target; h < NUM_HUBS; h++) quiet &= !pending[h];
        if (quiet) begin
          busy_start_count = busy_wire_starts(target);
          // for hub 1 the command to hub 2 goes first, so it is inside hub 1 at the reset
          for (int h = LAST_HUB; h >= int'(target); h--) begin
            busy_next_cmd(h, h == target || ($urandom_range(1) == 1), cmd[h]);
            is_write[h] = hdr_opcode(cmd[h][0]) == OP_REG_WRITE;
            pending[h]  = 1'b1;
            executed[h] = 1'b0;
            attempts[h] = 1;
            sent_at[h]  = ref_cycle;
            due_at[h]   = ref_cycle + BUSY_ATTEMPT_CYCLES;
            across[h]   = 1'b1;
            early[h]++;
            send(cmd[h]);
          end
          busy_trigger = 1'b1;
        end
      end

      // new commands, writes and reads in turn
      for (int h = 0; h < NUM_HUBS; h++) begin
        if (!pending[h] && !(armed && !busy_trigger && h >= target) &&
            !(busy_trigger && !busy_first_done) && done_after[h] < BUSY_AFTER) begin
          busy_next_cmd(h, ((done_before[h] + done_after[h]) % 2) == 0, cmd[h]);
          is_write[h] = hdr_opcode(cmd[h][0]) == OP_REG_WRITE;
          pending[h]  = 1'b1;
          executed[h] = 1'b0;
          attempts[h] = 0;
          due_at[h]   = ref_cycle;
          across[h]   = busy_trigger && !busy_links_back && h >= target;
        end
      end

      // the probe: every hub at or behind the target, once the neighbours dropped the link
      if (busy_probe && !probe_sent[target]) begin
        for (int h = target; h < NUM_HUBS; h++) begin
          if (!pending[h]) begin
            busy_next_cmd(h, 1'b0, cmd[h]);
            is_write[h] = 1'b0;
            pending[h]  = 1'b1;
            executed[h] = 1'b0;
            attempts[h] = 0;
          end
          probe_sent[h] = 1'b1;
          due_at[h] = ref_cycle;
          across[h] = 1'b1;
        end
      end

      // the first command after the links came back, ahead of everything else
      if (busy_first_req && !first_sent) begin
        send(busy_first_cmd);
        busy_model(busy_first_cmd, 1'b0, first_rsp);
        first_sent = 1'b1;
        first_at   = ref_cycle;
      end
      if (first_sent && !busy_first_done && ref_cycle - first_at > RSP_TIMEOUT) begin
        fail($sformatf(
             "reset_busy_hub%0d: command %s in the first cycle the links were up never answered",
             target,
             show(
                 busy_first_cmd
             )
             ));
        busy_first_done = 1'b1;
      end

      // send and resend on the tester's own timeout; from the arming of the reset until the
      // first command after it only the probes go out, the one to the target first
      for (int k = 0; k < NUM_HUBS; k++) begin
        int unsigned h = (target + k) % NUM_HUBS;
        if (pending[h] && ref_cycle >= due_at[h] &&
            !(busy_trigger && !busy_first_done && !(probe_sent[h] && !busy_hold))) begin
          if (attempts[h] >= BUSY_MAX_ATTEMPTS) begin
            fail($sformatf(
                 "reset_busy_hub%0d: hub %0d command %s unanswered after %0d attempts",
                 target,
                 h,
                 show(
                     cmd[h]
                 ),
                 attempts[h]
                 ));
            pending[h] = 1'b0;
            continue;
          end
          if (attempts[h] > 0) retries++;
          attempts[h]++;
          sent_at[h] = ref_cycle;
          due_at[h]  = ref_cycle + BUSY_ATTEMPT_CYCLES;
          if (busy_trigger && !busy_links_back && h >= target) begin
            early[h]++;
            note($sformatf(
                 "reset_busy_hub%0d: attempt %0d of %s to hub %0d",
                 target,
                 attempts[h],
                 show(
                     cmd[h]
                 ),
                 h
                 ));
          end
          send(cmd[h]);
        end
      end

      for (int h = 0; h < NUM_HUBS; h++) all_done &= !pending[h] && done_after[h] >= BUSY_AFTER;
      if (all_done && busy_links_back && busy_first_done) break;

      pop_rsp(got_words, status, got, 16);
      if (!got) continue;
      if (status != ST_GOOD) begin
        bad_rx++;
        continue;
      end
      begin
        int unsigned from = NUM_HUBS;
        int unsigned code = got_words[0][27:24];
        bit ok = 1'b0;
        if (busy_trigger && !busy_links_back)
          note($sformatf("reset_busy_hub%0d: answer %s", target, show(got_words)));
        for (int h = 0; h < NUM_HUBS; h++) if (got_words[0][31:28] == cfg_hub_id[h]) from = h;

        if (from != NUM_HUBS && code == RSP_NO_ROUTE && got_words.size() == 1) begin
          // NO_ROUTE names the hub that gave up and the hops still to go
          int unsigned dest = from + got_words[0][3:0];
          bit allowed = busy_down && dest >= target && dest < NUM_HUBS &&
              (from == target - 1 || (from == target && dest > target));
          // only a packet sent before the links were seen up again may be refused
          if (allowed) allowed = early[dest] > 0;
          if (allowed) early[dest]--;
          if (!allowed) begin
            fail($sformatf(
                 "reset_busy_hub%0d: NO_ROUTE %s with the links up", target, show(got_words)));
          end else if (pending[dest] && got_words[0][19:12] == hdr_seq(cmd[dest][0])) begin
            no_routes++;
            if (from == target - 1 && probe_sent[dest]) probe_no_route[dest] = 1'b1;
            // try again soon, the packet was not executed
            due_at[dest] = ref_cycle + BUSY_BACKOFF_CYCLES;
          end else begin
            late++;
          end
          continue;
        end

        if (first_sent && !busy_first_done && from == target) begin
          if (rsp_matches(first_rsp, got_words, '1, reason)) begin
            busy_model(busy_first_cmd, 1'b1, first_rsp);
            busy_first_done = 1'b1;
            continue;
          end
        end

        if (from != NUM_HUBS && pending[from]) begin
          word_t expect_words[$];
          if (is_write[from] && executed[from]) expect_words = {seq_cached_for(cmd[from])};
          else busy_model(cmd[from], 1'b0, expect_words);
          ok = rsp_matches(expect_words, got_words, '1, reason);
          if (ok) begin
            busy_model(cmd[from], 1'b1, expect_words);
            if (is_write[from] && from == target && across[from] && attempts[from] > 1 &&
                code == RSP_SEQ_ERR && got_words[0][7:0] == 8'h00 && hdr_seq(
                    cmd[from][0]
                ) != 0)
              seq_err_zero++;
            pending[from]  = 1'b0;
            last_rsp[from] = got_words;
            if (busy_links_back) done_after[from]++;
            else if (!busy_trigger) done_before[from]++;
          end
        end
        if (!ok) begin
          if (from != NUM_HUBS && last_rsp[from].size() > 0 && rsp_matches(
                  last_rsp[from], got_words, '1, reason
              )) begin
            late++;
          end else begin
            fail($sformatf(
                 "reset_busy_hub%0d: response %s not acceptable for %s (%s)",
                 target,
                 show(
                     got_words
                 ),
                 (from != NUM_HUBS && pending[from]) ? show(
                     cmd[from]
                 ) : "no pending command",
                 reason
                 ));
          end
        end
      end
    end
    note($sformatf(
         "reset_busy_hub%0d: %0d retries, %0d NO_ROUTE answers, %0d late, %0d bad packets, %0d SEQ_ERR 0",
         target,
         retries,
         no_routes,
         late,
         bad_rx,
         seq_err_zero
         ));

    // every expected event happened
    if (seq_err_zero == 0)
      fail($sformatf(
           "reset_busy_hub%0d: no retry across the reset got SEQ_ERR with expected 0", target));
    if (!probe_no_route[target])
      fail($sformatf(
           "reset_busy_hub%0d: hub %0d sent no NO_ROUTE for hub %0d while it was in reset",
           target,
           target - 1,
           target
           ));

    // nothing ran twice: the final state matches the model on every hub
    ref_cycles(2048);
    for (int h = 0; h < NUM_HUBS; h++) begin
      check_seq_state(h, "at the end");
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE at the end");
      apb_check_read(h, REG_MARCH_LEN, "MARCH_LEN at the end");
      for (int e = 0; e < 8; e++) apb_check_read(h, REG_MARCH_ELEM0 + e, "MARCH_ELEM at the end");
      apb_check_read(h, REG_LINK_STATUS, "LINK_STATUS at the end");
      expect_ping(h);
    end
  endtask

  // packet and apb on one register; the packet goes first, apb sees two wait states
  task automatic test_apb_collide();
    localparam int unsigned TRIES = 16;
    word_t cmd[$];
    word_t expect_words[$];
    word_t got_words[$];
    int unsigned status;
    int unsigned hub;
    bit got;
    string reason;
    for (int h = 0; h < NUM_HUBS; h++) begin
      int unsigned collisions = 0;
      int unsigned write_collisions = 0;
      apb_check_write(h, REG_IRQ_ENABLE, 32'h15, "IRQ_ENABLE");
      // packet writes against back-to-back apb reads
      for (int t = 0; t < TRIES; t++) begin
        logic [31:0] old_value = (t % 2) ? 32'h0a : 32'h15;
        logic [31:0] new_value = (t % 2) ? 32'h15 : 32'h0a;
        bit done = 1'b0;
        bit seen_new = 1'b0;
        write_cmd(cmd, h, REG_IRQ_ENABLE, new_value, model_seq_expected(h));
        predict(cmd, 1'b1, hub, expect_words);
        send(cmd);
        fork
          begin
            pop_rsp(got_words, status, got, RSP_TIMEOUT);
            done = 1'b1;
          end
          begin
            logic [31:0] data;
            bit err;
            int unsigned waits;
            bit first = 1'b1;
            while (!done) begin
              apb_xfer(h, 1'b0, 12'(REG_IRQ_ENABLE << 2), '0, data, err, waits,
                       !first && t % 2 == 0);
              first = 1'b0;
              if (err || waits < 1 || waits > 2 || (data !== old_value && data !== new_value)) begin
                fail($sformatf(
                     "hub %0d: apb read during a packet write: %08h err %0d waits %0d",
                     h,
                     data,
                     err,
                     waits
                     ));
              end
              if (data === new_value) seen_new = 1'b1;
              else if (seen_new)
                fail($sformatf("hub %0d: IRQ_ENABLE went back to its old value", h));
              if (waits == 2) begin
                collisions++;
                if (data !== new_value) begin
                  fail($sformatf(
                       "hub %0d: apb read that met the packet write returned %08h, expected %08h",
                       h,
                       data,
                       new_value
                       ));
                end
              end
            end
          end
        join
        if (!got || !rsp_matches(expect_words, got_words, '1, reason)) begin
          fail($sformatf(
               "hub %0d: packet write during apb reads got %s, expected %s",
               h,
               show(
                   got_words
               ),
               show(
                   expect_words
               )
               ));
        end
      end
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE after packet writes");

      // packet reads against back-to-back apb writes
      for (int t = 0; t < TRIES; t++) begin
        bit done = 1'b0;
        logic [31:0] written[$];
        int unsigned collided = 0;
        logic [31:0] current;
        logic [31:0] mask;
        void'(model_apb_read(h, 12'(REG_IRQ_ENABLE << 2), current, mask));
        written.push_back(current);
        read_cmd(cmd, h, REG_IRQ_ENABLE, 8'h80 + t);
        send(cmd);
        fork
          begin
            pop_rsp(got_words, status, got, RSP_TIMEOUT);
            done = 1'b1;
          end
          begin
            logic [31:0] unused;
            bit err;
            int unsigned waits;
            bit first = 1'b1;
            while (!done) begin
              logic [31:0] value = 32'((t * 7 + written.size()) % 31);
              apb_xfer(h, 1'b1, 12'(REG_IRQ_ENABLE << 2), value, unused, err, waits,
                       !first && t % 2 == 0);
              first = 1'b0;
              void'(model_apb_write(h, 12'(REG_IRQ_ENABLE << 2), value));
              if (err || waits < 1 || waits > 2) begin
                fail($sformatf(
                     "hub %0d: apb write during a packet read: err %0d waits %0d", h, err, waits));
              end
              if (waits == 2) collided = written.size();
              written.push_back(value);
            end
          end
        join
        if (!got || got_words.size() != 2 || got_words[0][27:24] != RSP_OK) begin
          fail($sformatf("hub %0d: packet read during apb writes got %s", h, show(got_words)));
        end else if (collided != 0) begin
          write_collisions++;
          if (got_words[1] !== written[collided-1]) begin
            fail($sformatf(
                 "hub %0d: packet read that met an apb write of %08h returned %08h, expected the old %08h",
                 h,
                 written[collided],
                 got_words[1],
                 written[collided-1]
                 ));
          end
        end else begin
          bit known = 1'b0;
          foreach (written[i]) known |= (got_words[1] === written[i]);
          if (!known)
            fail($sformatf("hub %0d: packet read returned %08h, never written", h, got_words[1]));
        end
      end
      note($sformatf(
           "hub %0d: %0d apb reads and %0d apb writes met a packet access in the same cycle",
           h,
           collisions,
           write_collisions
           ));
      if (collisions == 0 || write_collisions == 0) begin
        fail($sformatf(
             "hub %0d: no collision reached in %0d tries (reads %0d, writes %0d)",
             h,
             TRIES,
             collisions,
             write_collisions
             ));
      end
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE at the end");
    end
  endtask

  // an apb access in the first cycle after each hub's reset
  task automatic test_apb_first_cycle();
    bit ok;
    for (int h = 0; h < NUM_HUBS; h++) begin
      logic [31:0] data;
      logic [31:0] unused;
      bit err;
      int unsigned waits;
      for (int kind = 0; kind < 2; kind++) begin
        drive_reset(h, 1'b0);
        repeat (NEIGHBOUR_RESET_CYCLES) hub_edge(h);
        model_set_links(h, 1'b0, 1'b0, 1'b0, 1'b0);
        if (h > 0) model_counters_unknown(h - 1);
        if (h < LAST_HUB) model_counters_unknown(h + 1);
        model_reset(h);
        drive_reset(h, 1'b1);
        if (kind == 0) begin
          apb_xfer(h, 1'b0, 12'(REG_ID << 2), '0, data, err, waits, 1'b1);
          if (data !== id_value(h) || err || waits != 1) begin
            fail($sformatf(
                 "hub %0d: apb read of ID in the first cycle after reset: %08h err %0d waits %0d",
                 h,
                 data,
                 err,
                 waits
                 ));
          end
          apb_check_read(h, REG_SEQ_STATE, "SEQ_STATE right after reset");
          apb_check_read(h, REG_BOOT_CTRL, "BOOT_CTRL right after reset");
        end else begin
          apb_xfer(h, 1'b1, 12'(REG_IRQ_ENABLE << 2), 32'h11, unused, err, waits, 1'b1);
          void'(model_apb_write(h, 12'(REG_IRQ_ENABLE << 2), 32'h11));
          if (err || waits != 1) begin
            fail($sformatf(
                 "hub %0d: apb write in the first cycle after reset: err %0d waits %0d",
                 h,
                 err,
                 waits
                 ));
          end
          apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE written in the first cycle after reset");
        end
        wait_links_after_reset(h, ok);
        for (int k = 0; k < NUM_HUBS; k++) expect_ping(k);
      end
    end
  endtask

  // a state-changing command that already ran may only see its cached answer;
  // the first acceptable answer of one that has not run commits it in the model
  task automatic accept(word_t cmd[$], word_t rsp[$], inout bit executed, output bit ok,
                        output string reason);
    word_t expect_words[$];
    int unsigned hub;
    if (is_state_changing(hdr_opcode(cmd[0])) && executed) expect_words = {seq_cached_for(cmd)};
    else predict(cmd, 1'b0, hub, expect_words);
    ok = rsp_matches(expect_words, rsp, '1, reason);
    if (ok && !executed) begin
      predict(cmd, 1'b1, hub, expect_words);
      executed = 1'b1;
    end
  endtask

  // random traffic, noise on the tester's wires, retries until an acceptable answer
  task automatic test_noise(int unsigned seed, int unsigned commands_per_hub);
    localparam int unsigned ATTEMPT_CYCLES = 16_000;
    localparam int unsigned MAX_ATTEMPTS = 12;
    int unsigned mems[NUM_HUBS] = '{HUB0_MEMS, HUB1_MEMS, HUB2_MEMS};
    word_t cmd[NUM_HUBS][$];
    word_t last_rsp[NUM_HUBS][$];
    bit pending[NUM_HUBS];
    bit executed[NUM_HUBS];
    int unsigned attempts[NUM_HUBS];
    longint unsigned sent_at[NUM_HUBS];
    int unsigned done_count[NUM_HUBS];
    int unsigned retries = 0;
    int unsigned bad_rx = 0;
    int unsigned late = 0;
    int unsigned total = 0;
    word_t got_words[$];
    int unsigned status;
    bit got;
    string reason;
    void'($urandom(seed));
    for (int h = 0; h < NUM_HUBS; h++) begin
      model_counters_unknown(h);
      done_count[h] = 0;
      pending[h] = 1'b0;
    end
    tester.set_noise(1.0e-4);
    wire_0t.set_half_bit_ns(4.0 * HUB0_PERIOD_NS);
    wire_0t.set_flip_rate(1.0e-4);

    while (!failed) begin
      bit all_done = 1'b1;
      // new commands
      for (int h = 0; h < NUM_HUBS; h++) begin
        if (!pending[h] && done_count[h] < commands_per_hub) begin
          int unsigned pick = $urandom_range(99);
          int unsigned addr;
          logic [31:0] data = $urandom;
          case ($urandom_range(
              5
          ))
            0: addr = REG_IRQ_ENABLE;
            1: addr = REG_MARCH_LEN;
            2: addr = REG_BOOT_CTRL;
            3: addr = REG_RECORD0 + $urandom_range(mems[h] - 1);
            4: addr = REG_SEQ_STATE;
            default: addr = REG_MARCH_ELEM0 + $urandom_range(7);
          endcase
          if (pick < 20) ping_cmd(cmd[h], h, $urandom_range(255));
          else if (pick < 45) read_cmd(cmd[h], h, addr, $urandom_range(255));
          else if (pick < 90) write_cmd(cmd[h], h, addr, data, model_seq_expected(h));
          else if (pick < 94) write_cmd(cmd[h], h, REG_IRQ_STATUS, 32'h1f, model_seq_expected(h));
          else if (pick < 97) write_cmd(cmd[h], h, addr, data, model_seq_expected(h) + 8'd5);
          else write_cmd(cmd[h], h, REG_ID, data, model_seq_expected(h));
          // the link error bit of IRQ_STATUS is unknown under noise, never read it
          pending[h]  = 1'b1;
          executed[h] = 1'b0;
          attempts[h] = 0;
          sent_at[h]  = 0;
        end
      end
      // send or resend
      for (int h = 0; h < NUM_HUBS; h++) begin
        if (pending[h] && (attempts[h] == 0 || ref_cycle - sent_at[h] > ATTEMPT_CYCLES)) begin
          if (attempts[h] >= MAX_ATTEMPTS) begin
            fail($sformatf(
                 "noise: hub %0d command %s unanswered after %0d attempts",
                 h,
                 show(
                     cmd[h]
                 ),
                 attempts[h]
                 ));
            pending[h] = 1'b0;
            continue;
          end
          if (attempts[h] > 0) retries++;
          attempts[h]++;
          sent_at[h] = ref_cycle;
          send(cmd[h]);
        end
      end
      for (int h = 0; h < NUM_HUBS; h++)
      all_done &= !pending[h] && done_count[h] >= commands_per_hub;
      if (all_done) break;
      // one response or a short wait
      pop_rsp(got_words, status, got, 256);
      if (!got) continue;
      if (status != ST_GOOD) begin
        bad_rx++;
        continue;
      end
      begin
        int unsigned from = NUM_HUBS;
        bit ok = 1'b0;
        for (int h = 0; h < NUM_HUBS; h++) begin
          if (got_words.size() > 0 && got_words[0][31:28] == cfg_hub_id[h]) from = h;
        end
        if (from != NUM_HUBS && pending[from])
          accept(cmd[from], got_words, executed[from], ok, reason);
        if (from == NUM_HUBS) begin
          fail($sformatf("noise: response %s from no hub", show(got_words)));
        end else if (ok) begin
          pending[from] = 1'b0;
          done_count[from]++;
          total++;
          last_rsp[from] = got_words;
        end else if (last_rsp[from].size() > 0 && rsp_matches(
                last_rsp[from], got_words, '1, reason
            )) begin
          late++;
        end else begin
          fail($sformatf(
               "noise: hub %0d response %s not acceptable for %s (%s)",
               from,
               show(
                   got_words
               ),
               pending[from] ? show(
                   cmd[from]
               ) : "no pending command",
               reason
               ));
        end
      end
    end
    tester.set_noise(0.0);
    wire_0t.set_flip_rate(0.0);
    ref_cycles(4096);
    note($sformatf(
         "noise: %0d commands, %0d retries, %0d bad responses, %0d late duplicates",
         total,
         retries,
         bad_rx,
         late
         ));
    note($sformatf(
         "noise: tester counted %0d framing, %0d crc, %0d stomped, %0d resyncs",
         tester.n_frame_errors,
         tester.n_crc_errors,
         tester.n_stomped,
         tester.n_resyncs
         ));
    begin
      logic [31:0] errors;
      bit err;
      apb_read(0, REG_UP_ERRORS, errors, err);
      note($sformatf(
           "noise: hub 0 counted %0d crc errors, %0d stomped and %0d framing errors upstream",
           errors[7:0],
           errors[15:8],
           errors[23:16]
           ));
    end
    // the final state matches the model: nothing corrupted ran, nothing ran twice
    for (int h = 0; h < NUM_HUBS; h++) begin
      check_seq_state(h, "at the end of the noise run");
      apb_check_read(h, REG_IRQ_ENABLE, "IRQ_ENABLE at the end");
      apb_check_read(h, REG_MARCH_LEN, "MARCH_LEN at the end");
      apb_check_read(h, REG_BOOT_CTRL, "BOOT_CTRL at the end");
      for (int e = 0; e < 8; e++) apb_check_read(h, REG_MARCH_ELEM0 + e, "MARCH_ELEM at the end");
      for (int m = 0; m < mems[h]; m++) apb_check_read(h, REG_RECORD0 + m, "RECORD at the end");
      apb_check_read(h, REG_LINK_STATUS, "LINK_STATUS after the noise stopped");
      expect_ping(h);
    end
  endtask

  // from the first START bit of the command to the last END bit of the response
  task automatic test_latency();
    real cycles[NUM_HUBS];
    for (int h = 0; h < NUM_HUBS; h++) begin
      word_t cmd[$];
      ref_cycles(1024);
      mon_cmd.arm();
      mon_rsp.arm();
      read_cmd(cmd, h, REG_ID, 8'h33);
      expect_cmd($sformatf("latency read of hub %0d", h), cmd);
      ref_cycles(64);
      if (mon_cmd.first_start_ns < 0.0 || mon_rsp.last_end_ns < 0.0) begin
        fail($sformatf("latency: START or END of hub %0d not seen on the wires", h));
        cycles[h] = 0.0;
      end else begin
        cycles[h] = (mon_rsp.last_end_ns - mon_cmd.first_start_ns) / TESTER_PERIOD_NS;
      end
      $display("latency: REG_READ through %0d hop%s: %0d cycles of 480 MHz (%.1f ns)", h + 1,
               (h == 0) ? "" : "s", $rtoi(cycles[h] + 0.5), cycles[h] * TESTER_PERIOD_NS);
    end
    if (cycles[2] > 6000.0) fail($sformatf("latency through three hops %0.0f cycles", cycles[2]));
  endtask

  `include "tests_shift.svh"
  `include "tests_mem.svh"
  `include "tests_lbist.svh"
  `include "tests_lbist_scan.svh"

  // test selection

  // The register and noise tests run in processes of their own, as the shift and memory tests
  // do, so that each becomes a C++ function of its own in the open simulator. Each takes over
  // the random state of the selecting process, so that it draws the same numbers as a test run
  // in that process. The processes are declared last, because the simulators seed the
  // processes of a module in the order of declaration.
  string reg_selected = "";
  string reg_randstate;
  bit reg_started = 1'b0;
  bit reg_finished = 1'b0;
  int unsigned noise_seed;
  int unsigned noise_commands;

  function automatic bit is_reg_test(string name);
    case (name)
      "link_train",
      "ping",
      "reg_read",
      "reg_write",
      "hop_past_end",
      "bad_crc",
      "abort",
      "seq_retry",
      "seq_reset",
      "seq_wrap",
      "merge",
      "hold",
      "xoff_tester",
      "xoff_dn",
      "reset_hub0",
      "reset_hub1",
      "reset_hub2",
      "reset_busy_hub1",
      "reset_busy_hub2",
      "apb_collide",
      "apb_first_cycle",
      "latency": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_reg_test(string name);
    reg_selected = name;
    reg_randstate = process::self().get_randstate();
    reg_started = 1'b1;
    while (!reg_finished) @(reg_finished);
  endtask

  initial begin
    longint unsigned limit;
    int unsigned soak;
    soak = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "link_train";
    // a soak scales the watchdog with its length
    if ($value$plusargs("soak=%d", soak)) watchdog_limit += longint'(soak) * 20_000;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
    reset_at_edge = $test$plusargs("reset_at_edge");
    if (reset_at_edge) note("hub resets driven at the rising edge");
    bring_up();
    if (!failed) begin
      if (is_reg_test(test_name)) begin
        run_reg_test(test_name);
      end else begin
        bit found_shift;
        bit found_mem;
        bit found_lbist;
        bit found_scan;
        run_shift_test(test_name, found_shift);
        if (!found_shift) run_mem_test(test_name, found_mem);
        if (!found_shift && !found_mem) run_lbist_test(test_name, found_lbist);
        if (!found_shift && !found_mem && !found_lbist) run_scan_test(test_name, found_scan);
        if (found_shift || found_mem || found_lbist || found_scan) begin
        end else if (test_name.len() > 6 && test_name.substr(0, 5) == "noise_") begin
          noise_seed = test_name.substr(6, test_name.len() - 1).atoi();
          noise_commands = (soak > 0) ? soak : 100;
          run_reg_test(test_name);
        end else begin
          fail($sformatf("unknown test %s", test_name));
        end
      end
    end
    finish_test();
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "link_train") begin
      process::self().set_randstate(reg_randstate);
      test_link_train();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "ping") begin
      process::self().set_randstate(reg_randstate);
      test_ping();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "reg_read") begin
      process::self().set_randstate(reg_randstate);
      test_reg_read();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "reg_write") begin
      process::self().set_randstate(reg_randstate);
      test_reg_write();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "hop_past_end") begin
      process::self().set_randstate(reg_randstate);
      test_hop_past_end();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "bad_crc") begin
      process::self().set_randstate(reg_randstate);
      test_bad_crc();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "abort") begin
      process::self().set_randstate(reg_randstate);
      test_abort();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "seq_retry") begin
      process::self().set_randstate(reg_randstate);
      test_seq_retry();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "seq_reset") begin
      process::self().set_randstate(reg_randstate);
      test_seq_reset();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "seq_wrap") begin
      process::self().set_randstate(reg_randstate);
      test_seq_wrap();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "merge") begin
      process::self().set_randstate(reg_randstate);
      test_merge();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "hold") begin
      process::self().set_randstate(reg_randstate);
      test_hold();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "xoff_tester") begin
      process::self().set_randstate(reg_randstate);
      test_xoff_tester();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "xoff_dn") begin
      process::self().set_randstate(reg_randstate);
      test_xoff_dn();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "reset_hub0") begin
      process::self().set_randstate(reg_randstate);
      test_reset_hub(0);
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "reset_hub1") begin
      process::self().set_randstate(reg_randstate);
      test_reset_hub(1);
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "reset_hub2") begin
      process::self().set_randstate(reg_randstate);
      test_reset_hub(2);
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "reset_busy_hub1") begin
      process::self().set_randstate(reg_randstate);
      test_reset_busy(1);
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "reset_busy_hub2") begin
      process::self().set_randstate(reg_randstate);
      test_reset_busy(2);
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "apb_collide") begin
      process::self().set_randstate(reg_randstate);
      test_apb_collide();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "apb_first_cycle") begin
      process::self().set_randstate(reg_randstate);
      test_apb_first_cycle();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected == "latency") begin
      process::self().set_randstate(reg_randstate);
      test_latency();
      reg_finished = 1'b1;
    end
  end

  initial begin
    while (!reg_started) @(reg_started);
    if (reg_selected.len() > 6 && reg_selected.substr(0, 5) == "noise_") begin
      process::self().set_randstate(reg_randstate);
      test_noise(noise_seed, noise_commands);
      reg_finished = 1'b1;
    end
  end

  `include "tests_lbist_serve.svh"

  // after every other process, so that those keep the seeds they had before these were added
  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected.len() == 20 && mem_selected.substr(0, 18) == "mem_reset_awake_hub") begin
      test_mem_reset_awake(mem_selected.substr(19, 19).atoi());
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected.len() == 20 && mem_selected.substr(0, 18) == "mem_reset_short_hub") begin
      test_mem_reset_short(mem_selected.substr(19, 19).atoi());
      mem_finished = 1'b1;
    end
  end

  initial begin
    while (!mem_started) @(mem_started);
    if (mem_selected.len() == 20 && mem_selected.substr(0, 18) == "mem_falls_apart_hub") begin
      test_mem_falls_apart(mem_selected.substr(19, 19).atoi());
      mem_finished = 1'b1;
    end
  end

endmodule
