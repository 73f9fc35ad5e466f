module sbr_bist
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2048},
    parameter int unsigned MEM_COL_BITS = 2
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_start,
    input  logic        [              NUM_MEMS-1:0] i_group,
    input  logic        [              NUM_MEMS-1:0] i_drop,
    input  logic                                     i_stop,
    input  logic        [                       3:0] i_march_len,
    input  march_elem_t [       MARCH_MAX_ELEMS-1:0] i_march,
    input  logic                                     i_bg_solid,
    input  logic                                     i_bg_checker,
    output logic                                     o_busy,
    output logic                                     o_done,
    output logic                                     o_fail,
    output logic        [           MEM_INDEX_W-1:0] o_fail_mem,
    output logic        [ADDR_W-MEM_COL_BITS-1:0]    o_fail_row,
    output logic        [                ADDR_W-1:0] o_tb_addr,
    output logic        [                      31:0] o_tb_wdata,
    output logic                                     o_tb_we,
    output logic        [              NUM_MEMS-1:0] o_tb_sel,
    input  logic        [              NUM_MEMS-1:0][31:0] i_tb_rdata
);

  // interface stub, replaced by the march engine
  assign o_busy     = 1'b0;
  assign o_done     = 1'b0;
  assign o_fail     = 1'b0;
  assign o_fail_mem = '0;
  assign o_fail_row = '0;
  assign o_tb_addr  = '0;
  assign o_tb_wdata = '0;
  assign o_tb_we    = 1'b0;
  assign o_tb_sel   = '0;

endmodule
