# hub clock, 480 MHz; ASAP7 library time unit is the picosecond
create_clock -name clk -period 2083 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# synchronous ports: APB, test bus, repair chain, segments
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -clock clk -max 600 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_input_delay -clock clk -max 600 [get_ports i_rst_n]
set_input_delay -clock clk -min 50 [get_ports i_rst_n]
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# the receive wires and the power handshake are asynchronous to i_clk and enter two-flop synchronizers
# a link port synthesized on its own names its receive wire i_rx, so missing ports are skipped
set async_inputs [get_ports -quiet {i_up_rx i_dn_rx i_rx i_pwr_good i_wake_req}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
