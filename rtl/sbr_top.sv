module sbr_top
  import sbr_pkg::*;
#(
    parameter logic [3:0] HUB_ID = 4'd0,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    // verilator lint_off UNUSEDPARAM
    // instance sizes are used by the march engine, which is not built yet
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2048},
    // verilator lint_on UNUSEDPARAM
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
    // verilator lint_off UNUSEDSIGNAL
    // read by the march engine, the repair chain and the commit engine,
    // which are not built yet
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
    input  logic [NUM_SEGS-1:0]       i_seg_tdo
    // verilator lint_on UNUSEDSIGNAL
);

  // upstream port streams
  flit_t                                      up_rx_flit;
  logic                                       up_rx_valid;
  logic                                       up_rx_ready;
  flit_t                                      up_tx_flit;
  logic                                       up_tx_valid;
  logic                                       up_tx_ready;
  link_state_t                                up_state;
  link_counters_t                             up_counters;
  logic                                       up_link_event;

  // downstream port streams
  flit_t                                      dn_rx_flit;
  logic                                       dn_rx_valid;
  logic                                       dn_rx_ready;
  flit_t                                      dn_tx_flit;
  logic                                       dn_tx_valid;
  logic                                       dn_tx_ready;
  link_state_t                                dn_state;
  link_counters_t                             dn_counters;
  logic                                       dn_link_event;

  // local commands and responses
  flit_t                                      cmd_flit;
  logic                                       cmd_valid;
  logic                                       cmd_ready;
  logic                                       cmd_no_route;
  logic                                       rsp_valid;
  logic                                       rsp_ready;
  logic                                       rsp_word_ready;
  rsp_code_e                                  rsp_code;
  logic           [          LEN_W-1:0]       rsp_length;
  seq_t                                       rsp_seq;
  logic           [          ARG_W-1:0]       rsp_detail;
  logic           [         FLIT_W-1:0]       rsp_word;
  flit_t                                      local_flit;
  logic                                       local_valid;
  logic                                       local_ready;

  // register file ports
  logic                                       pkt_req;
  logic                                       pkt_write;
  reg_addr_t                                  pkt_addr;
  logic           [               31:0]       pkt_wdata;
  logic                                       pkt_done;
  logic           [               31:0]       pkt_rdata;
  rsp_code_e                                  pkt_status;
  logic                                       apb_req;
  logic                                       apb_write;
  reg_addr_t                                  apb_addr;
  logic           [               31:0]       apb_wdata;
  logic                                       apb_done;
  logic           [               31:0]       apb_rdata;
  logic                                       apb_error;
  seq_t                                       seq_expected;
  logic                                       seq_replay_valid;
  logic                                       up_stop_req;
  logic                                       dn_stop_req;
  logic                                       counters_clear;

  // verilator lint_off UNUSEDSIGNAL
  // consumed by the sequencer, the march engine and the repair chain,
  // which are not built yet
  logic                                       pwr_good;
  logic                                       wake_req;
  logic                                       boot_reload;
  logic                                       start_run;
  logic                                       bg_solid;
  logic                                       bg_checker;
  logic           [    BOOT_WDOG_W-1:0]       wdog_exp;
  logic           [                3:0]       march_len;
  march_elem_t    [MARCH_MAX_ELEMS-1:0]       march;
  logic           [       NUM_MEMS-1:0][ 2:0] record_state;
  logic           [       NUM_MEMS-1:0][15:0] record_row;
  // verilator lint_on UNUSEDSIGNAL

  // power controller inputs
  sbr_sync u_pwr_good_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pwr_good),
      .o_sync (pwr_good)
  );

  sbr_sync u_wake_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_wake_req),
      .o_sync (wake_req)
  );

  // link ports
  sbr_link_port u_up_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rx            (i_up_rx),
      .o_tx            (o_up_tx),
      .o_rx_flit       (up_rx_flit),
      .o_rx_valid      (up_rx_valid),
      .i_rx_ready      (up_rx_ready),
      .i_tx_flit       (up_tx_flit),
      .i_tx_valid      (up_tx_valid),
      .o_tx_ready      (up_tx_ready),
      .i_stop_req      (up_stop_req),
      .i_counters_clear(counters_clear),
      .o_state         (up_state),
      .o_counters      (up_counters),
      .o_link_event    (up_link_event)
  );

  sbr_link_port u_dn_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rx            (i_dn_rx),
      .o_tx            (o_dn_tx),
      .o_rx_flit       (dn_rx_flit),
      .o_rx_valid      (dn_rx_valid),
      .i_rx_ready      (dn_rx_ready),
      .i_tx_flit       (dn_tx_flit),
      .i_tx_valid      (dn_tx_valid),
      .o_tx_ready      (dn_tx_ready),
      .i_stop_req      (dn_stop_req),
      .i_counters_clear(counters_clear),
      .o_state         (dn_state),
      .o_counters      (dn_counters),
      .o_link_event    (dn_link_event)
  );

  // command path
  sbr_router u_router (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_up_flit     (up_rx_flit),
      .i_up_valid    (up_rx_valid),
      .o_up_ready    (up_rx_ready),
      .o_dn_flit     (dn_tx_flit),
      .o_dn_valid    (dn_tx_valid),
      .i_dn_ready    (dn_tx_ready),
      .i_dn_tx_up    (dn_state.tx_up),
      .o_cmd_flit    (cmd_flit),
      .o_cmd_valid   (cmd_valid),
      .i_cmd_ready   (cmd_ready),
      .o_cmd_no_route(cmd_no_route)
  );

  // response path
  sbr_resp_arb u_resp_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_local_flit (local_flit),
      .i_local_valid(local_valid),
      .o_local_ready(local_ready),
      .i_fwd_flit   (dn_rx_flit),
      .i_fwd_valid  (dn_rx_valid),
      .o_fwd_ready  (dn_rx_ready),
      .o_up_flit    (up_tx_flit),
      .o_up_valid   (up_tx_valid),
      .i_up_ready   (up_tx_ready)
  );

  // instrument access engine
  sbr_iae_cmd u_iae_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cmd_flit        (cmd_flit),
      .i_cmd_valid       (cmd_valid),
      .o_cmd_ready       (cmd_ready),
      .i_cmd_no_route    (cmd_no_route),
      .o_pkt_req         (pkt_req),
      .o_pkt_write       (pkt_write),
      .o_pkt_addr        (pkt_addr),
      .o_pkt_wdata       (pkt_wdata),
      .i_pkt_done        (pkt_done),
      .i_pkt_rdata       (pkt_rdata),
      .i_pkt_status      (pkt_status),
      .o_seq_expected    (seq_expected),
      .o_seq_replay_valid(seq_replay_valid),
      .o_rsp_valid       (rsp_valid),
      .i_rsp_ready       (rsp_ready),
      .i_rsp_word_ready  (rsp_word_ready),
      .o_rsp_code        (rsp_code),
      .o_rsp_length      (rsp_length),
      .o_rsp_seq         (rsp_seq),
      .o_rsp_detail      (rsp_detail),
      .o_rsp_word        (rsp_word)
  );

  sbr_iae_resp #(
      .HUB_ID      (HUB_ID),
      .NUM_MEMS    (NUM_MEMS),
      .NUM_SEGS    (NUM_SEGS),
      .ADDR_W      (ADDR_W),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_iae_resp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rsp_valid     (rsp_valid),
      .o_rsp_ready     (rsp_ready),
      .o_rsp_word_ready(rsp_word_ready),
      .i_rsp_code      (rsp_code),
      .i_rsp_length    (rsp_length),
      .i_rsp_seq       (rsp_seq),
      .i_rsp_detail    (rsp_detail),
      .i_rsp_word      (rsp_word),
      .o_local_flit    (local_flit),
      .o_local_valid   (local_valid),
      .i_local_ready   (local_ready)
  );

  // registers and apb
  sbr_apb u_apb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr),
      .o_req    (apb_req),
      .o_write  (apb_write),
      .o_addr   (apb_addr),
      .o_wdata  (apb_wdata),
      .i_done   (apb_done),
      .i_rdata  (apb_rdata),
      .i_error  (apb_error)
  );

  // sequencer and repair inputs held at their idle values until those units are built
  sbr_regs #(
      .HUB_ID      (HUB_ID),
      .NUM_MEMS    (NUM_MEMS),
      .NUM_SEGS    (NUM_SEGS),
      .ADDR_W      (ADDR_W),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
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
      .i_up_state        (up_state),
      .i_dn_state        (dn_state),
      .i_up_counters     (up_counters),
      .i_dn_counters     (dn_counters),
      .i_link_event      (up_link_event || dn_link_event),
      .i_seq_expected    (seq_expected),
      .i_seq_replay_valid(seq_replay_valid),
      .i_irq_events      ('0),
      .i_seq_running     (1'b0),
      .i_seq_status      ('0),
      .i_live_state      ({NUM_MEMS{MEM_NOT_RUN}}),
      .i_live_timeout    ('0),
      .i_live_row        ('0),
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
      .i_record_load     (1'b0),
      .i_record_state    ('0),
      .i_record_row      ('0),
      .o_irq             (o_irq)
  );

  // sequencer outputs, not built yet
  assign o_mem_ready   = 1'b0;
  assign o_wake_ack    = 1'b0;

  // march engine test bus, not built yet
  assign o_tb_addr     = '0;
  assign o_tb_wdata    = '0;
  assign o_tb_we       = 1'b0;
  assign o_tb_sel      = '0;

  // repair chain, not built yet
  assign o_rep_shift   = 1'b0;
  assign o_rep_sdi     = 1'b0;
  assign o_rep_update  = 1'b0;

  // commit engine segment port, not built yet
  assign o_seg_sel     = '0;
  assign o_seg_capture = 1'b0;
  assign o_seg_shift   = 1'b0;
  assign o_seg_update  = 1'b0;
  assign o_seg_tdi     = 1'b0;

`ifndef SYNTHESIS
  // reset quiets the wires and the apb slave from its second cycle
  assert_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_up_tx && !o_dn_tx && !o_pready && !o_irq);

  assert_router_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dn_tx_valid |-> !cmd_valid);
`endif

endmodule
