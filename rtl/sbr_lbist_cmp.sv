module sbr_lbist_cmp
  import sbr_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CHAINS-1:0] i_chain_so,
    input logic [NUM_CHAINS-1:0] i_mask,

    input  logic              i_misr_clear,
    input  logic              i_misr_take,
    output logic [MISR_W-1:0] o_signature,

    output logic o_dat_tdo
);

  logic [NUM_CHAINS-1:0] chain_so_r;
  logic [NUM_CHAINS-1:0] masked;
  logic [MISR_W-1:0] folded;
  logic [MISR_W-1:0] misr_r;
  logic [MISR_W-1:0] misr_nxt;
  logic dat_tdo_r;

  // chain outputs are data from across the domain boundary and take no reset
  always_ff @(posedge i_clk) begin
    chain_so_r <= i_chain_so;
  end

  assign masked = chain_so_r & ~i_mask;

  // chain i onto bit i mod 32
  always_comb begin
    folded = '0;
    for (int i = 0; i < int'(NUM_CHAINS); i++) begin
      folded[i%MISR_W] = folded[i%MISR_W] ^ masked[i];
    end
  end

  always_comb begin
    if (i_misr_clear) misr_nxt = '0;
    else if (i_misr_take)
      misr_nxt = {misr_r[MISR_W-2:0], 1'b0} ^ (misr_r[MISR_W-1] ? MISR_POLY : '0) ^ folded;
    else misr_nxt = misr_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      misr_r    <= '0;
      dat_tdo_r <= 1'b0;
    end else begin
      misr_r    <= misr_nxt;
      dat_tdo_r <= ^masked;
    end
  end

  assign o_signature = misr_r;
  assign o_dat_tdo   = dat_tdo_r;

`ifndef SYNTHESIS
  assert_misr_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_misr_clear |=> o_signature == '0);

  assert_misr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_misr_clear && !i_misr_take |-> misr_nxt === misr_r);

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  // unmasked chains may carry unknown values, which these compare as values of their own
  assert_dat_tdo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_dat_tdo === $past(
      ^masked
  ));

  assert_fold_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ^folded === ^masked);
`endif

endmodule
