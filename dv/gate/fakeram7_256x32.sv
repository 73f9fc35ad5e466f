`timescale 1ns / 1ps

// simulation model of the staging RAM macro, pins as in its LEF and Liberty views
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem_r   [256];
  logic [31:0] rdata_r;
  logic        read_r;

  always_ff @(posedge clk) begin
    read_r <= ce_in && !we_in;
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rdata_r <= mem_r[addr_in];
    end
  end

  // rd_out is valid only in the cycle after a read, as in the RAM wrapper's own model
  assign rd_out = read_r ? rdata_r : 'x;

  a_known_access :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));

endmodule
