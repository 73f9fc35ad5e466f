module fv_resp_arb_sva
  import sbr_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input flit_t i_local_flit,
    input logic  i_local_valid,
    input logic  o_local_ready,
    input flit_t i_fwd_flit,
    input logic  i_fwd_valid,
    input logic  o_fwd_ready,
    input flit_t o_up_flit,
    input logic  o_up_valid,
    input logic  i_up_ready
);

  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  logic local_take;
  logic fwd_take;
  logic up_take;
  logic local_head;
  logic fwd_head;
  logic local_end;
  logic fwd_end;
  logic up_end;

  assign local_take = i_local_valid && o_local_ready;
  assign fwd_take = i_fwd_valid && o_fwd_ready;
  assign up_take = o_up_valid && i_up_ready;
  assign local_head = i_local_valid && i_local_flit.kind == KIND_HEAD;
  assign fwd_head = i_fwd_valid && i_fwd_flit.kind == KIND_HEAD;
  assign local_end = i_local_flit.kind == KIND_END_GOOD || i_local_flit.kind == KIND_END_BAD;
  assign fwd_end = i_fwd_flit.kind == KIND_END_GOOD || i_fwd_flit.kind == KIND_END_BAD;
  assign up_end = o_up_flit.kind == KIND_END_GOOD || o_up_flit.kind == KIND_END_BAD;

  // packets in progress and the waits of each source
  logic       local_open_r;
  logic       fwd_open_r;
  logic       out_open_r;
  logic       out_fwd_r;
  logic [1:0] local_passed_r;
  logic [1:0] fwd_passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_open_r   <= 1'b0;
      fwd_open_r     <= 1'b0;
      out_open_r     <= 1'b0;
      out_fwd_r      <= 1'b0;
      local_passed_r <= '0;
      fwd_passed_r   <= '0;
    end else begin
      if (local_take) begin
        local_open_r <= !local_end;
      end
      if (fwd_take) begin
        fwd_open_r <= !fwd_end;
      end
      if (up_take && o_up_flit.kind == KIND_HEAD) begin
        out_open_r <= 1'b1;
        out_fwd_r  <= fwd_take;
      end else if (up_take && up_end) begin
        out_open_r <= 1'b0;
      end
      if (!local_head || local_take) begin
        local_passed_r <= '0;
      end else if (fwd_take && i_fwd_flit.kind == KIND_HEAD && local_passed_r != 2'd3) begin
        local_passed_r <= local_passed_r + 1'b1;
      end
      if (!fwd_head || fwd_take) begin
        fwd_passed_r <= '0;
      end else if (local_take && i_local_flit.kind == KIND_HEAD && fwd_passed_r != 2'd3) begin
        fwd_passed_r <= fwd_passed_r + 1'b1;
      end
    end
  end

  // sources
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  m_local_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_local_valid && !o_local_ready |=> i_local_valid && $stable(
      i_local_flit
  ));

  m_local_framing :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_local_valid |-> (i_local_flit.kind == KIND_HEAD) == !local_open_r);

  m_fwd_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_fwd_valid && !o_fwd_ready |=> i_fwd_valid && (i_fwd_flit == $past(
      i_fwd_flit
  ) || i_fwd_flit == BAD_END));

  m_fwd_framing :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_valid |-> (fwd_open_r ? i_fwd_flit.kind != KIND_HEAD
      : (i_fwd_flit.kind == KIND_HEAD || i_fwd_flit == BAD_END)));

  // every output flit from exactly one source, unchanged
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_take |-> local_take != fwd_take);

  a_output_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_take |-> o_up_flit == (fwd_take ? i_fwd_flit : i_local_flit));

  a_local_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) local_take |-> up_take);

  a_fwd_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_take |-> up_take || (i_fwd_flit == BAD_END && !fwd_open_r));

  // no interleaving
  a_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_take && out_open_r |-> o_up_flit.kind != KIND_HEAD && fwd_take == out_fwd_r);

  a_packet_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_take && !out_open_r |-> o_up_flit.kind == KIND_HEAD || o_up_flit == BAD_END);

  // bounded wait
  a_local_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) local_passed_r <= 2'd1);

  a_fwd_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_passed_r <= 2'd1);

  c_local_waited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) local_passed_r == 2'd1 && local_take);

  c_fwd_waited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_passed_r == 2'd1 && fwd_take);

endmodule
