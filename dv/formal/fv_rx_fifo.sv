module fv_rx_fifo
  import sbr_pkg::*;
#(
    parameter int unsigned INDEX_W = $clog2(FLIT_W)
) (
    input logic                     i_clk,
    input logic                     rst_n,
    input logic                     bit_write,
    input logic       [INDEX_W-1:0] bit_index,
    input logic                     flit_bit,
    input logic                     push,
    input flit_kind_e               push_kind,
    input logic                     abort,
    input logic                     ready,
    input logic                     pick
);

  localparam int unsigned DEPTH = BUF_DEPTH;
  localparam logic [FLIT_W-1:0] TRAILER_SEEN = FLIT_W'(1) << END_TRAILER_SEEN_BIT;
  localparam logic [INDEX_W:0] WHOLE_FLIT = (INDEX_W + 1)'(FLIT_W);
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
      .i_bit_write (bit_write),
      .i_bit_index (bit_index),
      .i_bit       (flit_bit),
      .i_push      (push),
      .i_push_kind (push_kind),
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

  logic is_end;

  assign is_end = (push_kind == KIND_END_GOOD) || (push_kind == KIND_END_BAD);

  // packet framing, observed only
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r <= 1'b0;
    end else if (abort) begin
      open_r <= 1'b0;
    end else if (push) begin
      open_r <= push_kind == KIND_HEAD || (push_kind == KIND_BODY && open_r);
    end
  end

  // bits of the flit in assembly arrive in wire order, and a flit cut short
  // starts again at bit 0
  logic [INDEX_W:0] assembly_bits_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      assembly_bits_r <= '0;
    end else if (push) begin
      assembly_bits_r <= '0;
    end else if (bit_write) begin
      assembly_bits_r <= (INDEX_W + 1)'(bit_index) + 1'b1;
    end
  end

  always_comb begin
    if (first_r) assume (!rst_n);
    if (!rst_n) assume (!push && !abort && !bit_write);
    if (push) assume (!full);
    if (bit_write) assume (!full && !push);
    if (bit_write) assume (bit_index == '0 || (INDEX_W + 1)'(bit_index) == assembly_bits_r);
    if (push && !is_end) assume (assembly_bits_r == WHOLE_FLIT);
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
  logic                 fill_r;
  logic                 track_r;
  flit_t                track_flit_r;
  logic  [CREDIT_W-1:0] track_ahead_r;
  logic                 track_newest_r;
  logic                 track_current_r;
  logic                 track_start;
  logic                 track_read;

  // A header or payload entry is picked at its first bit and its data filled
  // in as it arrives, an end entry at its push.
  assign track_start = !track_r && push && (fill_r || (pick && is_end));
  assign track_read  = track_r && track_ahead_r == '0 && model_read_entry;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fill_r          <= 1'b0;
      track_r         <= 1'b0;
      track_flit_r    <= BAD_END;
      track_ahead_r   <= '0;
      track_newest_r  <= 1'b0;
      track_current_r <= 1'b0;
    end else if (track_start) begin
      fill_r <= 1'b0;
      track_r <= 1'b1;
      track_flit_r.kind <= abort ? KIND_END_BAD : push_kind;
      if (abort || push_kind == KIND_END_GOOD) begin
        track_flit_r.data <= '0;
      end else if (push_kind == KIND_END_BAD) begin
        track_flit_r.data <= TRAILER_SEEN;
      end
      track_ahead_r   <= model_count_r - CREDIT_W'(model_read_entry);
      track_newest_r  <= 1'b1;
      track_current_r <= !abort && (push_kind == KIND_HEAD || (push_kind == KIND_BODY && open_r));
    end else if (!track_r) begin
      if (!fill_r && bit_write && bit_index == '0 && pick) begin
        fill_r <= 1'b1;
      end
      if (bit_write) begin
        track_flit_r.data[bit_index] <= flit_bit;
      end
    end else begin
      if (track_read) begin
        track_r <= 1'b0;
      end else if (model_read_entry) begin
        track_ahead_r <= track_ahead_r - 1'b1;
      end
      if (push) begin
        track_newest_r <= 1'b0;
      end
      if (abort || (push && push_kind != KIND_BODY)) begin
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
