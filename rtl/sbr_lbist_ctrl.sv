module sbr_lbist_ctrl
  import sbr_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_sel,
    input  logic i_capture,
    input  logic i_shift,
    input  logic i_update,
    input  logic i_tdi,
    output logic o_tdo,

    input logic                    i_awake,
    input state_e                  i_state,
    input logic   [    MISR_W-1:0] i_signature,
    input logic   [PATTERNS_W-1:0] i_pattern_count,
    input logic   [   COUNT_W-1:0] i_shift_count,
    input logic                    i_length_error,

    output cfg_t                  o_cfg,
    output logic [NUM_CHAINS-1:0] o_mask,

    output logic o_start_bist,
    output logic o_start_scan,
    output logic o_stop,
    output logic o_exit
);

  // chains per mask field, and the chains present in each
  localparam int unsigned FIELD_CHAINS = CTL_VALUE_W;
  localparam int unsigned LO_CHAINS = (NUM_CHAINS < FIELD_CHAINS) ? NUM_CHAINS : FIELD_CHAINS;
  localparam int unsigned HI_CHAINS = NUM_CHAINS - LO_CHAINS;
  localparam logic [CTL_VALUE_W-1:0] LO_VALID = CTL_VALUE_W'((64'd1 << LO_CHAINS) - 64'd1);
  localparam logic [CTL_VALUE_W-1:0] HI_VALID = CTL_VALUE_W'((64'd1 << HI_CHAINS) - 64'd1);

  // interval and rate are written as 1, 2, 4 or 8 and held as their logarithm
  localparam int unsigned STEP_W = 2 ** LOG_STEP_W;
  localparam int unsigned SUM_W = LENGTH_W + 1;

  function automatic logic [LOG_STEP_W-1:0] step_log(logic [STEP_W-1:0] step);
    step_log = '0;
    for (int i = 0; i < int'(STEP_W); i++) begin
      if (step[i]) step_log = step_log | LOG_STEP_W'(i);
    end
  endfunction

  function automatic logic step_legal(logic [CTL_VALUE_W-1:0] value);
    step_legal = (value[CTL_VALUE_W-1:STEP_W] == '0) && $onehot(value[STEP_W-1:0]);
  endfunction

  function automatic logic scan_fits(logic [WARMUP_W-1:0] warmup, logic [LENGTH_W-1:0] length);
    scan_fits = SUM_W'(warmup) + SUM_W'(length) + SUM_W'(SCAN_DEPTH) <= SUM_W'(MAX_COMMIT_BITS);
  endfunction

  localparam logic SCAN_FITS_RESET = scan_fits(CFG_RESET.warmup, CFG_RESET.length);

  logic [CTL_W-1:0] shift_r;
  logic [CTL_FIELD_W-1:0] read_field_r;
  result_e result_r;
  cfg_t cfg_r;
  logic [NUM_CHAINS-1:0] mask_r;
  logic scan_fits_r;

  logic [CTL_W-1:0] shift_nxt;
  logic [CTL_FIELD_W-1:0] read_field_nxt;
  result_e result_nxt;
  cfg_t cfg_nxt;
  logic [NUM_CHAINS-1:0] mask_nxt;

  // shifted-in fields
  op_e op;
  logic [CTL_FIELD_W-1:0] field;
  logic [CTL_VALUE_W-1:0] value;

  assign op    = op_e'(shift_r[CTL_OP_LSB+:CTL_OP_W]);
  assign field = shift_r[CTL_FIELD_LSB+:CTL_FIELD_W];
  assign value = shift_r[CTL_VALUE_W-1:0];

  // op decode and refusals
  logic update;
  logic run_busy;
  logic may_start;
  logic value_legal;
  logic write_taken;

  assign update = i_sel && i_update;
  assign run_busy = (i_state == STATE_BIST) || (i_state == STATE_WINDOW) || (i_state == STATE_SCAN);
  assign may_start = !run_busy && i_awake;

  // the scan length check is registered from the next configuration, so the start decode that
  // feeds the sequencer in the same cycle sees a flop
  assign o_start_bist = update && (op == OP_START_BIST) && may_start;
  assign o_start_scan = update && (op == OP_START_SCAN) && may_start && scan_fits_r;
  assign o_stop = update && (op == OP_STOP);
  assign o_exit = update && (op == OP_EXIT);

  always_comb begin
    unique case (field)
      FIELD_SEED: value_legal = value != '0;
      FIELD_PATTERNS: value_legal = (value[CTL_VALUE_W-1:PATTERNS_W] == '0) && (value != '0);
      FIELD_LENGTH: value_legal = (value != '0) && (value <= MAX_LENGTH);
      FIELD_PULSES: value_legal = (value != '0) && (value <= MAX_PULSES);
      FIELD_INTERVAL: value_legal = step_legal(value);
      FIELD_SETTLE: value_legal = value[CTL_VALUE_W-1:SETTLE_W] == '0;
      FIELD_RATE: value_legal = step_legal(value);
      FIELD_WARMUP: value_legal = value[CTL_VALUE_W-1:WARMUP_W] == '0;
      FIELD_MASK_LO: value_legal = (value & ~LO_VALID) == '0;
      FIELD_MASK_HI: value_legal = (HI_CHAINS != 0) && ((value & ~HI_VALID) == '0);
      default: value_legal = 1'b0;
    endcase
  end

  assign write_taken = update && (op == OP_WRITE) && may_start && value_legal;

  always_comb begin
    result_nxt = result_r;
    if (update) begin
      unique case (op)
        OP_NOP: ;
        OP_WRITE, OP_START_BIST, OP_START_SCAN: begin
          if (run_busy) result_nxt = RESULT_BUSY;
          else if (!i_awake) result_nxt = RESULT_NO_POWER;
          else if (op == OP_WRITE && !value_legal) result_nxt = RESULT_RANGE;
          else if (op == OP_START_SCAN && !scan_fits_r) result_nxt = RESULT_LENGTH;
          else result_nxt = RESULT_OK;
        end
        OP_STOP, OP_EXIT: result_nxt = RESULT_OK;
        default: result_nxt = RESULT_BAD_OP;
      endcase
    end
  end

  assign read_field_nxt = update ? field : read_field_r;

  // configuration write
  always_comb begin
    cfg_nxt = cfg_r;
    if (write_taken) begin
      unique case (field)
        FIELD_SEED: cfg_nxt.seed = value;
        FIELD_PATTERNS: cfg_nxt.patterns = value[PATTERNS_W-1:0];
        FIELD_LENGTH: cfg_nxt.length = value[LENGTH_W-1:0];
        FIELD_PULSES: cfg_nxt.pulses_m1 = value[PULSES_W-1:0] - PULSES_W'(1);
        FIELD_INTERVAL: cfg_nxt.interval_log = step_log(value[STEP_W-1:0]);
        FIELD_SETTLE: cfg_nxt.settle = value[SETTLE_W-1:0];
        FIELD_RATE: cfg_nxt.rate_log = step_log(value[STEP_W-1:0]);
        FIELD_WARMUP: cfg_nxt.warmup = value[WARMUP_W-1:0];
        default: ;
      endcase
    end
  end

  // chain i sits in bit i mod 32 of MASK_LO or MASK_HI
  always_comb begin
    mask_nxt = mask_r;
    for (int i = 0; i < int'(NUM_CHAINS); i++) begin
      if (write_taken && (field == ((i < int'(FIELD_CHAINS)) ? FIELD_MASK_LO : FIELD_MASK_HI))) begin
        mask_nxt[i] = value[i%FIELD_CHAINS];
      end
    end
  end

  // capture value
  logic [CTL_VALUE_W-1:0] mask_lo_word;
  logic [CTL_VALUE_W-1:0] mask_hi_word;
  logic [CTL_STATUS_W-1:0] status;
  logic [CTL_VALUE_W-1:0] status_word;
  logic [CTL_VALUE_W-1:0] read_value;
  logic [CTL_W-1:0] capture_value;

  always_comb begin
    mask_lo_word = '0;
    mask_hi_word = '0;
    for (int i = 0; i < int'(NUM_CHAINS); i++) begin
      if (i < int'(FIELD_CHAINS)) mask_lo_word[i%FIELD_CHAINS] = mask_r[i];
      else mask_hi_word[i%FIELD_CHAINS] = mask_r[i];
    end
  end

  always_comb begin
    status = '0;
    status[STATUS_STATE_LSB+:$bits(state_e)] = i_state;
    status[STATUS_RESULT_LSB+:$bits(result_e)] = result_r;
    status[STATUS_LENGTH_ERROR_BIT] = i_length_error;

    status_word = '0;
    status_word[CTL_STATUS_W-1:0] = status;
    status_word[STATUS_COUNT_LSB+:COUNT_W] = i_shift_count;
  end

  always_comb begin
    unique case (read_field_r)
      FIELD_SEED: read_value = cfg_r.seed;
      FIELD_PATTERNS: read_value = CTL_VALUE_W'(cfg_r.patterns);
      FIELD_LENGTH: read_value = CTL_VALUE_W'(cfg_r.length);
      FIELD_PULSES: read_value = CTL_VALUE_W'(cfg_r.pulses_m1) + CTL_VALUE_W'(1);
      FIELD_INTERVAL: read_value = CTL_VALUE_W'(1) << cfg_r.interval_log;
      FIELD_SETTLE: read_value = CTL_VALUE_W'(cfg_r.settle);
      FIELD_RATE: read_value = CTL_VALUE_W'(1) << cfg_r.rate_log;
      FIELD_WARMUP: read_value = CTL_VALUE_W'(cfg_r.warmup);
      FIELD_MASK_LO: read_value = mask_lo_word;
      FIELD_MASK_HI: read_value = mask_hi_word;
      FIELD_SIGNATURE: read_value = i_signature;
      FIELD_PATTERN_COUNT: read_value = CTL_VALUE_W'(i_pattern_count);
      FIELD_STATUS: read_value = status_word;
      default: read_value = '0;
    endcase
  end

  always_comb begin
    capture_value = '0;
    capture_value[CTL_VALUE_W-1:0] = read_value;
    capture_value[CTL_STATUS_LSB+:CTL_STATUS_W] = status;
  end

  // shift register
  always_comb begin
    shift_nxt = shift_r;
    if (i_sel && i_capture) shift_nxt = capture_value;
    else if (i_sel && i_shift) shift_nxt = {i_tdi, shift_r[CTL_W-1:1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r      <= '0;
      read_field_r <= FIELD_SEED;
      result_r     <= RESULT_NONE;
      cfg_r        <= CFG_RESET;
      mask_r       <= '0;
      scan_fits_r  <= SCAN_FITS_RESET;
    end else begin
      shift_r      <= shift_nxt;
      read_field_r <= read_field_nxt;
      result_r     <= result_nxt;
      cfg_r        <= cfg_nxt;
      mask_r       <= mask_nxt;
      scan_fits_r  <= scan_fits(cfg_nxt.warmup, cfg_nxt.length);
    end
  end

  assign o_tdo  = shift_r[0];
  assign o_cfg  = cfg_r;
  assign o_mask = mask_r;

`ifndef SYNTHESIS
  logic [3:0] ops;
  logic       fits_now;
  logic       cfg_held;

  assign ops      = {o_start_bist, o_start_scan, o_stop, o_exit};
  assign fits_now = scan_fits(cfg_r.warmup, cfg_r.length);
  assign cfg_held = (cfg_nxt == cfg_r) && (mask_nxt == mask_r);

  assert_tdo_bit0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tdo === shift_r[0]);

  // ops are single pulses of a taken update
  assert_ops_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ops));

  assert_ops_on_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ops != '0 |-> update);

  assert_start_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_start_bist || o_start_scan |-> !run_busy && i_awake);

  assert_scan_start_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_start_scan |-> 32'(cfg_r.warmup) + 32'(cfg_r.length) + SCAN_DEPTH <= MAX_COMMIT_BITS);

  assert_fits_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_fits_r == fits_now);

  // configuration changes only by a taken write
  assert_refused_write_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update && op == OP_WRITE && result_nxt != RESULT_OK |-> cfg_held);

  assert_cfg_only_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_taken |-> cfg_held);

  assert_write_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_taken |-> result_nxt == RESULT_OK);

  assert_cfg_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cfg_r.seed != '0 && cfg_r.patterns != '0 && cfg_r.length != '0 && 32'(cfg_r.length) <= MAX_LENGTH);

  assert_mask_chains_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mask_lo_word & ~LO_VALID) == '0 && (mask_hi_word & ~HI_VALID) == '0);

  // result and read field
  assert_nop_keeps_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update && op == OP_NOP |-> result_nxt == result_r);

  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assert_busy_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && update && op inside {OP_WRITE, OP_START_BIST, OP_START_SCAN} && run_busy
      |=> result_r == RESULT_BUSY);

  assert_power_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && update && op inside {OP_WRITE, OP_START_BIST, OP_START_SCAN} && !run_busy && !i_awake
      |=> result_r == RESULT_NO_POWER);

  assert_read_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && update |=> read_field_r == $past(
      field
  ));

  assert_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_r <= RESULT_BAD_OP);
`endif

endmodule
