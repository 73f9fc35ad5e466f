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

  // edge windows in cycles after the reference edge
  localparam int unsigned COUNT_W = 5;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W-1:0] BOUNDARY_MIN = COUNT_W'(CYCLES_PER_HALF - 2);
  localparam logic [COUNT_W-1:0] BOUNDARY_MAX = COUNT_W'(CYCLES_PER_HALF + 1);
  localparam logic [COUNT_W-1:0] MID_MIN = COUNT_W'(CYCLES_PER_BIT - 2);
  localparam logic [COUNT_W-1:0] MID_MAX = COUNT_W'(CYCLES_PER_BIT + 2);
  localparam logic [COUNT_W-1:0] LOW_LIMIT = MID_MAX + 1;
  localparam logic [COUNT_W-1:0] SYNC_MIN = COUNT_W'(2 * CYCLES_PER_BIT - 2);
  localparam logic [COUNT_W-1:0] SYNC_MAX = COUNT_W'(2 * CYCLES_PER_BIT + 2);
  localparam logic [COUNT_W-1:0] RUN_MIN = COUNT_W'(3 * CYCLES_PER_HALF - 2);
  localparam logic [COUNT_W-1:0] RUN_MAX = SYNC_MAX;

  logic               line_prev_r;
  logic               aligned_r;
  logic               aligned_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               bit_valid_r;
  logic               bit_valid_nxt;
  logic               sync_r;
  logic               sync_nxt;
  logic               violation_r;
  logic               violation_nxt;
  logic               edge_seen;
  logic               falling;

  assign edge_seen = i_line ^ line_prev_r;
  assign falling   = edge_seen & ~i_line;

  // edge classification
  // The count restarts at every mid-bit edge and sync fall, so a 2% rate
  // offset moves an edge by well under one cycle inside its window.
  always_comb begin
    aligned_nxt   = aligned_r;
    count_nxt     = (count_r == COUNT_MAX) ? count_r : count_r + 1'b1;
    bit_valid_nxt = 1'b0;
    sync_nxt      = 1'b0;
    violation_nxt = 1'b0;

    if (aligned_r) begin
      if (edge_seen) begin
        if (count_r >= MID_MIN && count_r <= MID_MAX) begin
          bit_valid_nxt = 1'b1;
          count_nxt     = 1;
        end else if (falling && count_r >= SYNC_MIN && count_r <= SYNC_MAX) begin
          sync_nxt  = 1'b1;
          count_nxt = 1;
        end else if (count_r < BOUNDARY_MIN || count_r > BOUNDARY_MAX) begin
          violation_nxt = 1'b1;
        end
      end else if ((count_r == LOW_LIMIT && !i_line) || count_r > SYNC_MAX) begin
        // no mid-bit edge, and only a sync may hold the line high this long
        violation_nxt = 1'b1;
      end

      if (violation_nxt) begin
        aligned_nxt = 1'b0;
        count_nxt   = edge_seen ? COUNT_W'(1) : COUNT_MAX;
      end
    end else if (edge_seen) begin
      // hunt: a high run of three or four half-bits ended by a fall
      count_nxt = 1;
      if (falling && count_r >= RUN_MIN && count_r <= RUN_MAX) begin
        sync_nxt    = 1'b1;
        aligned_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_prev_r <= 1'b0;
      aligned_r   <= 1'b0;
      count_r     <= COUNT_MAX;
      bit_valid_r <= 1'b0;
      sync_r      <= 1'b0;
      violation_r <= 1'b0;
    end else begin
      line_prev_r <= i_line;
      aligned_r   <= aligned_nxt;
      count_r     <= count_nxt;
      bit_valid_r <= bit_valid_nxt;
      sync_r      <= sync_nxt;
      violation_r <= violation_nxt;
    end
  end

  assign o_bit_valid = bit_valid_r;
  assign o_bit       = line_prev_r;
  assign o_sync      = sync_r;
  assign o_violation = violation_r;

`ifndef SYNTHESIS
  event_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_bit_valid, o_sync, o_violation}
  ));

  events_aligned_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bit_valid || o_sync) |-> aligned_r);

  bit_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bit_valid |=> !o_bit_valid [* (MID_MIN - 1)]);
`endif

endmodule
