// Serving processes of the logic BIST wrap-up and the compressed scan steps. They are declared
// after every test process, because the simulators seed the processes of a module in the order
// of declaration, and each takes over its caller's random state for the step.

initial forever begin
  while (!wrap_req) @(wrap_req);
  process::self().set_randstate(wrap_state);
  serve_lbist_wrap_up(wrap_what);
  wrap_state = process::self().get_randstate();
  wrap_req = 1'b0;
end

initial forever begin
  while (!scan_configure_req) @(scan_configure_req);
  process::self().set_randstate(scan_configure_state);
  serve_scan_configure(scan_configure_hub, scan_configure_warmup, scan_configure_length,
                       scan_configure_pulses, scan_configure_interval, scan_configure_settle,
                       scan_configure_mask_lo, scan_configure_mask_hi);
  scan_configure_state = process::self().get_randstate();
  scan_configure_req = 1'b0;
end

initial forever begin
  while (!scan_load_req) @(scan_load_req);
  process::self().set_randstate(scan_load_state);
  serve_scan_load(scan_load_hub, scan_load_bank, scan_load_bits, scan_load_length, scan_load_what);
  scan_load_state = process::self().get_randstate();
  scan_load_req = 1'b0;
end

initial forever begin
  while (!scan_commit_req) @(scan_commit_req);
  process::self().set_randstate(scan_commit_state);
  serve_scan_commit(scan_commit_hub, scan_commit_bank, scan_commit_length, scan_commit_what,
                    scan_commit_capture);
  scan_commit_state = process::self().get_randstate();
  scan_commit_req = 1'b0;
end

initial forever begin
  while (!scan_read_back_req) @(scan_read_back_req);
  process::self().set_randstate(scan_read_back_state);
  serve_scan_read_back(scan_read_back_hub, scan_read_back_bank, scan_read_back_what,
                       scan_read_back_known);
  scan_read_back_state = process::self().get_randstate();
  scan_read_back_req = 1'b0;
end

initial forever begin
  while (!scan_pattern_req) @(scan_pattern_req);
  process::self().set_randstate(scan_pattern_state);
  serve_scan_pattern(scan_pattern_hub, scan_pattern_bank, scan_pattern_length, scan_pattern_what,
                     scan_pattern_known);
  scan_pattern_state = process::self().get_randstate();
  scan_pattern_req = 1'b0;
end

initial forever begin
  while (!scan_together_req) @(scan_together_req);
  process::self().set_randstate(scan_together_state);
  serve_scan_patterns_together(scan_together_hubs, scan_together_count, scan_together_what,
                               scan_together_no_capture);
  scan_together_state = process::self().get_randstate();
  scan_together_req = 1'b0;
end

initial forever begin
  while (!scan_power_req) @(scan_power_req);
  process::self().set_randstate(scan_power_state);
  serve_scan_power_case(scan_power_hub, scan_power_by_wake, scan_power_zero_bits);
  scan_power_state = process::self().get_randstate();
  scan_power_req = 1'b0;
end

initial forever begin
  while (!lb3_probe_req) @(lb3_probe_req);
  process::self().set_randstate(lb3_probe_state);
  serve_lb3_probe(lb3_probe_hub, lb3_probe_release_after, lb3_probe_accepted,
                  lb3_probe_select_after_start);
  lb3_probe_state = process::self().get_randstate();
  lb3_probe_req = 1'b0;
end

initial forever begin
  while (!lb3_pair_req) @(lb3_pair_req);
  process::self().set_randstate(lb3_pair_state);
  serve_lb3_trial(lb3_pair_hub, lb3_pair_trial, lb3_pair_offset, lb3_pair_accepted);
  lb3_pair_state = process::self().get_randstate();
  lb3_pair_req = 1'b0;
end
