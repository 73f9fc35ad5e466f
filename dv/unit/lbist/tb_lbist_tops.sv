module tb_lbist_1;
  tb_lbist #(
      .NUM_CHAINS(1),
      .MAX_LENGTH(4096)
  ) u_tb ();
endmodule

module tb_lbist_32;
  tb_lbist #(
      .NUM_CHAINS(32),
      .MAX_LENGTH(128)
  ) u_tb ();
endmodule

module tb_lbist_40;
  tb_lbist #(
      .NUM_CHAINS(40),
      .MAX_LENGTH(64)
  ) u_tb ();
endmodule

module tb_lbist_64;
  tb_lbist #(
      .NUM_CHAINS(64),
      .MAX_LENGTH(64)
  ) u_tb ();
endmodule
