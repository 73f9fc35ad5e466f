module tb_stream_sink (
    input  logic i_clk,
    output logic o_ready
);

  int unsigned ready_pct;

  initial begin
    ready_pct = 100;
    o_ready   = 1'b0;
  end

  always @(posedge i_clk) begin
    o_ready <= $urandom_range(99) < ready_pct;
  end

endmodule
