module fv_stage
  import sbr_pkg::*;
(
    input logic                    i_clk,
    input logic                    rst_n,
    input logic                    cmd_req,
    input logic                    cmd_we,
    input logic                    cmd_bank,
    input logic [STAGE_ADDR_W-1:0] cmd_addr,
    input logic [      FLIT_W-1:0] cmd_wdata,
    input logic                    shift_req,
    input logic                    shift_we,
    input logic                    shift_bank,
    input logic [STAGE_ADDR_W-1:0] shift_addr,
    input logic [      FLIT_W-1:0] shift_wdata,
    input logic                    resp_req,
    input logic                    resp_bank,
    input logic [STAGE_ADDR_W-1:0] resp_addr
);

  logic                             cmd_grant;
  logic                             shift_grant;
  logic                             resp_grant;
  logic [NUM_BANKS-1:0][FLIT_W-1:0] rdata;

  sbr_stage u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cmd_req    (cmd_req),
      .i_cmd_we     (cmd_we),
      .i_cmd_bank   (cmd_bank),
      .i_cmd_addr   (cmd_addr),
      .i_cmd_wdata  (cmd_wdata),
      .o_cmd_grant  (cmd_grant),
      .i_shift_req  (shift_req),
      .i_shift_we   (shift_we),
      .i_shift_bank (shift_bank),
      .i_shift_addr (shift_addr),
      .i_shift_wdata(shift_wdata),
      .o_shift_grant(shift_grant),
      .i_resp_req   (resp_req),
      .i_resp_bank  (resp_bank),
      .i_resp_addr  (resp_addr),
      .o_resp_grant (resp_grant),
      .o_rdata      (rdata)
  );

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!rst_n);
  end

  // accesses that win each bank
  logic [NUM_BANKS-1:0] shift_on;
  logic [NUM_BANKS-1:0] cmd_on;
  logic [NUM_BANKS-1:0] resp_on;
  logic [NUM_BANKS-1:0] read_on;
  logic [NUM_BANKS-1:0] cmd_free;
  logic [NUM_BANKS-1:0] resp_free;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign shift_on[bank] = shift_grant && shift_bank == 1'(bank);
    assign cmd_on[bank] = cmd_grant && cmd_bank == 1'(bank);
    assign resp_on[bank] = resp_grant && resp_bank == 1'(bank);
    assign read_on[bank] = shift_on[bank] && !shift_we || cmd_on[bank] && !cmd_we || resp_on[bank];
    assign cmd_free[bank] = !(shift_req && shift_bank == 1'(bank));
    assign resp_free[bank] = cmd_free[bank] && !(cmd_req && cmd_bank == 1'(bank));
  end

  // word and data of each bank's write, and of a read of that word in the next cycle
  logic [NUM_BANKS-1:0]                   write_on;
  logic [NUM_BANKS-1:0][STAGE_ADDR_W-1:0] write_addr;
  logic [NUM_BANKS-1:0][      FLIT_W-1:0] write_data;
  logic [NUM_BANKS-1:0][STAGE_ADDR_W-1:0] read_addr;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_access
    assign write_on[bank]   = shift_on[bank] && shift_we || cmd_on[bank] && cmd_we;
    assign write_addr[bank] = shift_on[bank] ? shift_addr : cmd_addr;
    assign write_data[bank] = shift_on[bank] ? shift_wdata : cmd_wdata;
    assign read_addr[bank]  = shift_on[bank] ? shift_addr : cmd_on[bank] ? cmd_addr : resp_addr;
  end

  logic [NUM_BANKS-1:0]                   any_read_q;
  logic [NUM_BANKS-1:0][      FLIT_W-1:0] rdata_q;
  logic [NUM_BANKS-1:0]                   written_q;
  logic [NUM_BANKS-1:0][STAGE_ADDR_W-1:0] written_addr_q;
  logic [NUM_BANKS-1:0][      FLIT_W-1:0] written_data_q;
  logic [NUM_BANKS-1:0]                   reread_q;
  logic [NUM_BANKS-1:0][      FLIT_W-1:0] reread_data_q;

  always_ff @(posedge i_clk) begin
    any_read_q     <= read_on;
    rdata_q        <= rdata;
    written_q      <= write_on;
    written_addr_q <= write_addr;
    written_data_q <= write_data;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      reread_q[bank] <= written_q[bank] && read_on[bank] && read_addr[bank] == written_addr_q[bank];
    end
    reread_data_q <= written_data_q;
  end

  always_comb begin
    if (!first_r) begin
      a_read_data_0 : assert (!reread_q[0] || rdata[0] == reread_data_q[0]);
      a_read_data_1 : assert (!reread_q[1] || rdata[1] == reread_data_q[1]);
    end
    if (!rst_n) begin
      a_no_grant_in_reset : assert (!shift_grant && !cmd_grant && !resp_grant);
    end
    if (rst_n) begin
      a_shift_granted : assert (!shift_req || shift_grant);
      a_grant_requested :
      assert ((!shift_grant || shift_req) && (!cmd_grant || cmd_req) && (!resp_grant || resp_req));
      a_one_owner_0 : assert (32'(shift_on[0]) + 32'(cmd_on[0]) + 32'(resp_on[0]) <= 1);
      a_one_owner_1 : assert (32'(shift_on[1]) + 32'(cmd_on[1]) + 32'(resp_on[1]) <= 1);
      a_cmd_no_wait : assert (!(cmd_req && cmd_free[cmd_bank]) || cmd_grant);
      a_resp_no_wait : assert (!(resp_req && resp_free[resp_bank]) || resp_grant);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_write_after_read : cover (reread_q[0] && write_on[0]);
      c_read_changes : cover (any_read_q[1] && rdata[1] != rdata_q[1]);
      c_both_banks : cover (shift_on[0] && cmd_on[1]);
    end
  end

endmodule
