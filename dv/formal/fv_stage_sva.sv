module fv_stage_sva
  import sbr_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_cmd_req,
    input logic                                i_cmd_we,
    input logic                                i_cmd_bank,
    input logic [STAGE_ADDR_W-1:0]             i_cmd_addr,
    input logic [      FLIT_W-1:0]             i_cmd_wdata,
    input logic                                o_cmd_grant,
    input logic                                i_shift_req,
    input logic                                i_shift_we,
    input logic                                i_shift_bank,
    input logic [STAGE_ADDR_W-1:0]             i_shift_addr,
    input logic [      FLIT_W-1:0]             i_shift_wdata,
    input logic                                o_shift_grant,
    input logic                                i_resp_req,
    input logic                                i_resp_bank,
    input logic [STAGE_ADDR_W-1:0]             i_resp_addr,
    input logic                                o_resp_grant,
    input logic [   NUM_BANKS-1:0][FLIT_W-1:0] o_rdata
);

  logic [NUM_BANKS-1:0] shift_on;
  logic [NUM_BANKS-1:0] cmd_on;
  logic [NUM_BANKS-1:0] resp_on;
  logic [NUM_BANKS-1:0] read_on;
  logic [NUM_BANKS-1:0] cmd_free;
  logic [NUM_BANKS-1:0] resp_free;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign shift_on[bank] = o_shift_grant && i_shift_bank == 1'(bank);
    assign cmd_on[bank] = o_cmd_grant && i_cmd_bank == 1'(bank);
    assign resp_on[bank] = o_resp_grant && i_resp_bank == 1'(bank);
    assign read_on[bank] = shift_on[bank] && !i_shift_we || cmd_on[bank] && !i_cmd_we
        || resp_on[bank];
    assign cmd_free[bank] = !(i_shift_req && i_shift_bank == 1'(bank));
    assign resp_free[bank] = cmd_free[bank] && !(i_cmd_req && i_cmd_bank == 1'(bank));

    a_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(shift_on[bank]) + 32'(cmd_on[bank]) + 32'(resp_on[bank]) <= 1);

    // the cycle after a read of a written word shows its last write
    logic [         FLIT_W-1:0] shadow_r       [STAGE_RAM_WORDS];
    logic [STAGE_RAM_WORDS-1:0] shadow_known_r;
    logic                       read_known_q;
    logic [         FLIT_W-1:0] read_data_q;
    logic                       write_on;
    logic [   STAGE_ADDR_W-1:0] write_addr;
    logic [   STAGE_ADDR_W-1:0] read_addr;

    assign write_on   = shift_on[bank] && i_shift_we || cmd_on[bank] && i_cmd_we;
    assign write_addr = shift_on[bank] ? i_shift_addr : i_cmd_addr;
    assign read_addr  = shift_on[bank] ? i_shift_addr : cmd_on[bank] ? i_cmd_addr : i_resp_addr;

    always_ff @(posedge i_clk) begin
      read_known_q <= i_rst_n && read_on[bank] && shadow_known_r[read_addr];
      read_data_q  <= shadow_r[read_addr];
      if (i_rst_n && write_on) begin
        shadow_r[write_addr]       <= shift_on[bank] ? i_shift_wdata : i_cmd_wdata;
        shadow_known_r[write_addr] <= 1'b1;
      end
    end

    initial shadow_known_r = '0;

    a_read_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_known_q |-> o_rdata[bank] === read_data_q);

    c_write_after_read :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) read_known_q && write_on);
  end

  // a low i_rst_n is accepted at a reset edge, because disable iff can
  // already see a reset released by that edge as high there
  a_shift_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_shift_req || o_shift_grant || !i_rst_n);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_shift_grant || i_shift_req) && (!o_cmd_grant || i_cmd_req) && (!o_resp_grant || i_resp_req));

  a_cmd_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_cmd_req && cmd_free[i_cmd_bank]) || o_cmd_grant || !i_rst_n);

  a_resp_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_resp_req && resp_free[i_resp_bank]) || o_resp_grant || !i_rst_n);

endmodule
