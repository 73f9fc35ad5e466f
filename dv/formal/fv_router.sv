module fv_router
  import sbr_pkg::*;
(
    input logic  i_clk,
    input logic  rst_n,
    input flit_t up_flit,
    input logic  up_valid,
    input logic  dn_ready,
    input logic  dn_tx_up,
    input logic  cmd_ready
);

  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  logic  up_ready;
  flit_t dn_flit;
  logic  dn_valid;
  flit_t cmd_flit;
  logic  cmd_valid;
  logic  cmd_no_route;

  sbr_router u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_up_flit     (up_flit),
      .i_up_valid    (up_valid),
      .o_up_ready    (up_ready),
      .o_dn_flit     (dn_flit),
      .o_dn_valid    (dn_valid),
      .i_dn_ready    (dn_ready),
      .i_dn_tx_up    (dn_tx_up),
      .o_cmd_flit    (cmd_flit),
      .o_cmd_valid   (cmd_valid),
      .i_cmd_ready   (cmd_ready),
      .o_cmd_no_route(cmd_no_route)
  );

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  logic     up_take;
  logic     dn_take;
  logic     cmd_take;
  logic     up_is_head;
  logic     up_is_end;
  cmd_hdr_t up_header;
  cmd_hdr_t dn_header;

  assign up_take = up_valid && up_ready;
  assign dn_take = dn_valid && dn_ready;
  assign cmd_take = cmd_valid && cmd_ready;
  assign up_is_head = up_flit.kind == KIND_HEAD;
  assign up_is_end = up_flit.kind == KIND_END_GOOD || up_flit.kind == KIND_END_BAD;
  assign up_header = cmd_hdr_t'(up_flit.data);
  assign dn_header = cmd_hdr_t'(dn_flit.data);

  // receive buffer behaviour: a flit waits until taken, or is retagged
  logic  stall_r;
  flit_t stall_flit_r;
  logic  up_open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stall_r      <= 1'b0;
      stall_flit_r <= BAD_END;
      up_open_r    <= 1'b0;
    end else begin
      stall_r      <= up_valid && !up_ready;
      stall_flit_r <= up_flit;
      if (up_take) begin
        up_open_r <= !up_is_end;
      end
    end
  end

  always_comb begin
    if (first_r) assume (!rst_n);
    if (!rst_n) assume (!up_valid);
    if (stall_r) assume (up_valid && (up_flit == stall_flit_r || up_flit == BAD_END));
    if (up_valid && !up_open_r) assume (up_is_head || up_flit == BAD_END);
    if (up_valid && up_open_r) assume (!up_is_head);
  end

  // destination of the packet in progress
  logic packet_r;
  logic packet_dn_r;
  logic packet_no_route_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      packet_r          <= 1'b0;
      packet_dn_r       <= 1'b0;
      packet_no_route_r <= 1'b0;
    end else begin
      if ((dn_take || cmd_take) && up_is_head) begin
        packet_r          <= 1'b1;
        packet_dn_r       <= dn_take;
        packet_no_route_r <= cmd_no_route;
      end else if ((dn_take || cmd_take) && up_is_end) begin
        packet_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      // every flit taken leaves by exactly one output in the same cycle
      a_one_output : assert (!(dn_take && cmd_take));
      a_output_taken : assert (!(dn_take || cmd_take) || up_take);
      a_taken_output :
      assert (!up_take || dn_take || cmd_take || (up_flit == BAD_END && !up_open_r));

      a_dn_data :
      assert (!dn_take || (up_is_head ? (dn_header.hop + 4'd1 == up_header.hop
        && dn_flit.data[27:0] == up_flit.data[27:0] && dn_flit.kind == KIND_HEAD) : dn_flit == up_flit));
      a_cmd_data : assert (!cmd_take || cmd_flit == up_flit);

      // a packet keeps its output
      a_packet_output :
      assert (!(packet_r && (dn_take || cmd_take)) || (dn_take == packet_dn_r
        && (dn_take || cmd_no_route == packet_no_route_r)));
      a_head_outside_packet : assert (!((dn_take || cmd_take) && up_is_head) || !packet_r);

      // hop count decides the destination
      a_dn_hop : assert (!(dn_take && up_is_head) || up_header.hop != '0);
      a_local_hop : assert (!(cmd_take && up_is_head && !cmd_no_route) || up_header.hop == '0);
      a_no_route_hop : assert (!(cmd_take && up_is_head && cmd_no_route) || up_header.hop != '0);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_forward_end : cover (dn_take && packet_r && up_flit.kind == KIND_END_GOOD);
      c_no_route_end : cover (cmd_take && packet_r && packet_no_route_r && up_is_end);
      c_lone_bad_routed : cover (dn_take && !packet_r && up_flit == BAD_END);
    end
  end

endmodule
