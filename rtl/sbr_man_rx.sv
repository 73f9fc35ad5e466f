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

  localparam int unsigned PHASE_W = $clog2(CYCLES_PER_BIT);
  localparam int unsigned HALF_W = $clog2(CYCLES_PER_HALF);
  localparam int unsigned RUN_W = 3;

  // edge position within a half-bit, centred between ON_TIME and ON_TIME + 1
  localparam logic [HALF_W-1:0] EARLY = '1;
  localparam logic [HALF_W-1:0] ON_TIME = '0;
  localparam logic [HALF_W-1:0] SAMPLE = HALF_W'(CYCLES_PER_HALF / 2);
  localparam logic [PHASE_W-1:0] PHASE_STEP = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] PHASE_SKIP = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] HALF_SHIFT = PHASE_W'(CYCLES_PER_HALF);

  // runs of equal half-bits
  localparam logic [RUN_W-1:0] RUN_ONE = RUN_W'(1);
  localparam logic [RUN_W-1:0] RUN_PAIR = RUN_W'(2);
  localparam logic [RUN_W-1:0] RUN_SYNC_MIN = RUN_W'(3);
  localparam logic [RUN_W-1:0] RUN_SYNC_MAX = RUN_W'(4);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  logic               line_prev_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_nxt;
  logic               drift_late_r;
  logic               drift_late_nxt;
  logic               last_hold_r;
  logic               last_hold_nxt;
  logic               half_r;
  logic [  RUN_W-1:0] run_r;
  logic [  RUN_W-1:0] run_nxt;
  logic               hunt_r;
  logic               hunt_nxt;
  logic               bit_valid_r;
  logic               bit_valid_nxt;
  logic               sync_r;
  logic               sync_nxt;
  logic               violation_r;
  logic               violation_nxt;

  logic               edge_seen;
  logic [ HALF_W-1:0] position;
  logic               hold;
  logic               skip;
  logic               sample;
  logic               second_half;
  logic               same;
  logic               shift;
  logic               sync_run;
  logic               code_break;

  assign edge_seen = i_line ^ line_prev_r;
  assign position  = phase_r[HALF_W-1:0];

  // phase tracking
  // An edge is on time at ON_TIME or one cycle later, and an edge anywhere
  // else moves the phase by one cycle. With a cycle of jitter an edge lands on
  // either, and leaving both uncorrected would let a 2% rate offset walk the
  // phase out of the window, so only the one on the side away from the offset
  // is left alone. Two corrections in a row the same way reveal that side.
  always_comb begin
    hold           = 1'b0;
    skip           = 1'b0;
    drift_late_nxt = drift_late_r;
    last_hold_nxt  = last_hold_r;

    if (edge_seen) begin
      if (drift_late_r) begin
        hold = (position != ON_TIME) && (position != EARLY);
        skip = (position == EARLY);
      end else begin
        hold = (position == SAMPLE);
        skip = (position == ON_TIME) || (position == EARLY);
      end
    end

    if (hold || skip) begin
      last_hold_nxt = hold;
      if (drift_late_r && skip && !last_hold_r) begin
        drift_late_nxt = 1'b0;
      end else if (!drift_late_r && hold && last_hold_r) begin
        drift_late_nxt = 1'b1;
      end
    end
  end

  // half-bit samples, taken in the middle of each half
  assign sample = (position == SAMPLE) && !hold;
  assign second_half = (phase_r[PHASE_W-1:HALF_W] == '0);
  assign same = (i_line == half_r);
  assign sync_run = !i_line && half_r && run_r >= RUN_SYNC_MIN && run_r <= RUN_SYNC_MAX;

  // a bit with two low halves, three low halves, five high halves, or two
  // high halves that do not start a sync
  assign code_break  = (second_half ? (!i_line && same) : (!i_line && run_r >= RUN_PAIR)) ||
      (i_line && same && run_r >= RUN_SYNC_MAX);

  always_comb begin
    run_nxt       = run_r;
    hunt_nxt      = hunt_r;
    shift         = 1'b0;
    bit_valid_nxt = 1'b0;
    sync_nxt      = 1'b0;
    violation_nxt = 1'b0;

    if (sample) begin
      run_nxt = !same ? RUN_ONE : (run_r == RUN_MAX) ? run_r : run_r + 1'b1;

      if (sync_run && (hunt_r || second_half)) begin
        // sync: its low half-bit is the second half of a bit
        sync_nxt = 1'b1;
        hunt_nxt = 1'b0;
        shift    = !second_half;
      end else if (hunt_r) begin
        // two equal half-bits straddle a bit boundary, so the one after them
        // is a second half
        if (!same && run_r == RUN_PAIR) begin
          bit_valid_nxt = 1'b1;
          hunt_nxt      = 1'b0;
          shift         = !second_half;
        end
      end else if (code_break) begin
        violation_nxt = 1'b1;
        hunt_nxt      = 1'b1;
        run_nxt       = RUN_ONE;
      end else if (second_half && !same) begin
        bit_valid_nxt = 1'b1;
      end
    end
  end

  always_comb begin
    phase_nxt = phase_r;
    if (!hold) begin
      phase_nxt = phase_r + (skip ? PHASE_SKIP : PHASE_STEP) + (shift ? HALF_SHIFT : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_prev_r  <= 1'b0;
      phase_r      <= '0;
      drift_late_r <= 1'b0;
      last_hold_r  <= 1'b0;
      half_r       <= 1'b0;
      run_r        <= RUN_MAX;
      hunt_r       <= 1'b1;
      bit_valid_r  <= 1'b0;
      sync_r       <= 1'b0;
      violation_r  <= 1'b0;
    end else begin
      line_prev_r  <= i_line;
      phase_r      <= phase_nxt;
      drift_late_r <= drift_late_nxt;
      last_hold_r  <= last_hold_nxt;
      run_r        <= run_nxt;
      hunt_r       <= hunt_nxt;
      bit_valid_r  <= bit_valid_nxt;
      sync_r       <= sync_nxt;
      violation_r  <= violation_nxt;
      if (sample) begin
        half_r <= i_line;
      end
    end
  end

  assign o_bit_valid = bit_valid_r;
  assign o_bit       = half_r;
  assign o_sync      = sync_r;
  assign o_violation = violation_r;

`ifndef SYNTHESIS
  initial begin
    assert (CYCLES_PER_BIT == 2 * CYCLES_PER_HALF && CYCLES_PER_HALF == 4)
    else $error("the edge windows are laid out for four-cycle half-bits");
  end

  event_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_bit_valid, o_sync, o_violation}
  ));

  events_aligned_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bit_valid || o_sync) |-> !hunt_r);

  // a skip never passes over a sample point
  skip_clear_of_sample_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> position != SAMPLE - 1'b1);

  bit_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bit_valid |=> !o_bit_valid [* (CYCLES_PER_BIT - 3)]);
`endif

endmodule
