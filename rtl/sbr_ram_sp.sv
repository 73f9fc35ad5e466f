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

`ifdef SYNTHESIS
  if (WORDS != 256 || WIDTH != 32) begin : g_no_macro
    $error("no ASAP7 macro of this size");
  end

  fakeram7_256x32 u_macro (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
  );
`else
  logic [WIDTH-1:0] mem_r   [WORDS];
  logic [WIDTH-1:0] rdata_r;
  logic             read_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  // The macro does not hold rd_out after the cycle that follows a read, so
  // the model drives X in every other cycle to make a client that relies on a
  // hold fail in simulation. A two-state simulator turns the X into a value of
  // its own (a random one under --x-assign unique).
  assign o_rdata = read_r ? rdata_r : 'x;
`endif

`ifndef SYNTHESIS
  a_known_access :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
