module sbr_apb
  import sbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    output logic             o_req,
    output logic             o_write,
    output reg_addr_t        o_addr,
    output logic      [31:0] o_wdata,
    input  logic             i_done,
    input  logic      [31:0] i_rdata,
    input  logic             i_error
);

  localparam int unsigned BYTE_BITS = 2;

  logic access_phase;

  assign access_phase = i_psel && i_penable;

  // the request drops in the cycle its answer is out, so the register
  // file never sees the finished transfer again
  assign o_req = access_phase && !i_done;
  assign o_write = i_pwrite;
  assign o_addr = i_paddr[BYTE_BITS+:REG_ADDR_W];
  assign o_wdata = i_pwdata;

  // the register file answer is a flop cleared by the reset, so PREADY is low
  // from the first clock edge of a reset
  assign o_pready = i_done;
  assign o_pslverr = i_done && i_error;
  assign o_prdata = i_rdata;

  // byte lanes within a word are ignored
  logic unused_byte_bits;
  assign unused_byte_bits = ^i_paddr[BYTE_BITS-1:0];

`ifndef SYNTHESIS
  // master side
  assume_setup_first :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_penable
  ) |-> $past(
      i_psel && !i_penable
  ));

  assume_enable_with_select :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assume_access_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && access_phase && !o_pready |=> access_phase && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ));

  // slave side
  assert_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access_phase);

  assert_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  assert_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  assert_request_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_req |=> o_pready || o_req);
`endif

endmodule
