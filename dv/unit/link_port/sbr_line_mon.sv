`timescale 1ns / 1ps

// Decodes one send wire on the sender's own clock, where every half-bit is
// exactly four samples, into data bits, control symbols and violations.
module sbr_line_mon
  import sbr_pkg::*;
(
    input logic i_clk,
    input logic i_line
);

  localparam int EV_BIT = 0;
  localparam int EV_SYM = 1;
  localparam int EV_BAD = 2;

  localparam int BAD_VIOLATION = -1;

  typedef enum int {
    HUNT,
    BIT_FIRST,
    BIT_SECOND,
    SYNC_HIGH,
    SYNC_LOW,
    CODE
  } state_e;

  typedef struct {
    int     kind;
    int     value;
    real    start_t;
    real    end_t;
    longint start_cycle;
    longint end_cycle;
  } event_t;

  event_t events[$];

  longint cycle = 0;
  logic previous = 1'b0;
  int phase = -1;
  longint last_edge = 0;
  state_e state = HUNT;
  logic [3:0] recent = '0;
  real recent_t[4];
  longint recent_cycle[4];
  logic first_half = 1'b0;
  int code_count = 0;
  logic [11:0] code_halves = '0;
  real item_start_t = 0.0;
  longint item_start_cycle = 0;
  real half_ns = 8.0;
  real last_half_t = 0.0;

  // busy statistics
  longint halves_total = 0;
  longint halves_busy = 0;
  longint grid_errors = 0;
  longint violations = 0;

  function automatic bit assigned(logic [4:0] info);
    case (info)
      SYM_IDLE, SYM_START, SYM_END, SYM_ABORT, SYM_RESYNC0, SYM_RESYNC1,
      SYM_TOKEN, SYM_RREQ, SYM_XOFF, SYM_XON:
      return 1'b1;
      default: return info[4] && (info[2:0] <= 3'd4);
    endcase
  endfunction

  function automatic void emit(int kind, int value, real start_t, longint start_cycle, real end_t,
                               longint end_cycle);
    event_t item;
    item.kind = kind;
    item.value = value;
    item.start_t = start_t;
    item.end_t = end_t;
    item.start_cycle = start_cycle;
    item.end_cycle = end_cycle;
    events.push_back(item);
  endfunction

  function automatic void violation(real now_t, longint now_cycle);
    violations++;
    emit(EV_BAD, BAD_VIOLATION, item_start_t, item_start_cycle, now_t + half_ns, now_cycle + 4);
    state = HUNT;
  endfunction

  function automatic void take_half(logic level, real now_t, longint now_cycle);
    halves_total++;
    recent = {recent[2:0], level};
    for (int i = 3; i > 0; i--) begin
      recent_t[i] = recent_t[i-1];
      recent_cycle[i] = recent_cycle[i-1];
    end
    recent_t[0] = now_t;
    recent_cycle[0] = now_cycle;
    case (state)
      HUNT: begin
        if (recent == 4'b1110) begin
          item_start_t = recent_t[3];
          item_start_cycle = recent_cycle[3];
          code_count = 0;
          state = CODE;
        end
      end
      BIT_FIRST: begin
        first_half = level;
        item_start_t = now_t;
        item_start_cycle = now_cycle;
        state = BIT_SECOND;
      end
      BIT_SECOND: begin
        if (first_half != level) begin
          halves_busy += 2;
          emit(EV_BIT, int'(level), item_start_t, item_start_cycle, now_t + half_ns, now_cycle + 4);
          state = BIT_FIRST;
        end else if (level) begin
          state = SYNC_HIGH;
        end else begin
          violation(now_t, now_cycle);
        end
      end
      SYNC_HIGH: begin
        if (level) state = SYNC_LOW;
        else violation(now_t, now_cycle);
      end
      SYNC_LOW: begin
        if (!level) begin
          code_count = 0;
          state = CODE;
        end else begin
          violation(now_t, now_cycle);
        end
      end
      CODE: begin
        code_halves[code_count] = level;
        code_count++;
        if (code_count == 12) begin
          logic [5:0] code;
          bit broken;
          broken = 1'b0;
          for (int i = 0; i < 6; i++) begin
            if (code_halves[2*i] == code_halves[2*i+1]) broken = 1'b1;
            code[i] = code_halves[2*i+1];
          end
          if (broken) begin
            violation(now_t, now_cycle);
          end else if ((^code) || !assigned(code[4:0])) begin
            emit(EV_BAD, int'(code), item_start_t, item_start_cycle, now_t + half_ns,
                 now_cycle + 4);
            state = BIT_FIRST;
          end else begin
            if (code[4:0] != SYM_IDLE) halves_busy += 16;
            emit(EV_SYM, int'(code[4:0]), item_start_t, item_start_cycle, now_t + half_ns,
                 now_cycle + 4);
            state = BIT_FIRST;
          end
        end
      end
      default: state = HUNT;
    endcase
  endfunction

  // half-bit grid from the edges, re-aligned after a dead line
  always @(posedge i_clk) begin
    logic level;
    level = (i_line === 1'b1);
    cycle++;
    if (level != previous) begin
      // an edge off the grid, as when the sender is reset with its wire high,
      // ends the item in progress like a violation
      if (phase >= 0 && (cycle % 4) != longint'(phase)) begin
        grid_errors++;
        if (state != HUNT) violation($realtime, cycle);
        recent = '0;
      end
      phase = int'(cycle % 4);
      last_edge = cycle;
    end
    previous = level;
    if (phase >= 0 && cycle - last_edge > 16) begin
      if (state != HUNT) violation($realtime, cycle);
      phase  = -1;
      recent = '0;
    end
    if (phase >= 0 && (cycle % 4) == longint'(phase)) begin
      if (last_half_t > 0.0 && $realtime - last_half_t < 3.0 * half_ns) begin
        half_ns = $realtime - last_half_t;
      end
      last_half_t = $realtime;
      take_half(level, $realtime, cycle);
    end
  end

  function automatic bit pop(output int kind, output int value, output real start_t,
                             output real end_t, output longint start_cycle,
                             output longint end_cycle);
    if (events.size() == 0) return 1'b0;
    kind = events[0].kind;
    value = events[0].value;
    start_t = events[0].start_t;
    end_t = events[0].end_t;
    start_cycle = events[0].start_cycle;
    end_cycle = events[0].end_cycle;
    void'(events.pop_front());
    return 1'b1;
  endfunction

  function automatic bit in_item();
    return state != BIT_FIRST && state != HUNT;
  endfunction

endmodule
