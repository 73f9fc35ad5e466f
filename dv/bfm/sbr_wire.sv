`timescale 1ns / 1ps

module sbr_wire #(
    parameter int unsigned SEED = 1
) (
    input  logic i_a,
    output logic o_b
);

  real delay_ns = 1.0;
  real half_bit_ns = 8.333;
  real flip_rate = 0.0;
  real jitter_ns = 0.0;
  bit cut = 1'b0;
  bit forced_flip = 1'b0;
  bit noise_flip = 1'b0;
  bit splice_on = 1'b0;
  logic splice_level = 1'b0;
  logic delayed = 1'b0;
  int unsigned rng = (SEED == 0) ? 32'h1234_5678 : SEED;
  longint unsigned edges = 0;
  longint unsigned flips = 0;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic real uniform();
    return real'(next_random()) / 4294967296.0;
  endfunction

  task automatic set_delay_ns(real value);
    delay_ns = value;
  endtask

  task automatic set_seed(int unsigned value);
    rng = (value == 0) ? 32'h1234_5678 : value;
  endtask

  task automatic set_half_bit_ns(real value);
    half_bit_ns = value;
  endtask

  task automatic set_flip_rate(real value);
    flip_rate = value;
  endtask

  task automatic set_cut(bit value);
    cut = value;
  endtask

  // one sample of jitter is one sender cycle, a quarter of a half-bit
  task automatic set_jitter(bit value);
    jitter_ns = value ? half_bit_ns / 4.0 : 0.0;
  endtask

  task automatic set_jitter_ns(real value);
    jitter_ns = value;
  endtask

  // invert the output for a given time, starting now
  task automatic flip_for_ns(real width_ns);
    forced_flip = 1'b1;
    flips++;
    #(width_ns);
    forced_flip = 1'b0;
  endtask

  task automatic flip_at_ns(real start_ns, real width_ns);
    fork
      begin
        #(start_ns);
        flip_for_ns(width_ns);
      end
    join_none
  endtask

  task automatic cut_for_ns(real width_ns);
    cut = 1'b1;
    #(width_ns);
    cut = 1'b0;
  endtask

  // drive the output with the given half-bits (bit 0 first) after start_ns
  task automatic splice(real start_ns, logic [63:0] halves, int unsigned count);
    fork
      begin
        #(start_ns);
        for (int unsigned i = 0; i < count; i++) begin
          splice_level = halves[i];
          splice_on = 1'b1;
          #(half_bit_ns);
        end
        splice_on = 1'b0;
      end
    join_none
  endtask

  // transport delay with optional edge jitter
  always @(i_a) begin
    automatic logic level = i_a;
    automatic real  wait_ns = delay_ns + ((jitter_ns > 0.0) ? uniform() * jitter_ns : 0.0);
    edges++;
    fork
      begin
        #(wait_ns);
        delayed = level;
      end
    join_none
  end

  // random half-bit flips on a free-running grid
  initial begin
    forever begin
      #(half_bit_ns);
      if (flip_rate > 0.0 && uniform() < flip_rate) begin
        noise_flip = 1'b1;
        flips++;
        #(half_bit_ns);
        noise_flip = 1'b0;
      end
    end
  end

  assign o_b = cut ? 1'b0 : splice_on ? splice_level : (delayed ^ noise_flip ^ forced_flip);

endmodule
