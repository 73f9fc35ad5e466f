module fv_router_sva
  import sbr_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input flit_t i_up_flit,
    input logic  i_up_valid,
    input logic  o_up_ready,
    input flit_t o_dn_flit,
    input logic  o_dn_valid,
    input logic  i_dn_ready,
    input logic  i_dn_tx_up,
    input flit_t o_cmd_flit,
    input logic  o_cmd_valid,
    input logic  i_cmd_ready,
    input logic  o_cmd_no_route
);

  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  logic     up_take;
  logic     dn_take;
  logic     cmd_take;
  logic     up_is_head;
  logic     up_is_end;
  cmd_hdr_t up_header;
  cmd_hdr_t dn_header;

  assign up_take = i_up_valid && o_up_ready;
  assign dn_take = o_dn_valid && i_dn_ready;
  assign cmd_take = o_cmd_valid && i_cmd_ready;
  assign up_is_head = i_up_flit.kind == KIND_HEAD;
  assign up_is_end = i_up_flit.kind == KIND_END_GOOD || i_up_flit.kind == KIND_END_BAD;
  assign up_header = cmd_hdr_t'(i_up_flit.data);
  assign dn_header = cmd_hdr_t'(o_dn_flit.data);

  // packet in progress on the input and on the outputs
  logic up_open_r;
  logic packet_r;
  logic packet_dn_r;
  logic packet_no_route_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_open_r         <= 1'b0;
      packet_r          <= 1'b0;
      packet_dn_r       <= 1'b0;
      packet_no_route_r <= 1'b0;
    end else begin
      if (up_take) begin
        up_open_r <= !up_is_end;
      end
      if ((dn_take || cmd_take) && up_is_head) begin
        packet_r          <= 1'b1;
        packet_dn_r       <= dn_take;
        packet_no_route_r <= o_cmd_no_route;
      end else if ((dn_take || cmd_take) && up_is_end) begin
        packet_r <= 1'b0;
      end
    end
  end

  // receive buffer behaviour
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  m_up_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_up_valid && !o_up_ready |=> i_up_valid && (i_up_flit == $past(
      i_up_flit
  ) || i_up_flit == BAD_END));

  m_up_framing :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_up_valid |-> (up_open_r ? !up_is_head : (up_is_head || i_up_flit == BAD_END)));

  // one output per flit taken, in the same cycle
  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dn_take && cmd_take));

  a_output_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dn_take || cmd_take |-> up_take);

  a_taken_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_take |-> dn_take || cmd_take || (i_up_flit == BAD_END && !up_open_r));

  a_dn_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dn_take |-> (up_is_head ? (dn_header.hop + 4'd1 == up_header.hop
      && o_dn_flit.data[27:0] == i_up_flit.data[27:0] && o_dn_flit.kind == KIND_HEAD)
      : o_dn_flit == i_up_flit));

  a_cmd_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take |-> o_cmd_flit == i_up_flit);

  // a packet keeps its output
  a_packet_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    packet_r && (dn_take || cmd_take) |-> dn_take == packet_dn_r
      && (dn_take || o_cmd_no_route == packet_no_route_r));

  a_head_outside_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dn_take || cmd_take) && up_is_head |-> !packet_r);

  // hop count decides the destination
  a_dn_hop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dn_take && up_is_head |-> up_header.hop != '0);

  a_local_hop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_take && up_is_head && !o_cmd_no_route |-> up_header.hop == '0);

  a_no_route_hop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_take && up_is_head && o_cmd_no_route |-> up_header.hop != '0);

endmodule
