`timescale 1ns / 1ps

module tb_lbist_model;
  import sbr_domain_pkg::*;
  import sbr_lbist_model_pkg::*;

  localparam int unsigned NUM_CHAINS = 4;
  localparam int unsigned MAX_LENGTH = 16;

  logic clk = 0;
  logic wake = 1;
  logic test_mode = 0;
  logic scan_en = 0;
  logic clk_en = 0;
  logic [NUM_CHAINS-1:0] chain_si = '0;
  logic [NUM_CHAINS-1:0] chain_so;

  always #1 clk = ~clk;

  sbr_domain #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_LENGTH(MAX_LENGTH)
  ) u_domain (
      .i_clk      (clk),
      .i_wake     (wake),
      .i_test_mode(test_mode),
      .i_scan_en  (scan_en),
      .i_clk_en   (clk_en),
      .i_chain_si (chain_si),
      .o_chain_so (chain_so)
  );

  initial begin
    automatic sbr_domain_cfg cfg = new(NUM_CHAINS);
    lbm_lbist model;
    for (int c = 0; c < NUM_CHAINS; c++) cfg.set_length(c, MAX_LENGTH - c);
    cfg.draw_table(3);
    u_domain.configure(cfg);
    model = new(NUM_CHAINS, cfg);
    repeat (10) @(posedge clk);
    $display("PASS");
    $finish;
  end
endmodule
