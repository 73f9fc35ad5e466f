# read after sbr_lbist.sdc in the synthesis run only

# The reset is one unbuffered net to every flop until placement buffers it,
# as in the hub. Its paths are left out here and timed by the layout run,
# which reads sbr_lbist.sdc alone.
set_false_path -from [get_ports i_rst_n]
