module fv_seq
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 2,
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{16, 12},
    parameter int unsigned MEM_COL_BITS = 2,
    parameter int unsigned MAX_WDOG_EXP = 6,
    parameter int unsigned STOP_CYCLES = 2
) (
    input logic                                            i_clk,
    input logic                                            rst_n,
    input logic                                            wake_req,
    input logic                                            pwr_good,
    input logic                                            boot_reload,
    input logic                                            start_run,
    input logic [        BOOT_WDOG_W-1:0]                  wdog_exp,
    input logic [           NUM_MEMS-1:0][            2:0] record_state,
    input logic [           NUM_MEMS-1:0][ROW_FIELD_W-1:0] record_row,
    input logic                                            bist_finish,
    input logic                                            bist_fail,
    input logic [        MEM_INDEX_W-1:0]                  bist_fail_mem,
    input logic [ADDR_W-MEM_COL_BITS-1:0]                  bist_fail_row,
    input logic                                            rep_sdo
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;

  logic                                            wake_ack;
  logic                                            mem_ready;
  logic                                            running;
  logic        [SEQ_STATUS_W-1:0]                  status;
  logic        [       IRQ_W-1:0]                  irq_events;
  logic                                            record_write;
  logic                                            stop;
  logic                                            timeout;
  logic                                            bist_start;
  logic        [    NUM_MEMS-1:0]                  bist_group;
  logic                                            bist_busy;
  logic                                            bist_done;
  logic                                            clear;
  logic                                            rerun;
  logic                                            pass_done;
  logic                                            rerun_done;
  logic                                            record_copy;
  logic                                            chain_start;
  chain_mode_e                                     chain_mode;
  logic                                            chain_busy;
  logic                                            chain_done;
  logic                                            chain_ok;
  logic        [    NUM_MEMS-1:0]                  allocated;
  logic        [    NUM_MEMS-1:0]                  unrepairable;
  logic        [    NUM_MEMS-1:0][            2:0] live_state;
  logic        [    NUM_MEMS-1:0]                  live_timeout;
  logic        [    NUM_MEMS-1:0][ROW_FIELD_W-1:0] live_row;
  logic                                            rep_shift;
  logic                                            rep_sdi;
  logic                                            rep_update;

  sbr_seq #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_wake_req    (wake_req),
      .i_pwr_good    (pwr_good),
      .o_wake_ack    (wake_ack),
      .o_mem_ready   (mem_ready),
      .i_boot_reload (boot_reload),
      .i_start_run   (start_run),
      .i_wdog_exp    (wdog_exp),
      .i_record_state(record_state),
      .i_record_row  (record_row),
      .o_running     (running),
      .o_status      (status),
      .o_irq_events  (irq_events),
      .o_record_write(record_write),
      .o_stop        (stop),
      .o_timeout     (timeout),
      .o_bist_start  (bist_start),
      .o_bist_group  (bist_group),
      .i_bist_busy   (bist_busy),
      .i_bist_done   (bist_done),
      .o_clear       (clear),
      .o_rerun       (rerun),
      .o_pass_done   (pass_done),
      .o_rerun_done  (rerun_done),
      .o_record_copy (record_copy),
      .o_chain_start (chain_start),
      .o_chain_mode  (chain_mode),
      .i_chain_busy  (chain_busy),
      .i_chain_done  (chain_done),
      .i_chain_ok    (chain_ok),
      .i_allocated   (allocated),
      .i_unrepairable(unrepairable),
      .i_live_state  (live_state)
  );

  sbr_repair #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_W      (ADDR_W),
      .MEM_WORDS   (MEM_WORDS),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_repair (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_rerun       (rerun),
      .i_pass_done   (pass_done),
      .i_rerun_done  (rerun_done),
      .i_stop        (stop),
      .i_timeout     (timeout),
      .i_record_copy (record_copy),
      .i_record_state(record_state),
      .i_record_row  (record_row),
      .i_fail        (bist_busy && bist_fail),
      .i_fail_mem    (bist_fail_mem),
      .i_fail_row    (bist_fail_row),
      .i_chain_start (chain_start),
      .i_chain_mode  (chain_mode),
      .o_chain_busy  (chain_busy),
      .o_chain_done  (chain_done),
      .o_chain_ok    (chain_ok),
      .o_live_state  (live_state),
      .o_live_timeout(live_timeout),
      .o_live_row    (live_row),
      .o_allocated   (allocated),
      .o_unrepairable(unrepairable),
      .o_rep_shift   (rep_shift),
      .o_rep_sdi     (rep_sdi),
      .o_rep_update  (rep_update),
      .i_rep_sdo     (rep_sdo)
  );

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // march engine model, idle in the cycle after a stop
  logic                bist_busy_r;
  logic [NUM_MEMS-1:0] bist_group_r;

  assign bist_busy = bist_busy_r;
  assign bist_done = bist_busy_r && bist_finish;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bist_busy_r  <= 1'b0;
      bist_group_r <= '0;
    end else if (bist_start) begin
      bist_busy_r  <= 1'b1;
      bist_group_r <= bist_group;
    end else if (bist_done || stop || timeout) begin
      bist_busy_r <= 1'b0;
    end
  end

  // frozen registers and legal fails
  logic                                           boot_reload_r;
  logic        [BOOT_WDOG_W-1:0]                  wdog_exp_r;
  logic        [   NUM_MEMS-1:0][            2:0] record_state_r;
  logic        [   NUM_MEMS-1:0][ROW_FIELD_W-1:0] record_row_r;
  int unsigned                                    fail_rows;

  always_ff @(posedge i_clk) begin
    boot_reload_r  <= boot_reload;
    wdog_exp_r     <= wdog_exp;
    record_state_r <= record_state;
    record_row_r   <= record_row;
  end

  always_comb begin
    fail_rows = 0;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (bist_fail_mem == MEM_INDEX_W'(i)) fail_rows = MEM_WORDS[i] >> MEM_COL_BITS;
    end
  end

  always_comb begin
    if (first_r) assume (!rst_n);
    assume (wdog_exp <= BOOT_WDOG_W'(MAX_WDOG_EXP));
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      assume (record_row[i] < ROW_FIELD_W'(2 ** ROW_W));
    end
    if (!first_r && running) begin
      assume (boot_reload == boot_reload_r && wdog_exp == wdog_exp_r);
      assume (record_state == record_state_r && record_row == record_row_r);
    end
    if (bist_busy_r && bist_fail) begin
      assume (32'(bist_fail_mem) < NUM_MEMS && 32'(bist_fail_row) < fail_rows);
      assume (bist_group_r[bist_fail_mem[$clog2(NUM_MEMS)-1:0]]);
    end
  end

  // power requests as the sequencer sees them
  logic       power_ok;
  logic       power_q;
  logic       wake_q;
  logic       pwr_q;
  logic       ack_q;
  logic       power_fall;
  logic       fall_q;
  logic       stop_q;
  logic [1:0] stop_run_r;
  logic       off_r;
  logic       off_active_r;
  logic [2:0] since_off_r;
  logic       stop_seen_r;
  logic       expired_run_r;

  assign power_ok = wake_req && pwr_good;
  assign power_fall = wake_q && !wake_req || pwr_q && !pwr_good;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      power_q       <= 1'b0;
      wake_q        <= 1'b0;
      pwr_q         <= 1'b0;
      ack_q         <= 1'b0;
      fall_q        <= 1'b0;
      stop_q        <= 1'b0;
      stop_run_r    <= '0;
      off_r         <= 1'b0;
      off_active_r  <= 1'b0;
      since_off_r   <= '0;
      stop_seen_r   <= 1'b0;
      expired_run_r <= 1'b0;
    end else begin
      power_q <= power_ok;
      wake_q  <= wake_req;
      pwr_q   <= pwr_good;
      ack_q   <= wake_ack;
      fall_q  <= power_fall;
      stop_q  <= stop;
      if (!stop) begin
        stop_run_r <= '0;
      end else if (stop_run_r != '1) begin
        stop_run_r <= stop_run_r + 1'b1;
      end
      if (power_ok) begin
        off_r <= 1'b0;
      end else if (power_q) begin
        off_r        <= 1'b1;
        off_active_r <= running || mem_ready;
        since_off_r  <= '0;
        stop_seen_r  <= 1'b0;
      end
      if (off_r && since_off_r != '1) begin
        since_off_r <= since_off_r + 1'b1;
      end
      if (off_r && stop) begin
        stop_seen_r <= 1'b1;
      end
      if (timeout) begin
        expired_run_r <= 1'b1;
      end else if (clear || chain_start && chain_mode == CHAIN_RECORD) begin
        expired_run_r <= 1'b0;
      end
    end
  end

  logic all_final;
  logic none_allocated;

  always_comb begin
    all_final = 1'b1;
    none_allocated = 1'b1;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (!(live_state[i] inside {MEM_PASS, MEM_REPAIRED, MEM_UNREPAIRABLE})) all_final = 1'b0;
      if (live_state[i] == MEM_ALLOCATED) none_allocated = 1'b0;
    end
  end

  logic off_settled;

  assign off_settled = off_r && since_off_r >= 3'(STOP_CYCLES);

  always_comb begin
    if (rst_n && !first_r) begin
      // memory ready
      a_ready_final : assert (!mem_ready || all_final && !bist_busy && !chain_busy);
      a_ready_power : assert (!mem_ready || power_q);

      // wake handshake
      a_ack_rise : assert (!(wake_ack && !ack_q) || mem_ready && wake_q && pwr_q);
      a_ack_fall : assert (!(!wake_ack && ack_q) || !(wake_q && pwr_q));
      a_ack_needs_request : assert (!wake_ack || wake_q && pwr_q);

      // power-off request
      a_off_quiet :
      assert (!off_settled || !mem_ready && !wake_ack && !bist_busy && !chain_busy
          && !rep_shift && !running);
      a_off_stop : assert (!(off_settled && off_active_r) || stop_seen_r);
      a_off_unfinished : assert (!off_settled || none_allocated);
      a_off_no_update : assert (!(off_r && since_off_r >= 3'd1) || !rep_update);
      a_off_no_record : assert (!off_r || !record_write && !record_copy);

      // one stop cycle per fall of a power input
      a_stop_once : assert (!(stop_q && !fall_q) || !stop);
      a_stop_after_fall : assert (!stop || fall_q);

      // record and watchdog
      a_record_final : assert (!record_write || all_final);
      a_record_not_expired : assert (!record_write || !expired_run_r);
      a_timeout_running : assert (!timeout || running);
    end
  end

  always_comb begin
    if (rst_n && !first_r) begin
      c_ready_repaired : cover (mem_ready && live_state[0] == MEM_REPAIRED && !expired_run_r);
      c_reload_copy : cover (record_copy);
      c_ready_after_expiry : cover (mem_ready && expired_run_r && live_timeout != '0);
      c_fallback : cover (status[SEQ_STATUS_FALLBACK] && status[2:0] == SEQ_CHAIN_CLEAR);
      c_chain_failure : cover (status[SEQ_STATUS_CHAIN_FAIL] && mem_ready);
      c_off_mid_chain : cover (off_r && since_off_r == 3'd0 && stop && u_repair.phase_r != 2'd0);
      c_off_in_pass : cover (off_r && stop && bist_busy);
      c_update_at_off : cover (off_r && since_off_r == 3'd0 && rep_update);
      c_rerun_while_ready : cover (start_run && mem_ready && wake_ack);
      c_stop_twice : cover (stop_run_r == 2'd1 && stop);
      c_stop_thrice : cover (stop_run_r == 2'd2 && stop);
    end
  end

endmodule
