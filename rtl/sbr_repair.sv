module sbr_repair
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2 ** ADDR_W},
    parameter int unsigned MEM_COL_BITS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_rerun,
    input logic i_pass_done,
    input logic i_rerun_done,
    input logic i_stop,
    input logic i_timeout,
    input logic i_record_copy,
    input logic [NUM_MEMS-1:0][2:0] i_record_state,
    input logic [NUM_MEMS-1:0][ROW_FIELD_W-1:0] i_record_row,

    input logic i_fail,
    input logic [MEM_INDEX_W-1:0] i_fail_mem,
    input logic [ADDR_W-MEM_COL_BITS-1:0] i_fail_row,

    input  logic        i_chain_start,
    input  chain_mode_e i_chain_mode,
    output logic        o_chain_busy,
    output logic        o_chain_done,
    output logic        o_chain_ok,

    output logic [NUM_MEMS-1:0][2:0] o_live_state,
    output logic [NUM_MEMS-1:0] o_live_timeout,
    output logic [NUM_MEMS-1:0][ROW_FIELD_W-1:0] o_live_row,
    output logic [NUM_MEMS-1:0] o_allocated,
    output logic [NUM_MEMS-1:0] o_unrepairable,

    output logic o_rep_shift,
    output logic o_rep_sdi,
    output logic o_rep_update,
    input  logic i_rep_sdo
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned FIELD_W = 1 + ROW_W;
  localparam int unsigned BIT_W = $clog2(FIELD_W);
  localparam int unsigned MEM_SEL_W = (NUM_MEMS > 1) ? $clog2(NUM_MEMS) : 1;
  localparam logic [MEM_SEL_W-1:0] LAST_MEM = MEM_SEL_W'(NUM_MEMS - 1);
  localparam logic [BIT_W-1:0] LAST_BIT = BIT_W'(ROW_W);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [FIELD_W-1:0] field_t;

  typedef enum logic [1:0] {
    PHASE_IDLE  = 2'd0,
    PHASE_FETCH = 2'd1,
    PHASE_SHIFT = 2'd2
  } phase_e;

  logic halt;

  assign halt = i_stop || i_timeout;

  // live state
  mem_state_e                  state_r        [NUM_MEMS];
  row_t                        row_r          [NUM_MEMS];
  logic        [ NUM_MEMS-1:0] timeout_r;
  mem_state_e                  state_nxt      [NUM_MEMS];
  row_t                        row_nxt        [NUM_MEMS];
  logic        [ NUM_MEMS-1:0] timeout_nxt;

  // chain engine
  phase_e                      phase_r;
  chain_mode_e                 mode_r;
  logic                        check_pass_r;
  logic        [MEM_SEL_W-1:0] fetch_mem_r;
  logic        [    BIT_W-1:0] bit_r;
  field_t                      field_r;
  logic                        shift_r;
  logic                        sdi_r;
  logic                        check_r;
  logic                        last_r;
  logic                        update_r;
  logic                        done_r;
  logic                        mismatch_r;

  phase_e                      phase_nxt;
  logic                        check_pass_nxt;
  logic        [MEM_SEL_W-1:0] fetch_mem_nxt;
  logic        [    BIT_W-1:0] bit_nxt;
  field_t                      field_nxt;
  logic                        shift_nxt;
  logic                        sdi_nxt;
  logic                        check_nxt;
  logic                        last_nxt;
  logic                        mismatch_now;
  logic                        chain_fail;

  // field of the instance to fetch
  field_t                      fetch_field;
  logic        [MEM_SEL_W-1:0] fetch_mem_dec;

  always_comb begin
    fetch_field = '0;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (fetch_mem_r == MEM_SEL_W'(i)) begin
        unique case (mode_r)
          CHAIN_ALLOCATED: begin
            if (state_r[i] == MEM_ALLOCATED) fetch_field = {1'b1, row_r[i]};
          end
          CHAIN_RECORD: begin
            if (i_record_state[i] == MEM_REPAIRED) fetch_field = {1'b1, i_record_row[i][ROW_W-1:0]};
          end
          default: ;
        endcase
      end
    end
  end

  assign fetch_mem_dec = (fetch_mem_r == '0) ? LAST_MEM : fetch_mem_r - 1'b1;

  // returned bits are checked on the edge that shifts them out
  assign mismatch_now = mismatch_r || (shift_r && check_r && (i_rep_sdo != sdi_r));
  assign chain_fail = last_r && mismatch_now && !halt;

  // chain sequencing
  always_comb begin
    phase_nxt      = phase_r;
    check_pass_nxt = check_pass_r;
    fetch_mem_nxt  = fetch_mem_r;
    bit_nxt        = bit_r;
    field_nxt      = field_r;
    shift_nxt      = 1'b0;
    sdi_nxt        = 1'b0;
    check_nxt      = 1'b0;
    last_nxt       = 1'b0;

    unique case (phase_r)
      PHASE_IDLE: begin
        if (i_chain_start) begin
          phase_nxt      = PHASE_FETCH;
          check_pass_nxt = 1'b0;
          fetch_mem_nxt  = LAST_MEM;
        end
      end
      PHASE_FETCH: begin
        phase_nxt     = PHASE_SHIFT;
        field_nxt     = fetch_field;
        fetch_mem_nxt = fetch_mem_dec;
        bit_nxt       = '0;
      end
      PHASE_SHIFT: begin
        shift_nxt = 1'b1;
        sdi_nxt   = field_r[0];
        check_nxt = check_pass_r;
        if (bit_r == LAST_BIT) begin
          bit_nxt = '0;
          // instance 0 is being sent once the fetch index has wrapped
          if (fetch_mem_r == LAST_MEM && check_pass_r) begin
            phase_nxt = PHASE_IDLE;
            last_nxt  = 1'b1;
          end else begin
            if (fetch_mem_r == LAST_MEM) check_pass_nxt = 1'b1;
            field_nxt     = fetch_field;
            fetch_mem_nxt = fetch_mem_dec;
          end
        end else begin
          bit_nxt   = bit_r + 1'b1;
          field_nxt = field_r >> 1;
        end
      end
      default: phase_nxt = PHASE_IDLE;
    endcase

    if (halt) begin
      phase_nxt = PHASE_IDLE;
      shift_nxt = 1'b0;
      check_nxt = 1'b0;
      last_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PHASE_IDLE;
      mode_r       <= CHAIN_CLEAR;
      check_pass_r <= 1'b0;
      fetch_mem_r  <= '0;
      bit_r        <= '0;
      field_r      <= '0;
      shift_r      <= 1'b0;
      sdi_r        <= 1'b0;
      check_r      <= 1'b0;
      last_r       <= 1'b0;
      update_r     <= 1'b0;
      done_r       <= 1'b0;
      mismatch_r   <= 1'b0;
    end else begin
      phase_r      <= phase_nxt;
      check_pass_r <= check_pass_nxt;
      fetch_mem_r  <= fetch_mem_nxt;
      bit_r        <= bit_nxt;
      field_r      <= field_nxt;
      shift_r      <= shift_nxt;
      sdi_r        <= sdi_nxt;
      check_r      <= check_nxt;
      last_r       <= last_nxt;
      update_r     <= last_r && !mismatch_now && !halt;
      done_r       <= last_r && !halt;
      if (phase_r == PHASE_IDLE && i_chain_start) begin
        mode_r     <= i_chain_mode;
        mismatch_r <= 1'b0;
      end else begin
        mismatch_r <= mismatch_now;
      end
    end
  end

  assign o_rep_shift  = shift_r;
  assign o_rep_sdi    = sdi_r;
  assign o_rep_update = update_r;
  assign o_chain_busy = (phase_r != PHASE_IDLE) || shift_r || update_r;
  assign o_chain_done = done_r;
  assign o_chain_ok   = !mismatch_r;

  // allocator and live state
  always_comb begin
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      logic unfinished;
      logic hit;

      unfinished     = (state_r[i] == MEM_NOT_RUN) || (state_r[i] == MEM_ALLOCATED);
      hit            = i_fail && (i_fail_mem == MEM_INDEX_W'(i));
      state_nxt[i]   = state_r[i];
      row_nxt[i]     = row_r[i];
      timeout_nxt[i] = timeout_r[i];

      if (i_stop) begin
        if (unfinished) begin
          state_nxt[i] = MEM_NOT_RUN;
          row_nxt[i]   = '0;
        end
      end else if (i_timeout) begin
        if (unfinished) begin
          state_nxt[i]   = MEM_UNREPAIRABLE;
          timeout_nxt[i] = 1'b1;
        end
      end else if (i_clear) begin
        state_nxt[i]   = MEM_NOT_RUN;
        row_nxt[i]     = '0;
        timeout_nxt[i] = 1'b0;
      end else if (i_record_copy) begin
        state_nxt[i]   = mem_state_e'(i_record_state[i]);
        row_nxt[i]     = i_record_row[i][ROW_W-1:0];
        timeout_nxt[i] = 1'b0;
      end else if (chain_fail) begin
        if (mode_r == CHAIN_CLEAR || (mode_r == CHAIN_ALLOCATED && state_r[i] == MEM_ALLOCATED)) begin
          state_nxt[i] = MEM_UNREPAIRABLE;
        end
      end else if (i_pass_done) begin
        if (state_r[i] == MEM_NOT_RUN) state_nxt[i] = MEM_PASS;
      end else if (i_rerun_done) begin
        if (state_r[i] == MEM_ALLOCATED) state_nxt[i] = MEM_REPAIRED;
      end else if (hit) begin
        if (state_r[i] == MEM_ALLOCATED && (i_rerun || i_fail_row != row_r[i])) begin
          state_nxt[i] = MEM_UNREPAIRABLE;
        end else if (state_r[i] == MEM_NOT_RUN && !i_rerun) begin
          state_nxt[i] = MEM_ALLOCATED;
          row_nxt[i]   = i_fail_row;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        state_r[i] <= MEM_NOT_RUN;
        row_r[i]   <= '0;
      end
      timeout_r <= '0;
    end else begin
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        state_r[i] <= state_nxt[i];
        row_r[i]   <= row_nxt[i];
      end
      timeout_r <= timeout_nxt;
    end
  end

  always_comb begin
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      o_live_state[i]   = state_r[i];
      o_live_row[i]     = ROW_FIELD_W'(row_r[i]);
      o_allocated[i]    = state_r[i] == MEM_ALLOCATED;
      o_unrepairable[i] = state_r[i] == MEM_UNREPAIRABLE;
    end
  end

  assign o_live_timeout = timeout_r;

`ifndef SYNTHESIS
  localparam int unsigned CHAIN_BITS = NUM_MEMS * FIELD_W;

  // rows of the failing instance
  int unsigned fail_rows;

  always_comb begin
    fail_rows = 0;
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      if (i_fail_mem == MEM_INDEX_W'(i)) fail_rows = MEM_WORDS[i] >> MEM_COL_BITS;
    end
  end

  // shifts since the last start, and whether a stop came in between
  int unsigned shifts_seen;
  logic        stopped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shifts_seen <= 0;
      stopped     <= 1'b0;
    end else if (phase_r == PHASE_IDLE && i_chain_start) begin
      shifts_seen <= 0;
      stopped     <= 1'b0;
    end else begin
      if (o_rep_shift) shifts_seen <= shifts_seen + 1;
      if (halt && o_chain_busy) stopped <= 1'b1;
    end
  end

  assume_start_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_start |-> !o_chain_busy);

  assume_fail_in_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail |-> 32'(i_fail_mem) < NUM_MEMS && 32'(i_fail_row) < fail_rows);

  // update only after both full shifts and a clean check
  assert_update_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rep_update |-> o_chain_ok && shifts_seen == 2 * CHAIN_BITS && !stopped);

  assert_update_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rep_update |=> !o_rep_update);

  assert_update_not_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rep_update && o_rep_shift));

  assert_done_with_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chain_done |-> shifts_seen == 2 * CHAIN_BITS && o_rep_update == o_chain_ok);

  // a stop quiets the chain in the next cycle
  assert_stop_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    halt |=> !o_rep_shift && !o_rep_update && !o_chain_done && !o_chain_busy);

  assert_phase_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r != 2'd3);

  for (genvar i = 0; i < int'(NUM_MEMS); i++) begin : g_live_check
    assert_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[i] <= MEM_UNREPAIRABLE);

    assert_not_run_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[i] == MEM_NOT_RUN |-> row_r[i] == '0 && !timeout_r[i]);

    assert_timeout_unrepairable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timeout_r[i] |-> state_r[i] == MEM_UNREPAIRABLE);
  end
`endif

endmodule
