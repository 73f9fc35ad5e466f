module sbr_stage
  import sbr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_cmd_req,
    input  logic                    i_cmd_we,
    input  logic                    i_cmd_bank,
    input  logic [STAGE_ADDR_W-1:0] i_cmd_addr,
    input  logic [      FLIT_W-1:0] i_cmd_wdata,
    output logic                    o_cmd_grant,
    input  logic                    i_shift_req,
    input  logic                    i_shift_we,
    input  logic                    i_shift_bank,
    input  logic [STAGE_ADDR_W-1:0] i_shift_addr,
    input  logic [      FLIT_W-1:0] i_shift_wdata,
    output logic                    o_shift_grant,
    input  logic                    i_resp_req,
    input  logic                    i_resp_bank,
    input  logic [STAGE_ADDR_W-1:0] i_resp_addr,
    output logic                    o_resp_grant,
    output logic [NUM_BANKS-1:0][FLIT_W-1:0] o_rdata
);

  // interface stub, replaced by the staging store
  assign o_cmd_grant   = 1'b0;
  assign o_shift_grant = 1'b0;
  assign o_resp_grant  = 1'b0;
  assign o_rdata       = '0;

endmodule
