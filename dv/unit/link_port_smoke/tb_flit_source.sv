module tb_flit_source
  import sbr_pkg::*;
(
    input  logic  i_clk,
    output flit_t o_flit,
    output logic  o_valid,
    input  logic  i_ready
);

  flit_t       queue   [$];
  int unsigned gap_pct;
  int unsigned sent;

  initial begin
    o_flit  = '0;
    o_valid = 1'b0;
    gap_pct = 0;
    sent    = 0;
  end

  // offer queued flits in order, with optional gaps between them
  always @(posedge i_clk) begin
    if (o_valid && i_ready) begin
      void'(queue.pop_front());
      sent++;
    end
    if (queue.size() != 0 && !(o_valid && !i_ready) && $urandom_range(99) < gap_pct) begin
      o_valid <= 1'b0;
    end else if (queue.size() != 0) begin
      o_valid <= 1'b1;
      o_flit  <= queue[0];
    end else begin
      o_valid <= 1'b0;
    end
  end

  function automatic bit idle();
    return queue.size() == 0 && !o_valid;
  endfunction

endmodule
