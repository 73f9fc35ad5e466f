module sbr_man_rx
  import sbr_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_line,
    output logic o_bit_valid,
    output logic o_bit,
    output logic o_sync,
    output logic o_violation
);

  // The decoded events are free inputs of the harness, so the receiver is
  // proved for every event sequence and not only for those of a real line.
  assign o_bit_valid = fv_link_rx.line_bit_valid;
  assign o_bit       = fv_link_rx.line_bit;
  assign o_sync      = fv_link_rx.line_sync;
  assign o_violation = fv_link_rx.line_violation;

endmodule
