# hub clock, 480 MHz; ASAP7 library time unit is the picosecond
create_clock -name clk -period 2083 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

set segment_inputs [get_ports {i_ctl_sel i_dat_sel i_seg_capture i_seg_shift i_seg_update i_seg_tdi}]
set segment_outputs [get_ports {o_ctl_tdo o_dat_tdo o_dat_busy}]
set domain_enables [get_ports {o_test_mode o_scan_en o_clk_en}]

# The segment ports take the hub's share of the period as their delay, by
# the split in the interface specification (Companion ports).
set_input_delay -clock clk -max 900 $segment_inputs
set_input_delay -clock clk -min 50 $segment_inputs
set_output_delay -clock clk -max 1333 $segment_outputs
set_output_delay -clock clk -min -50 $segment_outputs

# Test mode, scan enable and the clock gate enable fan out to the whole
# domain, so most of the period is left to its buffer trees.
set_output_delay -clock clk -max 1200 $domain_enables
set_output_delay -clock clk -min 50 $domain_enables

# scan chains, from and to the domain's scan cells
set_output_delay -clock clk -max 600 [get_ports {o_chain_si[*]}]
set_output_delay -clock clk -min 50 [get_ports {o_chain_si[*]}]
set_input_delay -clock clk -max 600 [get_ports {i_chain_so[*]}]
set_input_delay -clock clk -min 50 [get_ports {i_chain_so[*]}]

set_input_delay -clock clk -max 600 [get_ports {i_rst_n i_pwr_good i_wake_req}]
set_input_delay -clock clk -min 50 [get_ports {i_rst_n i_pwr_good i_wake_req}]

# the power handshake is asynchronous to i_clk and enters two-flop synchronizers
set_false_path -from [get_ports {i_pwr_good i_wake_req}]
