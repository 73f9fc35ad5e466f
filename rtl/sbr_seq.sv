module sbr_seq
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2 ** ADDR_W},
    parameter int unsigned MEM_COL_BITS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_wake_req,
    input  logic i_pwr_good,
    output logic o_wake_ack,
    output logic o_mem_ready,

    input logic i_boot_reload,
    input logic i_start_run,
    input logic [BOOT_WDOG_W-1:0] i_wdog_exp,
    input logic [NUM_MEMS-1:0][2:0] i_record_state,
    input logic [NUM_MEMS-1:0][ROW_FIELD_W-1:0] i_record_row,

    output logic                    o_running,
    output logic [SEQ_STATUS_W-1:0] o_status,
    output logic [       IRQ_W-1:0] o_irq_events,
    output logic                    o_record_write,

    output logic o_stop,
    output logic o_timeout,

    output logic                o_bist_start,
    output logic [NUM_MEMS-1:0] o_bist_group,
    input  logic                i_bist_busy,
    input  logic                i_bist_done,

    output logic        o_clear,
    output logic        o_rerun,
    output logic        o_pass_done,
    output logic        o_rerun_done,
    output logic        o_record_copy,
    output logic        o_chain_start,
    output chain_mode_e o_chain_mode,
    input  logic        i_chain_busy,
    input  logic        i_chain_done,
    input  logic        i_chain_ok,

    input logic [NUM_MEMS-1:0] i_allocated,
    input logic [NUM_MEMS-1:0] i_unrepairable,
    input logic [NUM_MEMS-1:0][2:0] i_live_state
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned WDOG_COUNT_W = 2 ** BOOT_WDOG_W;

  seq_state_e state_r;
  seq_state_e state_nxt;
  logic launch_r;
  logic finish_r;
  logic to_ready_r;
  logic [WDOG_COUNT_W-1:0] wdog_count_r;
  logic wake_prev_r;
  logic pwr_prev_r;
  logic stop_r;
  logic timeout_r;
  logic mem_ready_r;
  logic ack_r;
  logic record_write_r;
  logic chain_fail_r;
  logic wdog_fail_r;
  logic fallback_r;

  // power and watchdog
  logic power_ok;
  logic power_fall;
  logic run_state;
  logic bist_state;
  logic chain_state;
  logic expired;
  logic proceed;

  assign power_ok = i_wake_req && i_pwr_good;
  assign power_fall = (wake_prev_r && !i_wake_req) || (pwr_prev_r && !i_pwr_good);
  assign bist_state = state_r == SEQ_FIRST_PASS || state_r == SEQ_RERUN;
  assign chain_state = state_r == SEQ_CHAIN_CLEAR || state_r == SEQ_REPAIR_CHAIN
      || state_r == SEQ_RELOAD;
  assign run_state = bist_state || chain_state;
  assign expired = run_state && wdog_count_r[i_wdog_exp];
  assign proceed = power_ok && !expired;

  // final live states and record check
  logic all_final;
  logic record_valid;

  always_comb begin
    all_final    = 1'b1;
    record_valid = 1'b1;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (!(i_live_state[i] inside {MEM_PASS, MEM_REPAIRED, MEM_UNREPAIRABLE})) all_final = 1'b0;
      if (!(i_record_state[i] inside {MEM_PASS, MEM_REPAIRED, MEM_UNREPAIRABLE}))
        record_valid = 1'b0;
      if (i_record_state[i] == MEM_REPAIRED
          && 32'(i_record_row[i]) >= (MEM_WORDS[i] >> MEM_COL_BITS)) begin
        record_valid = 1'b0;
      end
    end
  end

  // state sequencing
  logic begin_run;
  logic run_complete;
  logic reload_complete;
  logic chain_failed;
  logic fall_back;

  always_comb begin
    state_nxt       = state_r;
    begin_run       = 1'b0;
    run_complete    = 1'b0;
    reload_complete = 1'b0;
    chain_failed    = i_chain_done && !i_chain_ok;
    fall_back       = 1'b0;

    if (state_r != SEQ_IDLE && state_r != SEQ_STOPPING && !power_ok) begin
      state_nxt = SEQ_STOPPING;
    end else if (expired) begin
      state_nxt = SEQ_STOPPING;
    end else begin
      unique case (state_r)
        SEQ_IDLE: begin
          if (power_ok) begin
            state_nxt = i_boot_reload ? SEQ_RELOAD : SEQ_CHAIN_CLEAR;
            begin_run = 1'b1;
          end
        end
        SEQ_CHAIN_CLEAR: begin
          if (finish_r) begin
            run_complete = !i_chain_ok;
            state_nxt    = i_chain_ok ? SEQ_FIRST_PASS : SEQ_READY;
          end
        end
        SEQ_FIRST_PASS: begin
          if (finish_r) begin
            run_complete = !(|i_allocated);
            state_nxt    = (|i_allocated) ? SEQ_REPAIR_CHAIN : SEQ_READY;
          end
        end
        SEQ_REPAIR_CHAIN: begin
          if (finish_r) begin
            run_complete = !i_chain_ok;
            state_nxt    = i_chain_ok ? SEQ_RERUN : SEQ_READY;
          end
        end
        SEQ_RERUN: begin
          if (finish_r) begin
            run_complete = 1'b1;
            state_nxt    = SEQ_READY;
          end
        end
        SEQ_RELOAD: begin
          if (launch_r && !record_valid) begin
            fall_back = 1'b1;
            state_nxt = SEQ_CHAIN_CLEAR;
          end else if (finish_r) begin
            fall_back       = !i_chain_ok;
            reload_complete = i_chain_ok;
            state_nxt       = i_chain_ok ? SEQ_READY : SEQ_CHAIN_CLEAR;
          end
        end
        SEQ_READY: begin
          if (i_start_run) begin
            state_nxt = SEQ_CHAIN_CLEAR;
            begin_run = 1'b1;
          end
        end
        SEQ_STOPPING: begin
          // the first cycle only issues the stop, so engines started just before it are seen busy
          if (!launch_r && !i_bist_busy && !i_chain_busy) begin
            state_nxt = (to_ready_r && power_ok) ? SEQ_READY : SEQ_IDLE;
          end
        end
        default: state_nxt = SEQ_IDLE;
      endcase
    end
  end

  // memory ready and acknowledge
  logic mem_ready_nxt;
  logic ack_nxt;

  assign mem_ready_nxt = state_nxt == SEQ_READY && power_ok && all_final && !i_bist_busy
      && !i_chain_busy;
  assign ack_nxt = power_ok && (mem_ready_nxt || ack_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= SEQ_IDLE;
      launch_r       <= 1'b0;
      finish_r       <= 1'b0;
      to_ready_r     <= 1'b0;
      wdog_count_r   <= '0;
      wake_prev_r    <= 1'b0;
      pwr_prev_r     <= 1'b0;
      stop_r         <= 1'b0;
      timeout_r      <= 1'b0;
      mem_ready_r    <= 1'b0;
      ack_r          <= 1'b0;
      record_write_r <= 1'b0;
      chain_fail_r   <= 1'b0;
      wdog_fail_r    <= 1'b0;
      fallback_r     <= 1'b0;
    end else begin
      state_r <= state_nxt;
      launch_r <= state_nxt != state_r;
      finish_r       <= state_nxt == state_r
          && ((bist_state && i_bist_done) || (chain_state && i_chain_done));
      wake_prev_r <= i_wake_req;
      pwr_prev_r <= i_pwr_good;
      stop_r <= power_fall || ((run_state || state_r == SEQ_READY) && !power_ok);
      timeout_r <= expired && power_ok;
      mem_ready_r <= mem_ready_nxt;
      ack_r <= ack_nxt;
      record_write_r <= run_complete;

      if (begin_run) wdog_count_r <= '0;
      else if (run_state) wdog_count_r <= wdog_count_r + 1'b1;

      if (!power_ok || state_r != SEQ_STOPPING) to_ready_r <= power_ok && expired;

      if (begin_run) begin
        chain_fail_r <= 1'b0;
        wdog_fail_r  <= 1'b0;
        fallback_r   <= 1'b0;
      end else begin
        if (chain_failed) chain_fail_r <= 1'b1;
        if (expired && power_ok) wdog_fail_r <= 1'b1;
        if (fall_back) fallback_r <= 1'b1;
      end
    end
  end

  // engine commands, each in the first cycle of its state
  logic launch;

  assign launch = launch_r && proceed;
  // A reload clears the live states too, because states left from an earlier wake
  // would otherwise count as final if the watchdog expires before the copy.
  assign o_clear = launch && (state_r == SEQ_CHAIN_CLEAR || state_r == SEQ_RELOAD);
  assign o_chain_start = launch && (state_r == SEQ_CHAIN_CLEAR || state_r == SEQ_REPAIR_CHAIN
      || (state_r == SEQ_RELOAD && record_valid));
  assign o_bist_start = launch && bist_state;
  assign o_bist_group = !o_bist_start ? '0 : (state_r == SEQ_RERUN) ? i_allocated : '1;
  assign o_rerun = state_r == SEQ_RERUN;
  assign o_pass_done = finish_r && proceed && state_r == SEQ_FIRST_PASS;
  assign o_rerun_done = finish_r && proceed && state_r == SEQ_RERUN;
  assign o_record_copy = reload_complete;

  always_comb begin
    unique case (state_r)
      SEQ_REPAIR_CHAIN: o_chain_mode = CHAIN_ALLOCATED;
      SEQ_RELOAD:       o_chain_mode = CHAIN_RECORD;
      default:          o_chain_mode = CHAIN_CLEAR;
    endcase
  end

  // events and status
  always_comb begin
    o_irq_events                   = '0;
    o_irq_events[IRQ_DONE]         = run_complete || reload_complete;
    o_irq_events[IRQ_UNREPAIRABLE] = run_complete && (|i_unrepairable);
    o_irq_events[IRQ_WATCHDOG]     = expired && power_ok;
    o_irq_events[IRQ_CHAIN]        = chain_failed;
  end

  always_comb begin
    o_status                        = '0;
    o_status[2:0]                   = state_r;
    o_status[SEQ_STATUS_RUNNING]    = o_running;
    o_status[SEQ_STATUS_READY]      = mem_ready_r;
    o_status[SEQ_STATUS_CHAIN_FAIL] = chain_fail_r;
    o_status[SEQ_STATUS_WDOG]       = wdog_fail_r;
    o_status[SEQ_STATUS_FALLBACK]   = fallback_r;
  end

  assign o_running      = run_state || state_r == SEQ_STOPPING;
  assign o_record_write = record_write_r;
  assign o_stop         = stop_r;
  assign o_timeout      = timeout_r;
  assign o_mem_ready    = mem_ready_r;
  assign o_wake_ack     = ack_r;

`ifndef SYNTHESIS
  // memory ready only with final states and quiet engines
  assert_ready_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_ready |-> all_final && !i_bist_busy && !i_chain_busy && !o_running);

  assert_ready_in_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_ready |-> state_r == SEQ_READY);

  // four-phase handshake
  assert_ack_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_wake_ack
  ) |-> o_mem_ready && $past(
      i_wake_req
  ));

  // a reset also drops it, and after a one-cycle reset the fall is sampled outside disable iff
  assert_ack_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_wake_ack
  ) |-> $past(
      !i_wake_req || !i_pwr_good || !i_rst_n
  ));

  assert_ack_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wake_ack |-> $past(
      i_wake_req && i_pwr_good
  ));

  // power-off: stop in the next cycle, engines idle well inside the bound (two cycles go to the synchronizer)
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assert_power_off_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && power_fall |=> o_stop && !o_mem_ready && !o_wake_ack && !o_record_write);

  assert_power_off_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    power_fall |-> ##[1:ABORT_CYCLES-2] (!i_bist_busy && !i_chain_busy && !o_bist_start
        && !o_chain_start));

  assert_expiry_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && expired && power_ok |=> o_timeout && !o_mem_ready && !o_record_write);

  assert_no_action_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_STOPPING || state_r == SEQ_IDLE |-> !o_bist_start && !o_chain_start
        && !o_clear && !o_pass_done && !o_rerun_done && !o_record_copy && !o_record_write);

  // one engine command at a time, each to an idle engine
  assert_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_bist_start, o_chain_start, o_pass_done, o_rerun_done, o_record_copy}
  ));

  assert_bist_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bist_start |-> !i_bist_busy);

  assert_chain_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chain_start |-> !i_chain_busy);

  assert_record_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_record_write |-> state_r == SEQ_READY && all_final);

  for (genvar i = 0; i < int'(NUM_MEMS); i++) begin : g_record_check
    assume_record_row_width :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) i_record_row[i] < 2 ** ROW_W);
  end

  // one stop cycle per fall of a power input, so falls one cycle apart give two
  assert_stop_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stop && !power_fall |=> !o_stop);

  assert_timeout_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timeout |=> !o_timeout);
`endif

endmodule
