module fv_resp_arb
  import sbr_pkg::*;
(
    input logic  i_clk,
    input logic  rst_n,
    input flit_t local_flit,
    input logic  local_valid,
    input flit_t fwd_flit,
    input logic  fwd_valid,
    input logic  up_ready
);

  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  logic  local_ready;
  logic  fwd_ready;
  flit_t up_flit;
  logic  up_valid;

  sbr_resp_arb u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_local_flit (local_flit),
      .i_local_valid(local_valid),
      .o_local_ready(local_ready),
      .i_fwd_flit   (fwd_flit),
      .i_fwd_valid  (fwd_valid),
      .o_fwd_ready  (fwd_ready),
      .o_up_flit    (up_flit),
      .o_up_valid   (up_valid),
      .i_up_ready   (up_ready)
  );

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  logic local_take;
  logic fwd_take;
  logic up_take;
  logic local_head;
  logic fwd_head;
  logic local_end;
  logic fwd_end;
  logic up_end;

  assign local_take = local_valid && local_ready;
  assign fwd_take = fwd_valid && fwd_ready;
  assign up_take = up_valid && up_ready;
  assign local_head = local_valid && local_flit.kind == KIND_HEAD;
  assign fwd_head = fwd_valid && fwd_flit.kind == KIND_HEAD;
  assign local_end = local_flit.kind == KIND_END_GOOD || local_flit.kind == KIND_END_BAD;
  assign fwd_end = fwd_flit.kind == KIND_END_GOOD || fwd_flit.kind == KIND_END_BAD;
  assign up_end = up_flit.kind == KIND_END_GOOD || up_flit.kind == KIND_END_BAD;

  // sources: the engine holds a flit until taken, the receive buffer may
  // retag its head, and each sends whole packets
  logic  local_stall_r;
  flit_t local_stall_flit_r;
  logic  local_open_r;
  logic  fwd_stall_r;
  flit_t fwd_stall_flit_r;
  logic  fwd_open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      local_stall_r      <= 1'b0;
      local_stall_flit_r <= BAD_END;
      local_open_r       <= 1'b0;
      fwd_stall_r        <= 1'b0;
      fwd_stall_flit_r   <= BAD_END;
      fwd_open_r         <= 1'b0;
    end else begin
      local_stall_r      <= local_valid && !local_ready;
      local_stall_flit_r <= local_flit;
      fwd_stall_r        <= fwd_valid && !fwd_ready;
      fwd_stall_flit_r   <= fwd_flit;
      if (local_take) begin
        local_open_r <= !local_end;
      end
      if (fwd_take) begin
        fwd_open_r <= !fwd_end;
      end
    end
  end

  always_comb begin
    if (first_r) assume (!rst_n);
    if (!rst_n) assume (!local_valid && !fwd_valid);
    if (local_stall_r) assume (local_valid && local_flit == local_stall_flit_r);
    if (local_valid) assume ((local_flit.kind == KIND_HEAD) == !local_open_r);
    if (fwd_stall_r) assume (fwd_valid && (fwd_flit == fwd_stall_flit_r || fwd_flit == BAD_END));
    if (fwd_valid && !fwd_open_r) assume (fwd_flit.kind == KIND_HEAD || fwd_flit == BAD_END);
    if (fwd_valid && fwd_open_r) assume (fwd_flit.kind != KIND_HEAD);
  end

  // output packet in progress and the waits of each source
  logic       out_open_r;
  logic       out_fwd_r;
  logic [1:0] local_passed_r;
  logic [1:0] fwd_passed_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_open_r     <= 1'b0;
      out_fwd_r      <= 1'b0;
      local_passed_r <= '0;
      fwd_passed_r   <= '0;
    end else begin
      if (up_take && up_flit.kind == KIND_HEAD) begin
        out_open_r <= 1'b1;
        out_fwd_r  <= fwd_take;
      end else if (up_take && up_end) begin
        out_open_r <= 1'b0;
      end

      // packets of the other source started while a head waits
      if (!local_head || local_take) begin
        local_passed_r <= '0;
      end else if (fwd_take && fwd_flit.kind == KIND_HEAD && local_passed_r != 2'd3) begin
        local_passed_r <= local_passed_r + 1'b1;
      end
      if (!fwd_head || fwd_take) begin
        fwd_passed_r <= '0;
      end else if (local_take && local_flit.kind == KIND_HEAD && fwd_passed_r != 2'd3) begin
        fwd_passed_r <= fwd_passed_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      // every output flit from exactly one source, unchanged
      a_one_source : assert (!up_take || (local_take != fwd_take));
      a_output_data : assert (!up_take || up_flit == (fwd_take ? fwd_flit : local_flit));
      a_local_delivered : assert (!local_take || up_take);
      a_fwd_delivered : assert (!fwd_take || up_take || (fwd_flit == BAD_END && !fwd_open_r));

      // no interleaving
      a_no_interleave :
      assert (!(up_take && out_open_r) || (up_flit.kind != KIND_HEAD && fwd_take == out_fwd_r));
      a_packet_starts :
      assert (!(up_take && !out_open_r) || up_flit.kind == KIND_HEAD || up_flit == BAD_END);

      // bounded wait
      a_local_wait : assert (local_passed_r <= 2'd1);
      a_fwd_wait : assert (fwd_passed_r <= 2'd1);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_local_waited : cover (local_passed_r == 2'd1 && local_take);
      c_fwd_waited : cover (fwd_passed_r == 2'd1 && fwd_take);
      c_lone_bad_dropped : cover (fwd_take && !up_take);
    end
  end

endmodule
