module sbr_top
  import sbr_pkg::*;
#(
    parameter logic [3:0] HUB_ID = 4'd0,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2 ** ADDR_W},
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

  // upstream port streams
  flit_t                                          up_rx_flit;
  logic                                           up_rx_valid;
  logic                                           up_rx_ready;
  flit_t                                          up_tx_flit;
  logic                                           up_tx_valid;
  logic                                           up_tx_ready;
  link_state_t                                    up_state;
  link_counters_t                                 up_counters;
  logic                                           up_link_event;

  // downstream port streams
  flit_t                                          dn_rx_flit;
  logic                                           dn_rx_valid;
  logic                                           dn_rx_ready;
  flit_t                                          dn_tx_flit;
  logic                                           dn_tx_valid;
  logic                                           dn_tx_ready;
  link_state_t                                    dn_state;
  link_counters_t                                 dn_counters;
  logic                                           dn_link_event;

  // local commands and responses
  flit_t                                          cmd_flit;
  logic                                           cmd_valid;
  logic                                           cmd_ready;
  logic                                           cmd_no_route;
  logic                                           rsp_valid;
  logic                                           rsp_ready;
  logic                                           rsp_word_ready;
  rsp_code_e                                      rsp_code;
  logic           [              LEN_W-1:0]       rsp_length;
  seq_t                                           rsp_seq;
  logic           [              ARG_W-1:0]       rsp_detail;
  logic           [             FLIT_W-1:0]       rsp_word;
  flit_t                                          local_flit;
  logic                                           local_valid;
  logic                                           local_ready;

  // register file ports
  logic                                           pkt_req;
  logic                                           pkt_write;
  reg_addr_t                                      pkt_addr;
  logic           [                   31:0]       pkt_wdata;
  logic                                           pkt_done;
  logic           [                   31:0]       pkt_rdata;
  rsp_code_e                                      pkt_status;
  logic                                           apb_req;
  logic                                           apb_write;
  reg_addr_t                                      apb_addr;
  logic           [                   31:0]       apb_wdata;
  logic                                           apb_done;
  logic           [                   31:0]       apb_rdata;
  logic                                           apb_error;
  seq_t                                           seq_expected;
  logic                                           seq_replay_valid;
  logic                                           up_stop_req;
  logic                                           dn_stop_req;
  logic                                           counters_clear;

  // run configuration and record
  logic                                           pwr_good;
  logic                                           wake_req;
  logic                                           boot_reload;
  logic                                           start_run;
  logic                                           bg_solid;
  logic                                           bg_checker;
  logic           [        BOOT_WDOG_W-1:0]       wdog_exp;
  logic           [                    3:0]       march_len;
  march_elem_t    [    MARCH_MAX_ELEMS-1:0]       march;
  logic           [           NUM_MEMS-1:0][ 2:0] record_state;
  logic           [           NUM_MEMS-1:0][15:0] record_row;

  // shift path
  logic                                           rsp_bank;
  logic           [        ARG_CHUNK_W-1:0]       rsp_chunk;
  logic           [          NUM_BANKS-1:0]       read_pending;
  logic                                           cmd_stage_req;
  logic                                           cmd_stage_we;
  logic                                           cmd_stage_bank;
  logic           [       STAGE_ADDR_W-1:0]       cmd_stage_addr;
  logic           [             FLIT_W-1:0]       cmd_stage_wdata;
  logic                                           cmd_stage_grant;
  logic                                           shift_stage_req;
  logic                                           shift_stage_we;
  logic           [       STAGE_ADDR_W-1:0]       shift_stage_addr;
  logic           [             FLIT_W-1:0]       shift_stage_wdata;
  logic                                           shift_stage_grant;
  logic                                           resp_stage_req;
  logic                                           resp_stage_bank;
  logic           [       STAGE_ADDR_W-1:0]       resp_stage_addr;
  logic                                           resp_stage_grant;
  logic           [          NUM_BANKS-1:0][31:0] stage_rdata;
  logic                                           commit_start;
  logic                                           commit_bank;
  logic           [          ARG_SEG_W-1:0]       commit_seg;
  logic           [        SHIFT_LEN_W-1:0]       commit_length;
  logic                                           commit_capture;
  logic                                           commit_busy;
  logic                                           commit_active_bank;
  logic           [        ARG_CHUNK_W-1:0]       commit_last_chunk;
  logic                                           commit_done;
  logic                                           commit_abort;

  // memory side
  logic                                           seq_running;
  logic           [       SEQ_STATUS_W-1:0]       seq_status;
  logic           [              IRQ_W-1:0]       seq_irq_events;
  logic                                           record_write;
  logic                                           seq_stop;
  logic                                           seq_timeout;
  logic                                           engine_stop;
  logic                                           bist_start;
  logic           [           NUM_MEMS-1:0]       bist_group;
  logic                                           bist_busy;
  logic                                           bist_done;
  logic                                           bist_fail;
  logic           [        MEM_INDEX_W-1:0]       bist_fail_mem;
  logic           [ADDR_W-MEM_COL_BITS-1:0]       bist_fail_row;
  logic                                           live_clear;
  logic                                           live_rerun;
  logic                                           pass_done;
  logic                                           rerun_done;
  logic                                           record_copy;
  logic                                           chain_start;
  chain_mode_e                                    chain_mode;
  logic                                           chain_busy;
  logic                                           chain_done;
  logic                                           chain_ok;
  logic           [           NUM_MEMS-1:0][ 2:0] live_state;
  logic           [           NUM_MEMS-1:0]       live_timeout;
  logic           [           NUM_MEMS-1:0][15:0] live_row;
  logic           [           NUM_MEMS-1:0]       live_allocated;
  logic           [           NUM_MEMS-1:0]       live_unrepairable;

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
  sbr_iae_cmd #(
      .NUM_SEGS(NUM_SEGS)
  ) u_iae_cmd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cmd_flit         (cmd_flit),
      .i_cmd_valid        (cmd_valid),
      .o_cmd_ready        (cmd_ready),
      .i_cmd_no_route     (cmd_no_route),
      .o_pkt_req          (pkt_req),
      .o_pkt_write        (pkt_write),
      .o_pkt_addr         (pkt_addr),
      .o_pkt_wdata        (pkt_wdata),
      .i_pkt_done         (pkt_done),
      .i_pkt_rdata        (pkt_rdata),
      .i_pkt_status       (pkt_status),
      .o_seq_expected     (seq_expected),
      .o_seq_replay_valid (seq_replay_valid),
      .o_rsp_valid        (rsp_valid),
      .i_rsp_ready        (rsp_ready),
      .i_rsp_word_ready   (rsp_word_ready),
      .o_rsp_code         (rsp_code),
      .o_rsp_length       (rsp_length),
      .o_rsp_seq          (rsp_seq),
      .o_rsp_detail       (rsp_detail),
      .o_rsp_word         (rsp_word),
      .o_rsp_bank         (rsp_bank),
      .o_rsp_chunk        (rsp_chunk),
      .i_pwr_good         (pwr_good),
      .i_seg_busy         (i_seg_busy),
      .o_stage_req        (cmd_stage_req),
      .o_stage_we         (cmd_stage_we),
      .o_stage_bank       (cmd_stage_bank),
      .o_stage_addr       (cmd_stage_addr),
      .o_stage_wdata      (cmd_stage_wdata),
      .i_stage_grant      (cmd_stage_grant),
      .i_stage_rdata      (stage_rdata),
      .o_commit_start     (commit_start),
      .o_commit_bank      (commit_bank),
      .o_commit_seg       (commit_seg),
      .o_commit_length    (commit_length),
      .o_commit_capture   (commit_capture),
      .i_commit_busy      (commit_busy),
      .i_commit_bank      (commit_active_bank),
      .i_commit_last_chunk(commit_last_chunk),
      .i_commit_done      (commit_done),
      .i_commit_abort     (commit_abort),
      .i_read_pending     (read_pending)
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
      .i_local_ready   (local_ready),
      .i_rsp_bank      (rsp_bank),
      .i_rsp_chunk     (rsp_chunk),
      .o_read_pending  (read_pending),
      .o_stage_req     (resp_stage_req),
      .o_stage_bank    (resp_stage_bank),
      .o_stage_addr    (resp_stage_addr),
      .i_stage_grant   (resp_stage_grant),
      .i_stage_rdata   (stage_rdata)
  );

  // staging store and commit engine
  sbr_stage u_stage (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_req    (cmd_stage_req),
      .i_cmd_we     (cmd_stage_we),
      .i_cmd_bank   (cmd_stage_bank),
      .i_cmd_addr   (cmd_stage_addr),
      .i_cmd_wdata  (cmd_stage_wdata),
      .o_cmd_grant  (cmd_stage_grant),
      .i_shift_req  (shift_stage_req),
      .i_shift_we   (shift_stage_we),
      .i_shift_bank (commit_active_bank),
      .i_shift_addr (shift_stage_addr),
      .i_shift_wdata(shift_stage_wdata),
      .o_shift_grant(shift_stage_grant),
      .i_resp_req   (resp_stage_req),
      .i_resp_bank  (resp_stage_bank),
      .i_resp_addr  (resp_stage_addr),
      .o_resp_grant (resp_stage_grant),
      .o_rdata      (stage_rdata)
  );

  assign engine_stop = seq_stop || seq_timeout;

  sbr_iae_shift #(
      .NUM_SEGS(NUM_SEGS)
  ) u_iae_shift (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (commit_start),
      .i_start_bank   (commit_bank),
      .i_start_seg    (commit_seg),
      .i_start_length (commit_length),
      .i_start_capture(commit_capture),
      .i_stop         (engine_stop),
      .o_busy         (commit_busy),
      .o_bank         (commit_active_bank),
      .o_last_chunk   (commit_last_chunk),
      .o_done         (commit_done),
      .o_abort        (commit_abort),
      .o_ram_req      (shift_stage_req),
      .o_ram_we       (shift_stage_we),
      .o_ram_addr     (shift_stage_addr),
      .o_ram_wdata    (shift_stage_wdata),
      .i_ram_rdata    (stage_rdata[commit_active_bank]),
      .o_seg_sel      (o_seg_sel),
      .o_seg_capture  (o_seg_capture),
      .o_seg_shift    (o_seg_shift),
      .o_seg_update   (o_seg_update),
      .o_seg_tdi      (o_seg_tdi),
      .i_seg_tdo      (i_seg_tdo)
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
      .i_irq_events      (seq_irq_events),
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
      .i_record_load     (record_write),
      .i_record_state    (live_state),
      .i_record_row      (live_row),
      .o_irq             (o_irq)
  );

  // memory side: sequencer, march engine, allocator and repair chain
  sbr_seq #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wake_req    (wake_req),
      .i_pwr_good    (pwr_good),
      .o_wake_ack    (o_wake_ack),
      .o_mem_ready   (o_mem_ready),
      .i_boot_reload (boot_reload),
      .i_start_run   (start_run),
      .i_wdog_exp    (wdog_exp),
      .i_record_state(record_state),
      .i_record_row  (record_row),
      .o_running     (seq_running),
      .o_status      (seq_status),
      .o_irq_events  (seq_irq_events),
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

  sbr_bist #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_bist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (bist_start),
      .i_group     (bist_group),
      .i_drop      (live_unrepairable),
      .i_stop      (engine_stop),
      .i_march_len (march_len),
      .i_march     (march),
      .i_bg_solid  (bg_solid),
      .i_bg_checker(bg_checker),
      .o_busy      (bist_busy),
      .o_done      (bist_done),
      .o_fail      (bist_fail),
      .o_fail_mem  (bist_fail_mem),
      .o_fail_row  (bist_fail_row),
      .o_tb_addr   (o_tb_addr),
      .o_tb_wdata  (o_tb_wdata),
      .o_tb_we     (o_tb_we),
      .o_tb_sel    (o_tb_sel),
      .i_tb_rdata  (i_tb_rdata)
  );

  sbr_repair #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_repair (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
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
      .o_rep_shift   (o_rep_shift),
      .o_rep_sdi     (o_rep_sdi),
      .o_rep_update  (o_rep_update),
      .i_rep_sdo     (i_rep_sdo)
  );

`ifndef SYNTHESIS
  // reset quiets the wires, the apb slave and every strobe from its second cycle
  assert_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_up_tx && !o_dn_tx && !o_pready
      && !o_pslverr && !o_irq && !o_mem_ready && !o_wake_ack);

  assert_reset_strobes :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> o_tb_sel == '0 && !o_tb_we
      && !o_rep_shift && !o_rep_update && o_seg_sel == '0 && !o_seg_capture && !o_seg_shift
      && !o_seg_update);

  // the commit engine never waits for its staging port
  assert_shift_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_stage_req |-> shift_stage_grant);

  assert_router_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dn_tx_valid |-> !cmd_valid);
`endif

  // instance sizes, checked at elaboration so that synthesis sees them too
  for (genvar i = 0; i < NUM_MEMS; i++) begin : g_mem_size
    if (MEM_WORDS[i] < 1 || MEM_WORDS[i] > 2 ** ADDR_W) begin : g_bad
      $error("MEM_WORDS[%0d] = %0d does not fit ADDR_W = %0d", i, MEM_WORDS[i], ADDR_W);
    end
  end

endmodule
