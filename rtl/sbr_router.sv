module sbr_router
  import sbr_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  flit_t i_up_flit,
    input  logic  i_up_valid,
    output logic  o_up_ready,
    output flit_t o_dn_flit,
    output logic  o_dn_valid,
    input  logic  i_dn_ready,
    input  logic  i_dn_tx_up,
    output flit_t o_cmd_flit,
    output logic  o_cmd_valid,
    input  logic  i_cmd_ready,
    output logic  o_cmd_no_route
);

  typedef enum logic [1:0] {
    ROUTE_IDLE     = 2'd0,
    ROUTE_LOCAL    = 2'd1,
    ROUTE_NO_ROUTE = 2'd2,
    ROUTE_FORWARD  = 2'd3
  } route_e;

  route_e   route_r;
  route_e   route_nxt;
  cmd_hdr_t header;
  cmd_hdr_t header_fwd;
  logic     is_head;
  logic     is_end;
  logic     up_take;

  assign header  = cmd_hdr_t'(i_up_flit.data);
  assign is_head = i_up_flit.kind == KIND_HEAD;
  assign is_end  = i_up_flit.kind inside {KIND_END_GOOD, KIND_END_BAD};
  assign up_take = i_up_valid && o_up_ready;

  // route taken when the header is first offered
  // The header itself waits one cycle, so every output below is steered by
  // the route register alone. A header that the receive buffer retags after
  // this point leaves as a lone END_BAD, which its consumer drops.
  always_comb begin
    route_nxt = route_r;
    if (route_r == ROUTE_IDLE) begin
      if (i_up_valid && is_head) begin
        if (header.hop == '0) begin
          route_nxt = ROUTE_LOCAL;
        end else if (i_dn_tx_up) begin
          route_nxt = ROUTE_FORWARD;
        end else begin
          route_nxt = ROUTE_NO_ROUTE;
        end
      end
    end else if (up_take && is_end) begin
      route_nxt = ROUTE_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_r <= ROUTE_IDLE;
    end else begin
      route_r <= route_nxt;
    end
  end

  // upstream ready, lone END_BAD dropped while idle
  always_comb begin
    unique case (route_r)
      ROUTE_IDLE:    o_up_ready = !is_head;
      ROUTE_FORWARD: o_up_ready = i_dn_ready;
      default:       o_up_ready = i_cmd_ready;
    endcase
  end

  // forward with the hop count decremented
  always_comb begin
    header_fwd     = header;
    header_fwd.hop = header.hop - HOP_W'(1);
    o_dn_flit      = i_up_flit;
    if (is_head) begin
      o_dn_flit.data = header_fwd;
    end
  end

  assign o_dn_valid     = i_up_valid && route_r == ROUTE_FORWARD;

  // local engine
  assign o_cmd_flit     = i_up_flit;
  assign o_cmd_valid    = i_up_valid && (route_r == ROUTE_LOCAL || route_r == ROUTE_NO_ROUTE);
  assign o_cmd_no_route = route_r == ROUTE_NO_ROUTE;

`ifndef SYNTHESIS

  cmd_hdr_t dn_header;
  assign dn_header = cmd_hdr_t'(o_dn_flit.data);

  // receive stream holds a flit until taken, or retags it
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assume_up_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_up_valid && !o_up_ready |=> i_up_valid && (i_up_flit == $past(
      i_up_flit
  ) || i_up_flit == FLIT_CUT_END));

  // only a lone END_BAD arrives outside a packet
  assume_up_lone_end_bad :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_up_valid && route_r == ROUTE_IDLE && !is_head |-> i_up_flit.kind == KIND_END_BAD);

  assert_dn_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_valid && !i_dn_ready |=> o_dn_valid && (o_dn_flit == $past(
      o_dn_flit
  ) || o_dn_flit == FLIT_CUT_END));

  assert_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd_no_route
  ) && (o_cmd_flit == $past(
      o_cmd_flit
  ) || o_cmd_flit == FLIT_CUT_END));

  assert_one_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_dn_valid && o_cmd_valid));

  assert_take_matches_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_take |-> route_r == ROUTE_IDLE || (o_dn_valid && i_dn_ready) || (o_cmd_valid && i_cmd_ready));

  // hop count decremented exactly once, and only on the header
  assert_hop_decrement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dn_valid && is_head |-> header.hop != '0 && dn_header.hop + HOP_W'(1) == header.hop
      && dn_header.opcode == header.opcode && dn_header.length == header.length
      && dn_header.seq == header.seq && dn_header.arg == header.arg);

  assert_dn_body_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dn_valid && !is_head |-> o_dn_flit == i_up_flit);

  assert_local_hop_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && is_head && !o_cmd_no_route |-> header.hop == '0);

  assert_no_route_hop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && is_head && o_cmd_no_route |-> header.hop != '0);

  // route follows the downstream state at the header
  assert_route_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && route_r == ROUTE_IDLE && i_up_valid && is_head && header.hop != '0
      |=> route_r == ($past(
      i_dn_tx_up
  ) ? ROUTE_FORWARD : ROUTE_NO_ROUTE));
`endif

endmodule
