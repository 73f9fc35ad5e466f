`timescale 1ns / 1ps

// lengths and capture values are set through functions, not parameters or wide ports, because
// a model per segment gave Verilator one copy of the module for every length, too many to build
module sbr_segment_bank #(
    parameter int unsigned NUM_SEGS = 8,
    parameter int unsigned MAX_LENGTH = 4096
) (
    input  logic                i_clk,
    input  logic [NUM_SEGS-1:0] i_sel,
    input  logic                i_capture,
    input  logic                i_shift,
    input  logic                i_update,
    input  logic                i_tdi,
    output logic [NUM_SEGS-1:0] o_tdo
);

  typedef logic [MAX_LENGTH-1:0] bits_t;

  int unsigned length[NUM_SEGS] = '{default: MAX_LENGTH};
  bits_t capture_value[NUM_SEGS] = '{default: '0};
  bits_t shift_reg[NUM_SEGS] = '{default: '0};
  bits_t update_reg[NUM_SEGS] = '{default: '0};
  int unsigned updates[NUM_SEGS] = '{default: 0};
  int unsigned captures[NUM_SEGS] = '{default: 0};
  int unsigned shifts[NUM_SEGS] = '{default: 0};
  int unsigned conflicts[NUM_SEGS] = '{default: 0};

  function automatic bits_t length_mask(int unsigned s);
    return (bits_t'(1) << length[s]) - 1;
  endfunction

  function automatic void set_length(int unsigned s, int unsigned bits);
    if (bits == 0 || bits > MAX_LENGTH) $fatal(1, "segment %0d: length %0d out of range", s, bits);
    length[s] = bits;
    capture_value[s] &= length_mask(s);
  endfunction

  function automatic void set_capture_value(int unsigned s, bits_t value);
    capture_value[s] = value & length_mask(s);
  endfunction

  // back to the power-up contents, for pins driven before the hub's reset took hold
  function automatic void clear();
    /*verilator unroll_disable*/
    for (int s = 0; s < NUM_SEGS; s++) begin
      shift_reg[s] = '0;
      update_reg[s] = '0;
      updates[s] = 0;
      captures[s] = 0;
      shifts[s] = 0;
      conflicts[s] = 0;
    end
  endfunction

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_tdo
    assign o_tdo[s] = shift_reg[s][0];
  end

  // two operations on one edge have no defined result, so they are counted instead
  always @(posedge i_clk) begin
    /*verilator unroll_disable*/
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (i_sel[s] === 1'b1) begin
        if ((i_capture === 1'b1) + (i_shift === 1'b1) + (i_update === 1'b1) > 1) conflicts[s]++;
        if (i_capture === 1'b1) begin
          shift_reg[s] <= capture_value[s];
          captures[s]++;
        end else if (i_shift === 1'b1) begin
          shift_reg[s] <= (shift_reg[s] >> 1) | (bits_t'(i_tdi) << (length[s] - 1));
          shifts[s]++;
        end else if (i_update === 1'b1) begin
          update_reg[s] <= shift_reg[s];
          updates[s]++;
        end
      end
    end
  end

endmodule
