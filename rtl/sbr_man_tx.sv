module sbr_man_tx
  import sbr_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_first,
    input  logic i_second,
    output logic o_next,
    output logic o_tx
);

  localparam int unsigned PHASE_W = $clog2(CYCLES_PER_BIT);
  localparam logic [PHASE_W-1:0] PHASE_REQUEST = PHASE_W'(CYCLES_PER_BIT - 2);
  localparam logic [PHASE_W-1:0] PHASE_LOAD = PHASE_W'(CYCLES_PER_BIT - 1);
  localparam logic [PHASE_W-1:0] PHASE_MID = PHASE_W'(CYCLES_PER_HALF - 1);

  logic [PHASE_W-1:0] phase_r;
  logic               tx_r;
  logic               tx_nxt;

  // The source picks the next bit two cycles ahead and holds both levels from
  // the load cycle through the mid-bit edge, so they come straight from its
  // flops and the second half needs no flop here.
  assign o_next = (phase_r == PHASE_REQUEST);

  always_comb begin
    tx_nxt = tx_r;
    if (phase_r == PHASE_LOAD) begin
      tx_nxt = i_first;
    end else if (phase_r == PHASE_MID) begin
      tx_nxt = i_second;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      tx_r    <= 1'b0;
    end else begin
      phase_r <= phase_r + 1'b1;
      tx_r    <= tx_nxt;
    end
  end

  assign o_tx = tx_r;

`ifndef SYNTHESIS
  initial begin
    assert (CYCLES_PER_BIT == 2 * CYCLES_PER_HALF && CYCLES_PER_BIT == 2 ** PHASE_W)
    else $error("bit time must be two half-bits and a power of two");
  end

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  a_second_half_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && phase_r == PHASE_LOAD |=> $stable(
      i_second
  ) [* CYCLES_PER_HALF]);

  // the wire only moves at a half-bit edge
  a_edges_on_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tx_r != tx_nxt) |-> (phase_r == PHASE_LOAD || phase_r == PHASE_MID));
`endif

endmodule
