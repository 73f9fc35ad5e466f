`timescale 1ns / 1ps

// power controller of one domain
module sbr_power #(
    parameter int unsigned HUB = 0,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned NUM_SEGS = 32
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    output logic                o_pwr_good,
    output logic                o_wake_req,
    input  logic                i_wake_ack,
    input  logic                i_mem_ready,
    input  logic [NUM_MEMS-1:0] i_tb_sel,
    input  logic                i_rep_shift,
    input  logic                i_rep_update,
    input  logic [NUM_SEGS-1:0] i_seg_sel,
    input  logic                i_seg_update,
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic [        11:0] i_paddr,
    input  logic [        31:0] i_prdata,
    input  logic                i_pready
);
  import sbr_pkg::*;
  import sbr_mem_model_pkg::*;

  // an update already on its way when the request arrives cannot be stopped: two synchronizer
  // flops and the edge detect come before any engine sees the request
  localparam int unsigned UPDATE_GRACE = 4;

  initial begin
    o_pwr_good = 1'b1;
    o_wake_req = 1'b0;
  end

  longint unsigned cycle = 0;
  longint unsigned wake_cycle = 0;
  longint unsigned off_cycle = 0;
  longint unsigned ready_cycle = 0;
  longint unsigned boot_cycles = 0;
  bit ready_seen = 1'b0;
  bit reset_edge = 1'b0;
  int unsigned phase = PHASE_WAIT;
  int unsigned updates = 0;
  longint unsigned select_cycles = 0;
  longint unsigned last_select_cycle = 0;
  longint unsigned last_update_cycle = 0;
  bit seg_stop_open = 1'b0;
  bit last_ack = 1'b0;
  bit last_ready = 1'b0;
  bit last_shift = 1'b0;

  function automatic bit domain_on();
    return o_wake_req && o_pwr_good;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    hub_cycle[HUB] = cycle;
    reset_edge = i_rst_n !== 1'b1;
  end

  // pins change just after a hub edge; they are asynchronous to the hub all the same
  task automatic set_wake(bit value);
    @(posedge i_clk);
    #0.3;
    if (value && !o_wake_req && o_pwr_good) begin
      wake_cycle = cycle;
      run_start();
    end
    if (!value && o_wake_req && o_pwr_good) stop_start();
    o_wake_req = value;
  endtask

  task automatic set_power(bit value);
    @(posedge i_clk);
    #0.3;
    if (!value && o_pwr_good && o_wake_req) stop_start();
    if (value && !o_pwr_good && o_wake_req) begin
      wake_cycle = cycle;
      run_start();
    end
    o_pwr_good = value;
  endtask

  function automatic void run_start();
    ready_seen = 1'b0;
    phase = PHASE_WAIT;
    updates = 0;
    select_cycles = 0;
    mem_run_begin(HUB);
  endfunction

  function automatic void stop_start();
    off_cycle = cycle;
    stop_request_cycle[HUB] = cycle;
    seg_stop_open = 1'b1;
  endfunction

  // the start bit begins a run while memory is ready
  function automatic void rerun_start();
    wake_cycle = cycle;
    run_start();
  endfunction

  task automatic wait_ready(longint unsigned timeout_cycles, output bit ok);
    longint unsigned start = cycle;
    while (!ready_seen && cycle - start < timeout_cycles) @(negedge i_clk);
    ok = ready_seen;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge i_clk);
  endtask

  task automatic wait_phase(int unsigned target, longint unsigned timeout_cycles, output bit ok);
    longint unsigned start = cycle;
    while (phase != target && cycle - start < timeout_cycles) @(negedge i_clk);
    ok = phase == target;
  endtask

  function automatic void set_phase(int unsigned value);
    phase = value;
    mem_log_phase(HUB, value);
  endfunction

  function automatic void error(string text);
    mem_error(HUB, text);
  endfunction

  // pin checks, on the settled values between edges
  always @(negedge i_clk) begin
    bit any_select;
    bit chain_active;
    longint unsigned since_off;
    any_select = i_tb_sel != '0;
    chain_active = i_rep_shift === 1'b1 || i_rep_update === 1'b1;
    // the outputs hold their reset values until the first edge after a reset of any length
    if (reset_edge) begin
      if (i_tb_sel !== '0 || i_rep_shift !== 1'b0 || i_rep_update !== 1'b0 || i_seg_sel !== '0 ||
          i_seg_update !== 1'b0)
        error("select, shift or update not low in reset");
      if (i_mem_ready !== 1'b0 || i_wake_ack !== 1'b0)
        error("o_mem_ready or o_wake_ack not low in reset");
      ready_seen = 1'b0;
      last_ack = 1'b0;
      last_ready = 1'b0;
      phase = PHASE_WAIT;
    end else if (i_rst_n === 1'b1) begin
      since_off = cycle - off_cycle;

      // phase of the run as the pins show it
      if (i_rep_shift === 1'b1 && !last_shift) begin
        if (phase == PHASE_WAIT) set_phase(PHASE_CLEAR);
        else if (phase == PHASE_FIRST) set_phase(PHASE_REPAIR);
      end
      if (i_rep_shift === 1'b1) mem_log_shift(HUB);
      if (any_select) begin
        if (phase == PHASE_CLEAR) set_phase(PHASE_FIRST);
        else if (phase == PHASE_REPAIR) set_phase(PHASE_RERUN);
        select_cycles++;
        last_select_cycle = cycle;
      end
      if (i_rep_update === 1'b1) begin
        updates++;
        last_update_cycle = cycle;
      end

      // handshake
      if (i_mem_ready === 1'b1 && i_wake_ack !== 1'b1) error("o_mem_ready high without o_wake_ack");
      if (i_wake_ack === 1'b1 && !last_ack && i_mem_ready !== 1'b1)
        error("o_wake_ack rose without o_mem_ready");
      if (i_wake_ack !== 1'b1 && last_ack && domain_on())
        error("o_wake_ack fell while the wake request is held with power good");
      if (i_mem_ready === 1'b1 && !last_ready) begin
        if (!domain_on()) error("o_mem_ready rose without a wake request and power good");
        ready_cycle = cycle;
        boot_cycles = cycle - wake_cycle;
        ready_seen = 1'b1;
      end
      if (i_mem_ready === 1'b1 && (any_select || chain_active))
        error("test bus or repair chain active with o_mem_ready high");

      // stop: quiet within ABORT_CYCLES of the request, no update pulse after the grace
      if (!domain_on()) begin
        if (since_off > UPDATE_GRACE && i_rep_update === 1'b1)
          error($sformatf("repair update %0d cycles after the power-off request", since_off));
        if (since_off >= ABORT_CYCLES && (any_select || i_rep_shift === 1'b1))
          error($sformatf("test bus or repair chain active %0d cycles after the power-off request",
                          since_off));
        if (since_off >= ABORT_CYCLES && (i_mem_ready !== 1'b0 || i_wake_ack !== 1'b0))
          error($sformatf("o_mem_ready or o_wake_ack high %0d cycles after the power-off request",
                          since_off));
      end
      if (seg_stop_open) begin
        if (i_seg_sel === '0) seg_stop_open = 1'b0;
        else if (since_off > UPDATE_GRACE && i_seg_update === 1'b1)
          error($sformatf("segment update %0d cycles after the power-off request", since_off));
        else if (since_off >= ABORT_CYCLES)
          error($sformatf("segment still selected %0d cycles after the power-off request",
                          since_off));
      end
      last_ack = i_wake_ack === 1'b1;
      last_ready = i_mem_ready === 1'b1;
    end
    last_shift = i_rep_shift === 1'b1;
  end

  // a live state read back while memory is ready is final
  logic live_read;
  assign live_read = i_psel && i_penable && i_pready && !i_pwrite &&
      i_paddr[11:2] >= REG_LIVE0 && i_paddr[11:2] < REG_LIVE0 + NUM_MEMS;

  property ready_states_final;
    @(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      live_read && i_mem_ready |-> i_prdata[2:0] inside {3'd1, 3'd3, 3'd4};
  endproperty

  property ready_engines_idle;
    @(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_mem_ready |-> i_tb_sel == '0 && !i_rep_shift && !i_rep_update;
  endproperty

  a_ready_states_final :
  assert property (ready_states_final)
  else error("live state read back with o_mem_ready high is not final");

  a_ready_engines_idle :
  assert property (ready_engines_idle)
  else error("o_mem_ready high while the test bus or repair chain is active");

endmodule
