module fv_rx_fifo_sva
  import sbr_pkg::*;
#(
    parameter int unsigned DEPTH   = BUF_DEPTH,
    parameter int unsigned INDEX_W = $clog2(FLIT_W)
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_bit_write,
    input logic       [ INDEX_W-1:0] i_bit_index,
    input logic                      i_bit,
    input logic                      i_push,
    input flit_kind_e                i_push_kind,
    input logic                      i_abort,
    input logic                      o_full,
    input flit_t                     o_flit,
    input logic                      o_valid,
    input logic                      i_ready,
    input logic       [CREDIT_W-1:0] o_count,
    input logic                      o_slot_freed
);

  localparam logic [CREDIT_W-1:0] FULL_COUNT = CREDIT_W'(DEPTH);
  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};
  localparam logic [FLIT_W-1:0] TRAILER_SEEN = FLIT_W'(1) << END_TRAILER_SEEN_BIT;
  localparam logic [INDEX_W:0] WHOLE_FLIT = (INDEX_W + 1)'(FLIT_W);

  logic is_end;

  assign is_end = (i_push_kind == KIND_END_GOOD) || (i_push_kind == KIND_END_BAD);

  // packet framing, observed only
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_abort) begin
      open_r <= 1'b0;
    end else if (i_push) begin
      open_r <= i_push_kind == KIND_HEAD || (i_push_kind == KIND_BODY && open_r);
    end
  end

  // bits of the flit in assembly arrive in wire order, and a flit cut short
  // starts again at bit 0
  logic [INDEX_W:0] assembly_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      assembly_bits_r <= '0;
    end else if (i_push) begin
      assembly_bits_r <= '0;
    end else if (i_bit_write) begin
      assembly_bits_r <= (INDEX_W + 1)'(i_bit_index) + 1'b1;
    end
  end

  // occupancy and pending end
  logic                model_read;
  logic                model_read_entry;
  logic [CREDIT_W-1:0] model_count_r;
  logic [CREDIT_W-1:0] model_count_nxt;
  logic                model_pending_r;

  assign model_read = o_valid && i_ready;
  assign model_read_entry = model_read && !model_pending_r;
  assign model_count_nxt = model_count_r + CREDIT_W'(i_push) - CREDIT_W'(model_read_entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r   <= '0;
      model_pending_r <= 1'b0;
    end else begin
      model_count_r <= model_count_nxt;
      if (i_abort && model_count_nxt == '0) begin
        model_pending_r <= 1'b1;
      end else if (model_read) begin
        model_pending_r <= 1'b0;
      end
    end
  end

  // one tagged entry at a time, picked by a free-running sequence
  logic  [         4:0] pick_r;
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
  assign track_start = !track_r && i_push && (fill_r || (pick_r[0] && is_end));
  assign track_read  = track_r && track_ahead_r == '0 && model_read_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r          <= 5'h15;
      fill_r          <= 1'b0;
      track_r         <= 1'b0;
      track_flit_r    <= BAD_END;
      track_ahead_r   <= '0;
      track_newest_r  <= 1'b0;
      track_current_r <= 1'b0;
    end else begin
      pick_r <= {pick_r[3:0], pick_r[4] ^ pick_r[2]};
      if (!track_r && !fill_r && i_bit_write && i_bit_index == '0 && pick_r[0]) begin
        fill_r <= 1'b1;
      end
      if (!track_r && i_bit_write) begin
        track_flit_r.data[i_bit_index] <= i_bit;
      end
      if (track_start) begin
        fill_r <= 1'b0;
        track_r <= 1'b1;
        track_flit_r.kind <= i_abort ? KIND_END_BAD : i_push_kind;
        if (i_abort || i_push_kind == KIND_END_GOOD) begin
          track_flit_r.data <= '0;
        end else if (i_push_kind == KIND_END_BAD) begin
          track_flit_r.data <= TRAILER_SEEN;
        end
        track_ahead_r <= model_count_r - CREDIT_W'(model_read_entry);
        track_newest_r <= 1'b1;
        track_current_r <= !i_abort && (i_push_kind == KIND_HEAD || (i_push_kind == KIND_BODY && open_r));
      end else if (track_r) begin
        if (track_read) begin
          track_r <= 1'b0;
        end else if (model_read_entry) begin
          track_ahead_r <= track_ahead_r - 1'b1;
        end
        if (i_push) begin
          track_newest_r <= 1'b0;
        end
        if (i_abort || (i_push && i_push_kind != KIND_BODY)) begin
          track_current_r <= 1'b0;
        end
        if (i_abort && !i_push && track_newest_r && !track_read) begin
          track_flit_r <= BAD_END;
        end
      end
    end
  end

  // stimulus
  m_push_not_full :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  m_bit_free_slot :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_bit_write |-> !o_full && !i_push);

  m_bits_in_order :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bit_write |-> i_bit_index == '0 || (INDEX_W + 1)'(i_bit_index) == assembly_bits_r);

  m_whole_flit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && !is_end |-> assembly_bits_r == WHOLE_FLIT);


  // checks
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= FULL_COUNT);

  a_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == model_count_r);

  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full == (model_count_r == FULL_COUNT));

  // a low i_rst_n is accepted at a reset edge, because disable iff can
  // already see a reset released by that edge as high there
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == (i_rst_n && (model_pending_r || model_count_r != '0)));

  a_pending_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && model_pending_r |-> o_flit == BAD_END);

  a_freed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_freed == model_read_entry);

  a_tagged_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_r |-> track_ahead_r < model_count_r);

  a_tagged_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_r && track_ahead_r == '0 && !model_pending_r |-> (o_valid || !i_rst_n)
      && o_flit == track_flit_r);

  // with the receive path framing, an abort never reaches an earlier packet
  a_earlier_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort && open_r && track_r && !track_current_r |-> !track_newest_r);

  c_retag_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) track_read && track_flit_r == BAD_END);

  c_pending_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) model_pending_r && model_read);

endmodule
