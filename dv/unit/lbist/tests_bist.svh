typedef struct {
  logic [31:0] seed;
  int unsigned patterns;
  int unsigned length;
  int unsigned pulses;
  int unsigned interval;
  int unsigned settle;
  int unsigned rate;
} bist_config_t;

// one run; the status is captured in the last cycle before DONE or in the first DONE cycle
task automatic bist_run(bist_config_t setting, bit capture_first_done,
                        output logic [31:0] signature);
  configure(setting.seed, setting.patterns, setting.length, setting.pulses, setting.interval,
            setting.settle, setting.rate);
  u_domain.clear_counters();
  ctl_op(LBM_OP_START_BIST, LBM_FIELD_SIGNATURE, '0);
  note($sformatf("run of T = %0d cycles from cycle %0d", run_done - run_start, run_start));
  ctl_commit(LBM_OP_NOP, LBM_FIELD_SIGNATURE, '0, 1'b1,
             capture_first_done ? run_done - 1 : run_done - 2);
  if (expect_at(capture_cycle).state != (capture_first_done ? LBM_STATE_DONE : LBM_STATE_BIST))
    error("test: status capture off the end of the run");
  wait_until(run_done + 2);
  ctl_commit(LBM_OP_NOP, LBM_FIELD_SIGNATURE, '0);
  signature = ctl_captured[31:0];
  model_check_run(signature);
  if (u_domain.scan_en_changes_clocked != 0 || u_domain.clk_en_outside_test != 0)
    error($sformatf(
          "domain saw %0d scan enable changes with the clock on, %0d clocks outside test mode",
          u_domain.scan_en_changes_clocked,
          u_domain.clk_en_outside_test
          ));
  if (u_domain.shift_count != (setting.patterns + 1) * setting.length ||
      u_domain.capture_count != setting.patterns * setting.pulses)
    error($sformatf(
          "domain saw %0d shifts and %0d pulses", u_domain.shift_count, u_domain.capture_count));
endtask

task automatic test_bist_signature();
  bist_config_t configs[$];
  logic [31:0] signature;
  configs = '{
      '{32'h0000_0001, 1, 32, 2, 1, 1, 1},
      '{32'hdead_beef, 5, 17, 1, 1, 0, 1},
      '{32'h1234_5678, 3, 40, 3, 2, 3, 2},
      '{32'h8000_0001, 4, 9, 4, 4, 7, 4},
      '{32'h0f0f_f0f0, 2, 60, 2, 8, 5, 8},
      '{32'h0000_0002, 6, 1, 4, 8, 2, 1},
      '{32'hffff_ffff, 2, 100, 1, 2, 6, 2},
      '{32'h5a5a_0001, 3, 23, 3, 1, 4, 1}
  };
  start_up(100, 5);
  foreach (configs[i]) begin
    note($sformatf(
         "seed %h P %0d L %0d N %0d I %0d S %0d R %0d",
         configs[i].seed,
         configs[i].patterns,
         configs[i].length,
         configs[i].pulses,
         configs[i].interval,
         configs[i].settle,
         configs[i].rate
         ));
    setup_domain(configs[i].length, 5 + i);
    model_configure_domain();
    bist_run(configs[i], i % 2 == 1, signature);
    exit_and_wake();
  end
endtask

// every shift rate gives one signature
task automatic test_bist_rates();
  logic [31:0] signatures[4];
  int unsigned rates[4] = '{1, 2, 4, 8};
  start_up(30, 7);
  foreach (rates[i]) begin
    bist_run(bist_config_t'{32'h2468_ace1, 3, 30, 2, 2, 2, rates[i]}, i % 2 == 0, signatures[i]);
    exit_and_wake();
    if (signatures[i] !== signatures[0])
      error($sformatf(
            "signature %h at rate %0d, %h at rate 1", signatures[i], rates[i], signatures[0]));
  end
endtask

// windows cycle by cycle; state and pattern count captured at the window's edges
task automatic test_window();
  bist_config_t configs[$];
  logic [31:0] signature;
  configs = '{
      '{32'h0000_00a5, 4, 50, 1, 1, 0, 1},
      '{32'h0000_00a6, 4, 50, 4, 8, 7, 1},
      '{32'h0000_00a7, 4, 50, 2, 2, 3, 1},
      '{32'h0000_00a8, 4, 50, 3, 4, 1, 1},
      '{32'h0000_00a9, 4, 50, 4, 1, 5, 1},
      '{32'h0000_00aa, 4, 50, 4, 2, 0, 1},
      '{32'h0000_00ab, 4, 50, 1, 8, 2, 1},
      '{32'h0000_00ac, 4, 50, 2, 4, 6, 1}
  };
  start_up(50, 9);
  foreach (configs[i]) begin
    configure(configs[i].seed, configs[i].patterns, configs[i].length, configs[i].pulses,
              configs[i].interval, configs[i].settle, configs[i].rate);
    u_domain.clear_counters();
    ctl_op(LBM_OP_START_BIST, LBM_FIELD_PATTERN_COUNT, '0);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_PATTERN_COUNT, '0, 1'b1, run_windows[0] - 2);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_PATTERN_COUNT, '0, 1'b1, run_windows[1] - 1);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_PATTERN_COUNT, '0, 1'b1, window_end(run_windows[2]) - 1);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_PATTERN_COUNT, '0, 1'b1, window_end(run_windows[3]));
    wait_until(run_done + 2);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_SIGNATURE, '0);
    ctl_commit(LBM_OP_NOP, LBM_FIELD_SIGNATURE, '0);
    model_check_run(ctl_captured[31:0]);
    if (u_domain.scan_en_changes_clocked != 0)
      error("domain saw the scan enable change with the clock on");
    exit_and_wake();
  end
endtask

// an unknown source above chain 31 is masked through MASK_HI; chains above 31 fold onto
// the misr bits of chain i mod 32
task automatic test_mask();
  logic [31:0] signature;
  int unsigned chain = (NUM_CHAINS > 35) ? 35 : NUM_CHAINS - 1;
  int unsigned partner = chain % 32;
  start_up(20, 11);
  isolate_cell(chain, 0);
  u_domain.configure(domain_cfg);
  model_configure_domain();

  if (chain >= 32) write_field(LBM_FIELD_MASK_HI, 32'd1 << (chain - 32));
  else write_field(LBM_FIELD_MASK_LO, 32'd1 << chain);
  bist_run(bist_config_t'{32'h7777_0001, 3, 20, 2, 1, 1, 1}, 1'b1, signature);
  exit_and_wake();

  // the partner chain of the same misr bit masked as well, then alone
  write_field(LBM_FIELD_MASK_LO, 32'd1 << partner);
  bist_run(bist_config_t'{32'h7777_0002, 2, 20, 2, 1, 1, 2}, 1'b0, signature);
  exit_and_wake();

  // compressed scan with the masked chain: the data segment's bit never carries it
  write_field(LBM_FIELD_MASK_LO, (chain < 32) ? 32'd1 << chain : 32'd0);
  configure(32'h1, 1, 20, 2, 1, 1, 1, 5);
  ctl_op(LBM_OP_START_SCAN, LBM_FIELD_STATUS, '0);
  for (int unsigned p = 0; p < 4; p++) begin
    scan_pattern(5 + 20 + DEPTH);
    model_check_commit();
  end
  ctl_op(LBM_OP_EXIT, LBM_FIELD_STATUS, '0);

  // no mask: chains above 31 unmasked and folded, the unknown source removed
  domain_cfg.clear_faults();
  u_domain.configure(domain_cfg);
  model_configure_domain();
  write_field(LBM_FIELD_MASK_HI, '0, (NUM_CHAINS > 32) ? LBM_RESULT_OK : LBM_RESULT_RANGE);
  bist_run(bist_config_t'{32'h7777_0003, 3, 20, 3, 2, 0, 1}, 1'b1, signature);
  exit_and_wake();
endtask
