module fv_credit_sva
  import sbr_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_rx_locked,
    input logic                   i_rx_token,
    input logic                   i_rx_rack,
    input logic                   i_rx_rack_id,
    input logic [RACK_FREE_W-1:0] i_rx_rack_free,
    input logic                   i_flit_sent,
    input logic                   i_marker_sent,
    input logic                   o_credit_ok,
    input logic [   CREDIT_W-1:0] o_credits,
    input logic                   o_marker_req,
    input logic                   o_marker_id
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned AGE_W = $clog2(RESYNC_TIMEOUT);
  localparam logic [CREDIT_W-1:0] DEPTH = CREDIT_W'(BUF_DEPTH);

  // the marker the sender waits on, and the flits sent after it
  logic               outstanding_r;
  logic               outstanding_id_r;
  logic [COUNT_W-1:0] after_marker_r;
  logic               rack_current;
  logic [COUNT_W-1:0] rack_after;
  logic [COUNT_W-1:0] rack_expect;
  logic [  AGE_W-1:0] age_r;
  logic               given_up;

  assign rack_current = i_rx_rack && outstanding_r && i_rx_rack_id == outstanding_id_r;

  // given up in the last cycle of the sender's 1,024-cycle wait
  assign given_up = outstanding_r && age_r == '1 && !rack_current;
  assign rack_after = after_marker_r + COUNT_W'(i_flit_sent);
  assign rack_expect = (COUNT_W'(i_rx_rack_free) > rack_after) ?
      COUNT_W'(i_rx_rack_free) - rack_after : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r    <= 1'b0;
      outstanding_id_r <= 1'b0;
      after_marker_r   <= '0;
      age_r            <= '0;
    end else begin
      age_r <= i_marker_sent ? '0 : age_r + AGE_W'(outstanding_r);
      if (!i_rx_locked) begin
        outstanding_r <= 1'b0;
      end else if (i_marker_sent) begin
        outstanding_r    <= 1'b1;
        outstanding_id_r <= o_marker_id;
        after_marker_r   <= '0;
      end else begin
        if (rack_current || given_up || o_marker_req) begin
          outstanding_r <= 1'b0;
        end
        if (i_flit_sent && after_marker_r != '1) begin
          after_marker_r <= after_marker_r + 1'b1;
        end
      end
    end
  end

  a_credits_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credits <= DEPTH);

  a_flit_on_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flit_sent |-> o_credit_ok);

  // a token arriving with the acknowledge would change the count, and the
  // line never carries both in one cycle
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  a_stale_rack_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rx_rack && !rack_current && i_rx_locked && !i_rx_token
      |=> o_credits == $past(
      o_credits
  ) - CREDIT_W'($past(
      i_flit_sent
  )));

  a_rack_sets_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && rack_current && i_rx_locked |=> COUNT_W'(o_credits) == $past(
      rack_expect
  ));

  c_stale_rack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_rack && !rack_current && i_rx_locked);

endmodule
