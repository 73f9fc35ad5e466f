module sbr_lbist
  import sbr_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_pwr_good,
    input logic i_wake_req,

    input  logic i_ctl_sel,
    input  logic i_dat_sel,
    input  logic i_seg_capture,
    input  logic i_seg_shift,
    input  logic i_seg_update,
    input  logic i_seg_tdi,
    output logic o_ctl_tdo,
    output logic o_dat_tdo,
    output logic o_dat_busy,

    output logic                  o_test_mode,
    output logic                  o_scan_en,
    output logic                  o_clk_en,
    output logic [NUM_CHAINS-1:0] o_chain_si,
    input  logic [NUM_CHAINS-1:0] i_chain_so
);

  // domain power state
  logic pwr_good;
  logic wake_req;
  logic awake;

  sbr_sync u_pwr_good_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pwr_good),
      .o_sync (pwr_good)
  );

  sbr_sync u_wake_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_wake_req),
      .o_sync (wake_req)
  );

  assign awake = pwr_good && wake_req;

  // control register
  state_e                  state;
  cfg_t                    cfg;
  logic   [NUM_CHAINS-1:0] mask;
  logic                    start_bist;
  logic                    start_scan;
  logic                    stop;
  logic                    exit;
  logic   [    MISR_W-1:0] signature;
  logic   [PATTERNS_W-1:0] pattern_count;
  logic   [   COUNT_W-1:0] shift_count;
  logic                    length_error;

  sbr_lbist_ctrl #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sel          (i_ctl_sel),
      .i_capture      (i_seg_capture),
      .i_shift        (i_seg_shift),
      .i_update       (i_seg_update),
      .i_tdi          (i_seg_tdi),
      .o_tdo          (o_ctl_tdo),
      .i_awake        (awake),
      .i_state        (state),
      .i_signature    (signature),
      .i_pattern_count(pattern_count),
      .i_shift_count  (shift_count),
      .i_length_error (length_error),
      .o_cfg          (cfg),
      .o_mask         (mask),
      .o_start_bist   (start_bist),
      .o_start_scan   (start_scan),
      .o_stop         (stop),
      .o_exit         (exit)
  );

  // mode sequencer
  logic gen_enable;
  logic gen_load;
  logic gen_clear;
  logic gen_step;
  logic gen_inject;
  logic misr_clear;
  logic misr_take;

  sbr_lbist_seq u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_awake        (awake),
      .i_cfg          (cfg),
      .i_start_bist   (start_bist),
      .i_start_scan   (start_scan),
      .i_stop         (stop),
      .i_exit         (exit),
      .i_dat_sel      (i_dat_sel),
      .i_capture      (i_seg_capture),
      .i_shift        (i_seg_shift),
      .i_update       (i_seg_update),
      .i_tdi          (i_seg_tdi),
      .o_state        (state),
      .o_test_mode    (o_test_mode),
      .o_scan_en      (o_scan_en),
      .o_clk_en       (o_clk_en),
      .o_dat_busy     (o_dat_busy),
      .o_gen_enable   (gen_enable),
      .o_gen_load     (gen_load),
      .o_gen_clear    (gen_clear),
      .o_gen_step     (gen_step),
      .o_gen_inject   (gen_inject),
      .o_misr_clear   (misr_clear),
      .o_misr_take    (misr_take),
      .o_pattern_count(pattern_count),
      .o_shift_count  (shift_count),
      .o_length_error (length_error)
  );

  // generator and phase shifter
  sbr_lbist_gen #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_gen (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_seed    (cfg.seed),
      .i_load    (gen_load),
      .i_clear   (gen_clear),
      .i_step    (gen_step),
      .i_inject  (gen_inject),
      .i_enable  (gen_enable),
      .o_chain_si(o_chain_si)
  );

  // chain outputs, mask, MISR and space compactor
  sbr_lbist_cmp #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_cmp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chain_so  (i_chain_so),
      .i_mask      (mask),
      .i_misr_clear(misr_clear),
      .i_misr_take (misr_take),
      .o_signature (signature),
      .o_dat_tdo   (o_dat_tdo)
  );

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHAINS >= 1 && NUM_CHAINS <= MAX_CHAINS)
    else $fatal(1, "NUM_CHAINS must be 1 to %0d", MAX_CHAINS);
  end

  // every output but the data segment's busy is low in the cycle after a reset edge
  assert_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=>
    !o_ctl_tdo && !o_dat_tdo && o_dat_busy && !o_test_mode && !o_scan_en && !o_clk_en
      && o_chain_si == '0);

  assert_busy_outside_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_dat_busy |-> o_test_mode && o_scan_en);

  assert_chain_si_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_test_mode |-> o_chain_si == '0);

  assert_clk_en_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clk_en || o_scan_en |-> o_test_mode);
`endif

endmodule
