`timescale 1ns / 1ps

module tb_chain_monitor #(
    parameter real HALF_NS = 8.333
) (
    input logic i_wire
);

  localparam logic [4:0] INFO_START = 5'h02;
  localparam logic [4:0] INFO_END = 5'h03;
  localparam logic [4:0] INFO_ABORT = 5'h04;
  localparam logic [4:0] INFO_XOFF = 5'h0a;
  localparam logic [4:0] INFO_XON = 5'h0b;

  real rise_ns = 0.0;
  real first_start_ns = -1.0;
  real last_start_ns = -1.0;
  real last_end_ns = -1.0;
  int unsigned n_symbols = 0;
  int unsigned n_start = 0;
  int unsigned n_end = 0;
  int unsigned n_abort = 0;
  int unsigned n_xoff = 0;
  int unsigned n_xon = 0;
  int unsigned n_bad = 0;
  bit in_packet = 1'b0;

  function automatic void arm();
    first_start_ns = -1.0;
    last_start_ns = -1.0;
    last_end_ns = -1.0;
  endfunction

  function automatic void record(logic [5:0] code, real start_ns, real end_ns);
    n_symbols++;
    if (^code) begin
      n_bad++;
      return;
    end
    case (code[4:0])
      INFO_START: begin
        n_start++;
        in_packet = 1'b1;
        if (first_start_ns < 0.0) first_start_ns = start_ns;
        last_start_ns = start_ns;
      end
      INFO_END: begin
        n_end++;
        in_packet   = 1'b0;
        last_end_ns = end_ns;
      end
      INFO_ABORT: begin
        n_abort++;
        in_packet = 1'b0;
      end
      INFO_XOFF: n_xoff++;
      INFO_XON:  n_xon++;
      default:   ;
    endcase
  endfunction

  always @(posedge i_wire) rise_ns = $realtime;

  // Three or four high half-bits end in the falling edge of a sync. The code
  // word is read in the middle of each first half-bit, so the monitor needs a
  // clean wire and the sender's half-bit time.
  always @(negedge i_wire) begin
    automatic real fall_ns = $realtime;
    automatic real high_ns = fall_ns - rise_ns;
    automatic logic [5:0] code = '0;
    if (high_ns > 2.5 * HALF_NS && high_ns < 4.5 * HALF_NS) begin
      for (int i = 0; i < 6; i++) begin
        #(fall_ns + (1.5 + 2.0 * i) * HALF_NS - $realtime);
        code[i] = !i_wire;
      end
      record(code, fall_ns - 3.0 * HALF_NS, fall_ns + 13.0 * HALF_NS);
    end
  end

endmodule
