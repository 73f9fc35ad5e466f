package tb_lbist_pkg;

  import sbr_lbist_model_pkg::*;

  localparam int unsigned CTL_BITS = 40;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COMMIT_BITS = 4096;
  localparam int unsigned NUM_FIELDS = 16;
  localparam int unsigned NUM_OPS = 8;

  typedef logic [COMMIT_BITS-1:0] bank_t;

  typedef struct {
    int unsigned field;
    logic [31:0] value;
  } field_write_t;

  // pins and state of the companion in one cycle
  typedef struct packed {
    logic [2:0] state;
    bit test_mode;
    bit scan_en;
    bit clk_en;
    bit busy;
    bit window_end;
  } cycle_t;

  localparam cycle_t CYCLE_IDLE = '{
      state: LBM_STATE_IDLE,
      test_mode: 1'b0,
      scan_en: 1'b0,
      clk_en: 1'b0,
      busy: 1'b1,
      window_end: 1'b0
  };

  function automatic cycle_t held_cycle(int unsigned state);
    cycle_t held = CYCLE_IDLE;
    held.state = 3'(state);
    held.test_mode = state inside {LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_SCAN, LBM_STATE_DONE,
                                   LBM_STATE_STOPPED};
    held.scan_en = state inside {LBM_STATE_BIST, LBM_STATE_SCAN};
    held.busy = state != LBM_STATE_SCAN;
    return held;
  endfunction

  function automatic string op_name(int unsigned op);
    case (op)
      LBM_OP_NOP: return "NOP";
      LBM_OP_WRITE: return "WRITE";
      LBM_OP_START_BIST: return "START_BIST";
      LBM_OP_START_SCAN: return "START_SCAN";
      LBM_OP_STOP: return "STOP";
      LBM_OP_EXIT: return "EXIT";
      default: return $sformatf("op %0d", op);
    endcase
  endfunction

  function automatic string state_name(int unsigned state);
    case (state)
      LBM_STATE_IDLE: return "IDLE";
      LBM_STATE_BIST: return "BIST";
      LBM_STATE_WINDOW: return "WINDOW";
      LBM_STATE_SCAN: return "SCAN";
      LBM_STATE_DONE: return "DONE";
      LBM_STATE_STOPPED: return "STOPPED";
      LBM_STATE_ABORTED: return "ABORTED";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  function automatic string result_name(int unsigned result);
    case (result)
      LBM_RESULT_NONE: return "NONE";
      LBM_RESULT_OK: return "OK";
      LBM_RESULT_BUSY: return "BUSY";
      LBM_RESULT_NO_POWER: return "NO_POWER";
      LBM_RESULT_RANGE: return "RANGE";
      LBM_RESULT_LENGTH: return "LENGTH";
      LBM_RESULT_BAD_OP: return "BAD_OP";
      default: return $sformatf("result %0d", result);
    endcase
  endfunction

  function automatic logic [CTL_BITS-1:0] ctl_word(int unsigned op, int unsigned field,
                                                   logic [31:0] value);
    logic [CTL_BITS-1:0] word = '0;
    word[31:0]  = value;
    word[35:32] = 4'(field);
    word[38:36] = 3'(op);
    return word;
  endfunction

  // control register and fields as the tester sees them
  class ctl_expect;
    int unsigned num_chains;
    logic [31:0] field_value[10];
    int unsigned read_field;
    int unsigned result;
    bit length_error;
    logic [31:0] signature;
    logic [15:0] pattern_count;
    logic [12:0] shift_count;

    // a signature read is compared only once the last chain shift has settled
    longint signature_settled;

    function new(int unsigned num_chains);
      this.num_chains = num_chains;
      reset();
    endfunction

    function void reset();
      field_value = '{32'd1, 32'd1, 32'd32, 32'd2, 32'd1, 32'd1, 32'd1, 32'd32, 32'd0, 32'd0};
      read_field = LBM_FIELD_SEED;
      result = LBM_RESULT_NONE;
      length_error = 1'b0;
      signature = '0;
      pattern_count = '0;
      shift_count = '0;
      signature_settled = 0;
    endfunction

    function logic [31:0] mask_bits(int unsigned field);
      int unsigned chains;
      if (field == LBM_FIELD_MASK_LO) chains = (num_chains > 32) ? 32 : num_chains;
      else chains = (num_chains > 32) ? num_chains - 32 : 0;
      return (chains == 32) ? 32'hffff_ffff : (32'd1 << chains) - 32'd1;
    endfunction

    function bit present(int unsigned field);
      if (field == LBM_FIELD_MASK_HI) return num_chains > 32;
      return field <= LBM_FIELD_STATUS;
    endfunction

    function bit legal(int unsigned field, logic [31:0] value);
      case (field)
        LBM_FIELD_SEED: return value != 0;
        LBM_FIELD_PATTERNS: return value >= 1 && value <= 65_535;
        LBM_FIELD_LENGTH: return value >= 1 && value <= 4_096;
        LBM_FIELD_PULSES: return value >= 1 && value <= 4;
        LBM_FIELD_INTERVAL, LBM_FIELD_RATE: return value inside {1, 2, 4, 8};
        LBM_FIELD_SETTLE: return value <= 7;
        LBM_FIELD_WARMUP: return value <= 255;
        LBM_FIELD_MASK_LO, LBM_FIELD_MASK_HI:
        return present(field) && (value & ~mask_bits(field)) == 0;
        default: return 1'b0;
      endcase
    endfunction

    function logic [7:0] status_byte(int unsigned state);
      return {length_error, 4'(result), 3'(state)};
    endfunction

    function logic [31:0] read(int unsigned field, int unsigned state);
      if (!present(field)) return '0;
      case (field)
        LBM_FIELD_SIGNATURE: return signature;
        LBM_FIELD_PATTERN_COUNT: return {16'd0, pattern_count};
        LBM_FIELD_STATUS: return {3'd0, shift_count, 8'd0, status_byte(state)};
        default: return field_value[field];
      endcase
    endfunction

    function logic [CTL_BITS-1:0] word(int unsigned state);
      return {status_byte(state), read(read_field, state)};
    endfunction

    function int unsigned length();
      return field_value[LBM_FIELD_LENGTH];
    endfunction

    function int unsigned warmup();
      return field_value[LBM_FIELD_WARMUP];
    endfunction

    function logic [63:0] masked();
      return {field_value[LBM_FIELD_MASK_HI], field_value[LBM_FIELD_MASK_LO]};
    endfunction

    // an op at its update edge: the result, and the field and run effects that do not
    // depend on time; the caller plans the pins
    function int unsigned apply(int unsigned op, int unsigned field, logic [31:0] value,
                                int unsigned state, bit awake);
      bit running = state inside {LBM_STATE_BIST, LBM_STATE_WINDOW, LBM_STATE_SCAN};
      int unsigned outcome = LBM_RESULT_OK;
      read_field = field;
      case (op)
        LBM_OP_NOP: return result;
        LBM_OP_WRITE, LBM_OP_START_BIST, LBM_OP_START_SCAN: begin
          if (running) outcome = LBM_RESULT_BUSY;
          else if (!awake) outcome = LBM_RESULT_NO_POWER;
          else if (op == LBM_OP_WRITE && !legal(field, value)) outcome = LBM_RESULT_RANGE;
          else if (op == LBM_OP_START_SCAN && warmup() + length() + DEPTH > COMMIT_BITS)
            outcome = LBM_RESULT_LENGTH;
        end
        LBM_OP_STOP, LBM_OP_EXIT: outcome = LBM_RESULT_OK;
        default: outcome = LBM_RESULT_BAD_OP;
      endcase
      result = outcome;
      if (outcome != LBM_RESULT_OK) return outcome;
      case (op)
        LBM_OP_WRITE: field_value[field] = value;
        LBM_OP_START_BIST: begin
          signature = '0;
          pattern_count = '0;
          length_error = 1'b0;
        end
        LBM_OP_START_SCAN: begin
          pattern_count = '0;
          length_error  = 1'b0;
          shift_count   = '0;
        end
        LBM_OP_EXIT: length_error = 1'b0;
        default: ;
      endcase
      return outcome;
    endfunction
  endclass

endpackage
