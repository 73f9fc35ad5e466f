module fv_rx_fifo_sva
  import sbr_pkg::*;
#(
    parameter int unsigned DEPTH = BUF_DEPTH
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_push,
    input flit_t                i_push_flit,
    input logic                 i_abort,
    input logic                 o_full,
    input flit_t                o_flit,
    input logic                 o_valid,
    input logic                 i_ready,
    input logic  [CREDIT_W-1:0] o_count,
    input logic                 o_slot_freed
);

  localparam logic [CREDIT_W-1:0] FULL_COUNT = CREDIT_W'(DEPTH);
  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  // packet framing, observed only
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_abort) begin
      open_r <= 1'b0;
    end else if (i_push) begin
      open_r <= i_push_flit.kind == KIND_HEAD || (i_push_flit.kind == KIND_BODY && open_r);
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
  logic                 track_r;
  flit_t                track_flit_r;
  logic  [CREDIT_W-1:0] track_ahead_r;
  logic                 track_newest_r;
  logic                 track_current_r;
  logic                 track_start;
  logic                 track_read;

  assign track_start = !track_r && i_push && pick_r[0];
  assign track_read  = track_r && track_ahead_r == '0 && model_read_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r          <= 5'h15;
      track_r         <= 1'b0;
      track_flit_r    <= BAD_END;
      track_ahead_r   <= '0;
      track_newest_r  <= 1'b0;
      track_current_r <= 1'b0;
    end else begin
      pick_r <= {pick_r[3:0], pick_r[4] ^ pick_r[2]};
      if (track_start) begin
        track_r <= 1'b1;
        track_flit_r <= i_abort ? BAD_END : i_push_flit;
        track_ahead_r <= model_count_r - CREDIT_W'(model_read_entry);
        track_newest_r <= 1'b1;
        track_current_r <= !i_abort && (i_push_flit.kind == KIND_HEAD || (i_push_flit.kind == KIND_BODY && open_r));
      end else if (track_r) begin
        if (track_read) begin
          track_r <= 1'b0;
        end else if (model_read_entry) begin
          track_ahead_r <= track_ahead_r - 1'b1;
        end
        if (i_push) begin
          track_newest_r <= 1'b0;
        end
        if (i_abort || (i_push && i_push_flit.kind != KIND_BODY)) begin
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


  // checks
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= FULL_COUNT);

  a_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == model_count_r);

  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full == (model_count_r == FULL_COUNT));

  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == (model_pending_r || model_count_r != '0));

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
    track_r && track_ahead_r == '0 && !model_pending_r |-> o_valid && o_flit == track_flit_r);

  // with the receive path framing, an abort never reaches an earlier packet
  a_earlier_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort && open_r && track_r && !track_current_r |-> !track_newest_r);

  c_retag_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) track_read && track_flit_r == BAD_END);

  c_pending_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) model_pending_r && model_read);

endmodule
