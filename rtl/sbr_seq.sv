module sbr_seq
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2048},
    parameter int unsigned MEM_COL_BITS = 2
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_wake_req,
    input  logic                                      i_pwr_good,
    output logic                                      o_wake_ack,
    output logic                                      o_mem_ready,
    input  logic                                      i_boot_reload,
    input  logic                                      i_start_run,
    input  logic        [ BOOT_WDOG_W-1:0]            i_wdog_exp,
    input  logic        [NUM_MEMS-1:0][          2:0] i_record_state,
    input  logic        [NUM_MEMS-1:0][ROW_FIELD_W-1:0] i_record_row,
    output logic                                      o_running,
    output logic        [SEQ_STATUS_W-1:0]            o_status,
    output logic        [       IRQ_W-1:0]            o_irq_events,
    output logic                                      o_record_write,
    output logic                                      o_stop,
    output logic                                      o_timeout,
    output logic                                      o_bist_start,
    output logic        [    NUM_MEMS-1:0]            o_bist_group,
    input  logic                                      i_bist_busy,
    input  logic                                      i_bist_done,
    output logic                                      o_clear,
    output logic                                      o_rerun,
    output logic                                      o_pass_done,
    output logic                                      o_rerun_done,
    output logic                                      o_record_copy,
    output logic                                      o_chain_start,
    output chain_mode_e                               o_chain_mode,
    input  logic                                      i_chain_busy,
    input  logic                                      i_chain_done,
    input  logic                                      i_chain_ok,
    input  logic        [    NUM_MEMS-1:0]            i_allocated,
    input  logic        [    NUM_MEMS-1:0]            i_unrepairable,
    input  logic        [NUM_MEMS-1:0][          2:0] i_live_state
);

  // interface stub, replaced by the sequencer
  assign o_wake_ack     = 1'b0;
  assign o_mem_ready    = 1'b0;
  assign o_running      = 1'b0;
  assign o_status       = '0;
  assign o_irq_events   = '0;
  assign o_record_write = 1'b0;
  assign o_stop         = 1'b0;
  assign o_timeout      = 1'b0;
  assign o_bist_start   = 1'b0;
  assign o_bist_group   = '0;
  assign o_clear        = 1'b0;
  assign o_rerun        = 1'b0;
  assign o_pass_done    = 1'b0;
  assign o_rerun_done   = 1'b0;
  assign o_record_copy  = 1'b0;
  assign o_chain_start  = 1'b0;
  assign o_chain_mode   = CHAIN_CLEAR;

endmodule
