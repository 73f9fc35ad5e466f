module sbr_iae_shift
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_SEGS = 32
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_start_bank,
    input  logic [   ARG_SEG_W-1:0] i_start_seg,
    input  logic [ SHIFT_LEN_W-1:0] i_start_length,
    input  logic                    i_start_capture,
    input  logic                    i_stop,
    output logic                    o_busy,
    output logic                    o_bank,
    output logic [ ARG_CHUNK_W-1:0] o_last_chunk,
    output logic                    o_done,
    output logic                    o_abort,
    output logic                    o_ram_req,
    output logic                    o_ram_we,
    output logic [STAGE_ADDR_W-1:0] o_ram_addr,
    output logic [      FLIT_W-1:0] o_ram_wdata,
    input  logic [      FLIT_W-1:0] i_ram_rdata,
    output logic [    NUM_SEGS-1:0] o_seg_sel,
    output logic                    o_seg_capture,
    output logic                    o_seg_shift,
    output logic                    o_seg_update,
    output logic                    o_seg_tdi,
    input  logic [    NUM_SEGS-1:0] i_seg_tdo
);

  // interface stub, replaced by the commit engine
  assign o_busy        = 1'b0;
  assign o_bank        = 1'b0;
  assign o_last_chunk  = '0;
  assign o_done        = 1'b0;
  assign o_abort       = 1'b0;
  assign o_ram_req     = 1'b0;
  assign o_ram_we      = 1'b0;
  assign o_ram_addr    = '0;
  assign o_ram_wdata   = '0;
  assign o_seg_sel     = '0;
  assign o_seg_capture = 1'b0;
  assign o_seg_shift   = 1'b0;
  assign o_seg_update  = 1'b0;
  assign o_seg_tdi     = 1'b0;

endmodule
