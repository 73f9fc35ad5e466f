module fv_seq_sva
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned STOP_CYCLES = 2
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_wake_req,
    input logic                            i_pwr_good,
    input logic                            o_wake_ack,
    input logic                            o_mem_ready,
    input logic                            o_running,
    input logic                            o_record_write,
    input logic                            o_record_copy,
    input logic                            o_stop,
    input logic                            o_timeout,
    input logic                            o_clear,
    input logic                            o_chain_start,
    input chain_mode_e                     o_chain_mode,
    input logic                            i_bist_busy,
    input logic                            i_chain_busy,
    input logic        [NUM_MEMS-1:0][2:0] i_live_state
);

  logic       power_ok;
  logic       power_q;
  logic       wake_q;
  logic       pwr_q;
  logic       ack_q;
  logic       power_fall;
  logic       bist_busy_q;
  logic       off_r;
  logic       off_active_r;
  logic [2:0] since_off_r;
  logic       stop_seen_r;
  logic       expired_run_r;
  logic       all_final;
  logic       none_allocated;
  logic       off_settled;

  assign power_ok = i_wake_req && i_pwr_good;
  assign power_fall = wake_q && !i_wake_req || pwr_q && !i_pwr_good;
  assign off_settled = off_r && since_off_r >= 3'(STOP_CYCLES);

  always_comb begin
    all_final = 1'b1;
    none_allocated = 1'b1;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (!(i_live_state[i] inside {MEM_PASS, MEM_REPAIRED, MEM_UNREPAIRABLE})) all_final = 1'b0;
      if (i_live_state[i] == MEM_ALLOCATED) none_allocated = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_q       <= 1'b0;
      wake_q        <= 1'b0;
      pwr_q         <= 1'b0;
      ack_q         <= 1'b0;
      bist_busy_q   <= 1'b0;
      off_r         <= 1'b0;
      off_active_r  <= 1'b0;
      since_off_r   <= '0;
      stop_seen_r   <= 1'b0;
      expired_run_r <= 1'b0;
    end else begin
      power_q <= power_ok;
      wake_q <= i_wake_req;
      pwr_q <= i_pwr_good;
      ack_q <= o_wake_ack;
      bist_busy_q <= i_bist_busy;
      if (power_ok) begin
        off_r <= 1'b0;
      end else if (power_q) begin
        off_r        <= 1'b1;
        off_active_r <= o_running || o_mem_ready;
        since_off_r  <= '0;
        stop_seen_r  <= 1'b0;
      end
      if (off_r && since_off_r != '1) since_off_r <= since_off_r + 1'b1;
      if (off_r && o_stop) stop_seen_r <= 1'b1;
      if (o_timeout) begin
        expired_run_r <= 1'b1;
      end else if (o_clear || o_chain_start && o_chain_mode == CHAIN_RECORD) begin
        expired_run_r <= 1'b0;
      end
    end
  end

  // memory ready
  a_ready_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_mem_ready || all_final && !i_bist_busy && !i_chain_busy);

  a_ready_power :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_mem_ready || power_q);

  // wake handshake
  a_ack_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_wake_ack && !ack_q) || o_mem_ready && wake_q && pwr_q);

  a_ack_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(!o_wake_ack && ack_q) || !(wake_q && pwr_q));

  a_ack_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wake_ack || wake_q && pwr_q);

  // The march engine's own stop time is not the sequencer's, so running is
  // checked only once the march engine has been idle for a cycle.
  a_off_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !off_settled || !o_mem_ready && !o_wake_ack && !i_chain_busy);

  a_off_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(off_settled && !i_bist_busy && !bist_busy_q) || !o_running);

  a_off_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(off_settled && off_active_r) || stop_seen_r);

  a_off_unfinished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !off_settled || none_allocated);

  a_off_no_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !off_r || !o_record_write && !o_record_copy);

  // one stop cycle per fall of a power input
  a_stop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_stop && !power_fall |=> !o_stop);

  a_stop_after_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !power_fall |=> !o_stop);

  // record and watchdog
  a_record_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_record_write || all_final);

  a_record_not_expired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_record_write || !expired_run_r);

  a_timeout_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_timeout || o_running);

  c_off_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_settled && off_active_r);

  c_ready_after_expiry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_ready && expired_run_r);

endmodule
