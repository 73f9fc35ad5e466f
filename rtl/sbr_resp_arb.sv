module sbr_resp_arb
  import sbr_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  flit_t i_local_flit,
    input  logic  i_local_valid,
    output logic  o_local_ready,
    input  flit_t i_fwd_flit,
    input  logic  i_fwd_valid,
    output logic  o_fwd_ready,
    output flit_t o_up_flit,
    output logic  o_up_valid,
    input  logic  i_up_ready
);

  typedef enum logic [1:0] {
    OWNER_NONE  = 2'd0,
    OWNER_LOCAL = 2'd1,
    OWNER_FWD   = 2'd2
  } owner_e;

  owner_e owner_r;
  owner_e owner_nxt;
  logic   fwd_last_r;
  logic   fwd_last_nxt;
  logic   local_head;
  logic   fwd_head;
  logic   grant_local;
  logic   grant_fwd;
  logic   up_end;

  assign local_head = i_local_valid && i_local_flit.kind == KIND_HEAD;
  assign fwd_head = i_fwd_valid && i_fwd_flit.kind == KIND_HEAD;
  assign grant_local = local_head && (!fwd_head || fwd_last_r);
  assign grant_fwd = fwd_head && !grant_local;
  assign up_end = o_up_valid && i_up_ready && o_up_flit.kind inside {KIND_END_GOOD, KIND_END_BAD};

  // packet-level round robin
  // The grant takes one idle cycle, so the output select and every valid
  // and ready below come from the owner register.
  always_comb begin
    owner_nxt    = owner_r;
    fwd_last_nxt = fwd_last_r;
    if (owner_r == OWNER_NONE) begin
      if (grant_local) begin
        owner_nxt    = OWNER_LOCAL;
        fwd_last_nxt = 1'b0;
      end else if (grant_fwd) begin
        owner_nxt    = OWNER_FWD;
        fwd_last_nxt = 1'b1;
      end
    end else if (up_end) begin
      owner_nxt = OWNER_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r    <= OWNER_NONE;
      fwd_last_r <= 1'b0;
    end else begin
      owner_r    <= owner_nxt;
      fwd_last_r <= fwd_last_nxt;
    end
  end

  // output steering, lone END_BAD dropped while idle
  assign o_up_flit = owner_r == OWNER_FWD ? i_fwd_flit : i_local_flit;

  always_comb begin
    unique case (owner_r)
      OWNER_LOCAL: begin
        o_up_valid    = i_local_valid;
        o_local_ready = i_up_ready;
        o_fwd_ready   = 1'b0;
      end
      OWNER_FWD: begin
        o_up_valid    = i_fwd_valid;
        o_local_ready = 1'b0;
        o_fwd_ready   = i_up_ready;
      end
      default: begin
        o_up_valid    = 1'b0;
        o_local_ready = i_local_flit.kind != KIND_HEAD;
        o_fwd_ready   = i_fwd_flit.kind != KIND_HEAD;
      end
    endcase
  end

`ifndef SYNTHESIS

  logic local_take;
  logic fwd_take;
  logic up_take;
  logic open_r;
  logic open_fwd_r;

  assign local_take = i_local_valid && o_local_ready;
  assign fwd_take   = i_fwd_valid && o_fwd_ready;
  assign up_take    = o_up_valid && i_up_ready;

  // packet in progress on the output, for the checks only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= 1'b0;
      open_fwd_r <= 1'b0;
    end else if (up_take) begin
      if (o_up_flit.kind == KIND_HEAD) begin
        open_r     <= 1'b1;
        open_fwd_r <= owner_r == OWNER_FWD;
      end else if (up_end) begin
        open_r <= 1'b0;
      end
    end
  end

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assume_local_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_local_valid && !o_local_ready |=> i_local_valid && $stable(
      i_local_flit
  ));

  assume_local_no_lone_end :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_local_valid && owner_r == OWNER_NONE |-> i_local_flit.kind == KIND_HEAD);

  // forwarded stream holds a flit until taken, or retags it
  assume_fwd_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_fwd_valid && !o_fwd_ready |=> i_fwd_valid
      && (i_fwd_flit == $past(
      i_fwd_flit
  ) || i_fwd_flit == FLIT_CUT_END));

  assume_fwd_lone_end_bad :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_valid && owner_r == OWNER_NONE && !fwd_head |-> i_fwd_flit.kind == KIND_END_BAD);

  assert_up_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_up_valid && !i_up_ready |=> o_up_valid
      && (o_up_flit == $past(
      o_up_flit
  ) || o_up_flit == FLIT_CUT_END));

  // every output flit comes from exactly one source
  assert_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_take |-> local_take != fwd_take);

  assert_take_has_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owner_r != OWNER_NONE && (local_take || fwd_take) |-> up_take);

  // no interleaving
  assert_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_take && open_r |-> o_up_flit.kind != KIND_HEAD && fwd_take == open_fwd_r);

  assert_packet_starts_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    up_take && !open_r |-> o_up_flit.kind == KIND_HEAD || o_up_flit == FLIT_CUT_END);

  // fairness, a waiting head gets the next grant
  assert_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && owner_r == OWNER_NONE && local_head && fwd_head
      |=> owner_r == ($past(
      fwd_last_r
  ) ? OWNER_LOCAL : OWNER_FWD));
`endif

endmodule
