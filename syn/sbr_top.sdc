# hub clock, 480 MHz; ASAP7 library time unit is the picosecond
create_clock -name clk -period 2083 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# The segment pins take the companion's share of the period as their delay,
# by the split in the interface specification (Companion ports).
set segment_outputs [get_ports -quiet {o_seg_sel[*] o_seg_capture o_seg_shift o_seg_update o_seg_tdi}]
set segment_inputs [get_ports -quiet {i_seg_tdo[*] i_seg_busy[*]}]

# synchronous ports: APB, test bus, repair chain
set data_inputs [delete_from_list [all_inputs] [concat [get_ports {i_clk i_rst_n}] $segment_inputs]]
set data_outputs [delete_from_list [all_outputs] $segment_outputs]
set_input_delay -clock clk -max 600 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_input_delay -clock clk -max 600 [get_ports i_rst_n]
set_input_delay -clock clk -min 50 [get_ports i_rst_n]
set_output_delay -clock clk -max 600 $data_outputs
set_output_delay -clock clk -min 50 $data_outputs

# segments; a unit synthesized on its own has none
if {[llength $segment_outputs] > 0} {
  set_output_delay -clock clk -max 1133 $segment_outputs
  set_output_delay -clock clk -min -50 $segment_outputs
}
if {[llength $segment_inputs] > 0} {
  set_input_delay -clock clk -max 700 $segment_inputs
  set_input_delay -clock clk -min 50 $segment_inputs
}

# the receive wires and the power handshake are asynchronous to i_clk and enter two-flop synchronizers
# a link port synthesized on its own names its receive wire i_rx, so missing ports are skipped
set async_inputs [get_ports -quiet {i_up_rx i_dn_rx i_rx i_pwr_good i_wake_req}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
