module sbr_lbist_gen
  import sbr_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [GEN_W-1:0] i_seed,
    input logic             i_load,
    input logic             i_clear,
    input logic             i_step,
    input logic             i_inject,
    input logic             i_enable,

    output logic [NUM_CHAINS-1:0] o_chain_si
);

  logic [GEN_W-1:0] gen_r;
  logic [GEN_W-1:0] gen_nxt;
  logic [GEN_W-1:0] gen_stepped;
  logic [NUM_CHAINS-1:0] phase;
  logic [NUM_CHAINS-1:0] chain_si_r;

  // generator step, with the tester's bit injected in compressed scan
  assign gen_stepped = {gen_r[GEN_W-2:0], 1'b0}
      ^ (gen_r[GEN_W-1] ? GEN_POLY : '0)
      ^ (i_inject ? INJECT_MASK : '0);

  always_comb begin
    if (i_load) gen_nxt = i_seed;
    else if (i_clear) gen_nxt = '0;
    else if (i_step) gen_nxt = gen_stepped;
    else gen_nxt = gen_r;
  end

  // phase shifter
  always_comb begin
    for (int i = 0; i < int'(NUM_CHAINS); i++) begin
      phase[i] = gen_r[PS_TAPS[i][0]] ^ gen_r[PS_TAPS[i][1]] ^ gen_r[PS_TAPS[i][2]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r      <= '0;
      chain_si_r <= '0;
    end else begin
      gen_r      <= gen_nxt;
      chain_si_r <= i_enable ? phase : '0;
    end
  end

  assign o_chain_si = chain_si_r;

`ifndef SYNTHESIS
  // loaded from a seed and stepped without injection since
  logic seeded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seeded <= 1'b0;
    else if (i_load) seeded <= 1'b1;
    else if (i_clear || (i_step && i_inject)) seeded <= 1'b0;
  end

  assert_seed_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_seed != '0);

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assert_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_load |=> gen_r == $past(
      i_seed
  ));

  assert_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load && i_clear |=> gen_r == '0);

  assert_seeded_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seeded |-> gen_r != '0);

  assert_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_load && !i_clear && !i_step |-> gen_nxt == gen_r);

  assert_chain_si_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> o_chain_si == '0);
`endif

endmodule
