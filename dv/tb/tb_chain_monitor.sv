`timescale 1ns / 1ps

module tb_chain_monitor #(
    parameter real HALF_NS = 8.333
) (
    input logic i_wire
);

  localparam logic [4:0] INFO_IDLE = 5'h01;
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
  real half_ns = HALF_NS;

  // busy time is every moment the wire carries something other than IDLE
  bit busy_armed = 1'b0;
  bit busy_on = 1'b0;
  real busy_from_ns = 0.0;
  real busy_to_ns = 0.0;
  real idle_ns = 0.0;
  real idle_to_end_ns = 0.0;

  function automatic void set_half_ns(real value);
    half_ns = value;
  endfunction

  // the window runs from the next START to the last END before busy_stop
  function automatic void busy_arm();
    busy_armed = 1'b1;
    busy_on = 1'b0;
    idle_ns = 0.0;
    idle_to_end_ns = 0.0;
  endfunction

  function automatic real busy_fraction();
    real span = busy_to_ns - busy_from_ns;
    if (!busy_on || span <= 0.0) return 0.0;
    return 1.0 - idle_to_end_ns / span;
  endfunction

  function automatic void busy_stop();
    busy_armed = 1'b0;
  endfunction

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
    if (busy_on && busy_armed && code[4:0] == INFO_IDLE) idle_ns += end_ns - start_ns;
    case (code[4:0])
      INFO_START: begin
        if (busy_armed && !busy_on) begin
          busy_on = 1'b1;
          busy_from_ns = start_ns;
        end
        n_start++;
        in_packet = 1'b1;
        if (first_start_ns < 0.0) first_start_ns = start_ns;
        last_start_ns = start_ns;
      end
      INFO_END: begin
        if (busy_on && busy_armed) begin
          busy_to_ns = end_ns;
          idle_to_end_ns = idle_ns;
        end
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
    if (high_ns > 2.5 * half_ns && high_ns < 4.5 * half_ns) begin
      for (int i = 0; i < 6; i++) begin
        #(fall_ns + (1.5 + 2.0 * i) * half_ns - $realtime);
        code[i] = !i_wire;
      end
      record(code, fall_ns - 3.0 * half_ns, fall_ns + 13.0 * half_ns);
    end
  end

endmodule
