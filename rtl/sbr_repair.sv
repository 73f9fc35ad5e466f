module sbr_repair
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2048},
    parameter int unsigned MEM_COL_BITS = 2
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_clear,
    input  logic                                      i_rerun,
    input  logic                                      i_pass_done,
    input  logic                                      i_rerun_done,
    input  logic                                      i_stop,
    input  logic                                      i_timeout,
    input  logic                                      i_record_copy,
    input  logic        [NUM_MEMS-1:0][          2:0] i_record_state,
    input  logic        [NUM_MEMS-1:0][ROW_FIELD_W-1:0] i_record_row,
    input  logic                                      i_fail,
    input  logic        [ MEM_INDEX_W-1:0]            i_fail_mem,
    input  logic        [ADDR_W-MEM_COL_BITS-1:0]     i_fail_row,
    input  logic                                      i_chain_start,
    input  chain_mode_e                               i_chain_mode,
    output logic                                      o_chain_busy,
    output logic                                      o_chain_done,
    output logic                                      o_chain_ok,
    output logic        [NUM_MEMS-1:0][          2:0] o_live_state,
    output logic        [NUM_MEMS-1:0]                o_live_timeout,
    output logic        [NUM_MEMS-1:0][ROW_FIELD_W-1:0] o_live_row,
    output logic        [NUM_MEMS-1:0]                o_allocated,
    output logic        [NUM_MEMS-1:0]                o_unrepairable,
    output logic                                      o_rep_shift,
    output logic                                      o_rep_sdi,
    output logic                                      o_rep_update,
    input  logic                                      i_rep_sdo
);

  // interface stub, replaced by the allocator and chain engine
  assign o_chain_busy   = 1'b0;
  assign o_chain_done   = 1'b0;
  assign o_chain_ok     = 1'b0;
  assign o_live_state   = '0;
  assign o_live_timeout = '0;
  assign o_live_row     = '0;
  assign o_allocated    = '0;
  assign o_unrepairable = '0;
  assign o_rep_shift    = 1'b0;
  assign o_rep_sdi      = 1'b0;
  assign o_rep_update   = 1'b0;

endmodule
