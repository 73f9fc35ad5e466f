module sbr_ram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(WORDS)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[WORDS];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) mem[i_addr] <= i_wdata;
    if (i_en && !i_we) rdata_r <= mem[i_addr];
  end

  assign o_rdata = rdata_r;

endmodule
