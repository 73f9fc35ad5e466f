module fv_rx_fifo
  import sbr_pkg::*;
(
    input logic  i_clk,
    input logic  rst_n,
    input logic  push,
    input flit_t push_flit,
    input logic  abort,
    input logic  ready,
    input logic  pick
);

  localparam int unsigned DEPTH = BUF_DEPTH;
  localparam logic [CREDIT_W-1:0] FULL_COUNT = CREDIT_W'(DEPTH);
  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  logic                 full;
  flit_t                flit;
  logic                 valid;
  logic  [CREDIT_W-1:0] count;
  logic                 slot_freed;

  sbr_rx_fifo #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push      (push),
      .i_push_flit (push_flit),
      .i_abort     (abort),
      .o_full      (full),
      .o_flit      (flit),
      .o_valid     (valid),
      .i_ready     (ready),
      .o_count     (count),
      .o_slot_freed(slot_freed)
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // packet framing, observed only
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r <= 1'b0;
    end else if (abort) begin
      open_r <= 1'b0;
    end else if (push) begin
      open_r <= push_flit.kind == KIND_HEAD || (push_flit.kind == KIND_BODY && open_r);
    end
  end

  always_comb begin
    if (first_r) assume (!rst_n);
    if (!rst_n) assume (!push && !abort);
    if (push) assume (!full);
  end

  // occupancy and pending end
  logic                model_read;
  logic                model_read_entry;
  logic [CREDIT_W-1:0] model_count_r;
  logic [CREDIT_W-1:0] model_count_nxt;
  logic                model_pending_r;

  assign model_read = valid && ready;
  assign model_read_entry = model_read && !model_pending_r;
  assign model_count_nxt = model_count_r + CREDIT_W'(push) - CREDIT_W'(model_read_entry);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      model_count_r   <= '0;
      model_pending_r <= 1'b0;
    end else begin
      model_count_r <= model_count_nxt;
      if (abort && model_count_nxt == '0) begin
        model_pending_r <= 1'b1;
      end else if (model_read) begin
        model_pending_r <= 1'b0;
      end
    end
  end

  // one tagged entry
  // An abort with a push in the same cycle turns the pushed flit into the bad
  // end. The receive path never does this, the unit testbench does.
  logic                 track_r;
  flit_t                track_flit_r;
  logic  [CREDIT_W-1:0] track_ahead_r;
  logic                 track_newest_r;
  logic                 track_current_r;
  logic                 track_start;
  logic                 track_read;

  assign track_start = !track_r && push && pick;
  assign track_read  = track_r && track_ahead_r == '0 && model_read_entry;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      track_r         <= 1'b0;
      track_flit_r    <= BAD_END;
      track_ahead_r   <= '0;
      track_newest_r  <= 1'b0;
      track_current_r <= 1'b0;
    end else if (track_start) begin
      track_r <= 1'b1;
      track_flit_r <= abort ? BAD_END : push_flit;
      track_ahead_r <= model_count_r - CREDIT_W'(model_read_entry);
      track_newest_r <= 1'b1;
      track_current_r <= !abort && (push_flit.kind == KIND_HEAD || (push_flit.kind == KIND_BODY && open_r));
    end else if (track_r) begin
      if (track_read) begin
        track_r <= 1'b0;
      end else if (model_read_entry) begin
        track_ahead_r <= track_ahead_r - 1'b1;
      end
      if (push) begin
        track_newest_r <= 1'b0;
      end
      if (abort || (push && push_flit.kind != KIND_BODY)) begin
        track_current_r <= 1'b0;
      end
      if (abort && !push && track_newest_r && !track_read) begin
        track_flit_r <= BAD_END;
      end
    end
  end

  // checks
  always_comb begin
    if (rst_n && !first_r) begin
      a_count_bound : assert (count <= FULL_COUNT);
      a_count_model : assert (count == model_count_r);
      a_full : assert (full == (model_count_r == FULL_COUNT));
      a_valid : assert (valid == (model_pending_r || model_count_r != '0));
      a_pending_first : assert (!(valid && model_pending_r) || flit == BAD_END);
      a_freed_once : assert (slot_freed == model_read_entry);
      a_tagged_held : assert (!track_r || track_ahead_r < model_count_r);
      a_tagged_order :
      assert (!(track_r && track_ahead_r == '0 && !model_pending_r) || (valid && flit == track_flit_r));
      a_earlier_kept :
      assert (!(abort && open_r && track_r && !track_current_r) || !track_newest_r);
    end
  end

  // reachability
  always_comb begin
    if (rst_n && !first_r) begin
      c_retag_read : cover (track_read && track_flit_r == BAD_END && track_ahead_r == '0);
      c_pending_read : cover (model_pending_r && model_read && push);
      c_full_read : cover (full && track_read);
    end
  end

endmodule
