module tb_stream_source
  import sbr_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    output flit_t o_flit,
    output logic  o_valid,
    input  logic  i_ready,
    output logic  o_retag_head,
    output flit_t o_retag_orig
);

  localparam flit_t RETAGGED_FLIT = '{data: '0, kind: KIND_END_BAD};

  int unsigned gap_pct;
  int unsigned retag_pct;
  int unsigned retag_count;
  bit          reset_ends;

  initial begin
    o_flit       = '0;
    o_valid      = 1'b0;
    o_retag_head = 1'b0;
    o_retag_orig = '0;
    gap_pct      = 0;
    retag_pct    = 0;
    retag_count  = 0;
    reset_ends   = 1'b0;
  end

  // offer one flit until it is taken
  // While it waits it may be retagged to a bare END_BAD, as the receive
  // buffer does when a framing error cuts the packet. cut reports a reset.
  // Valid stays high after the handshake so that back-to-back flits assign
  // it once per cycle, because Verilator keeps the first of two
  // nonblocking assignments made in one time step by a timed task.
  task automatic send_flit(input flit_t flit, input bit may_retag, output bit retagged,
                           output bit cut);
    retagged = 1'b0;
    cut      = 1'b0;
    if (gap_pct != 0 && $urandom_range(99) < gap_pct) begin
      o_valid      <= 1'b0;
      o_retag_head <= 1'b0;
      do begin
        @(posedge i_clk);
        if (!i_rst_n) begin
          cut = 1'b1;
          return;
        end
      end while ($urandom_range(
          99
      ) < gap_pct);
    end else begin
      o_retag_head <= 1'b0;
    end
    o_flit  <= flit;
    o_valid <= 1'b1;
    forever begin
      @(posedge i_clk);
      // At the last reset edge the caller offers its next flit at once, and
      // a second nonblocking write to valid in this time step would be lost.
      if (!i_rst_n) begin
        cut = 1'b1;
        if (!reset_ends) begin
          o_valid      <= 1'b0;
          o_retag_head <= 1'b0;
        end
        return;
      end
      if (i_ready) break;
      if (may_retag && !retagged && $urandom_range(99) < retag_pct) begin
        retagged = 1'b1;
        retag_count++;
        o_flit <= RETAGGED_FLIT;
        if (flit.kind == KIND_HEAD) begin
          o_retag_head <= 1'b1;
          o_retag_orig <= flit;
        end
      end
    end
  endtask

  task automatic idle();
    o_valid      <= 1'b0;
    o_retag_head <= 1'b0;
  endtask

endmodule
