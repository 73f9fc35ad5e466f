module sbr_stage
  import sbr_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_cmd_req,
    input  logic                                i_cmd_we,
    input  logic                                i_cmd_bank,
    input  logic [STAGE_ADDR_W-1:0]             i_cmd_addr,
    input  logic [      FLIT_W-1:0]             i_cmd_wdata,
    output logic                                o_cmd_grant,
    input  logic                                i_shift_req,
    input  logic                                i_shift_we,
    input  logic                                i_shift_bank,
    input  logic [STAGE_ADDR_W-1:0]             i_shift_addr,
    input  logic [      FLIT_W-1:0]             i_shift_wdata,
    output logic                                o_shift_grant,
    input  logic                                i_resp_req,
    input  logic                                i_resp_bank,
    input  logic [STAGE_ADDR_W-1:0]             i_resp_addr,
    output logic                                o_resp_grant,
    output logic [   NUM_BANKS-1:0][FLIT_W-1:0] o_rdata
);

  // requests per bank; nothing is accepted in reset
  logic [NUM_BANKS-1:0] shift_hit;
  logic [NUM_BANKS-1:0] cmd_hit;
  logic [NUM_BANKS-1:0] resp_hit;

  // owner of each ram port, commit engine first
  logic [NUM_BANKS-1:0] cmd_owner;
  logic [NUM_BANKS-1:0] resp_owner;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                    ram_en;
    logic                    ram_we;
    logic [STAGE_ADDR_W-1:0] ram_addr;
    logic [      FLIT_W-1:0] ram_wdata;

    assign shift_hit[bank] = i_rst_n && i_shift_req && (i_shift_bank == 1'(bank));
    assign cmd_hit[bank] = i_rst_n && i_cmd_req && (i_cmd_bank == 1'(bank));
    assign resp_hit[bank] = i_rst_n && i_resp_req && (i_resp_bank == 1'(bank));

    assign cmd_owner[bank] = cmd_hit[bank] && !shift_hit[bank];
    assign resp_owner[bank] = resp_hit[bank] && !shift_hit[bank] && !cmd_hit[bank];

    assign ram_en = shift_hit[bank] || cmd_hit[bank] || resp_hit[bank];

    always_comb begin
      if (shift_hit[bank]) begin
        ram_we   = i_shift_we;
        ram_addr = i_shift_addr;
      end else if (cmd_hit[bank]) begin
        ram_we   = i_cmd_we;
        ram_addr = i_cmd_addr;
      end else begin
        ram_we   = 1'b0;
        ram_addr = i_resp_addr;
      end
    end

    assign ram_wdata = shift_hit[bank] ? i_shift_wdata : i_cmd_wdata;

    sbr_ram_sp #(
        .WORDS(STAGE_RAM_WORDS),
        .WIDTH(FLIT_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(o_rdata[bank])
    );
  end

  assign o_shift_grant = |shift_hit;
  assign o_cmd_grant   = |cmd_owner;
  assign o_resp_grant  = |resp_owner;

`ifndef SYNTHESIS
  initial begin
    assert (NUM_BANKS == 2)
    else $error("bank select is one bit wide");
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_one_owner_per_ram :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {shift_hit[bank], cmd_hit[bank], resp_hit[bank]}
    ));
  end

  // a low i_rst_n is accepted at a reset edge, because disable iff can
  // already see a reset released by that edge as high there
  a_shift_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_shift_req |-> o_shift_grant || !i_rst_n);

  // the protocol keeps the requesters on different banks, so the wait bound
  // of the command engine and the response builder is zero cycles
  a_cmd_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_req |-> o_cmd_grant || !i_rst_n);

  a_resp_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_req |-> o_resp_grant || !i_rst_n);

  a_known_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_shift_req, i_cmd_req, i_resp_req}
  ));
`endif

endmodule
