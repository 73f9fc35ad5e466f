# read after sbr_top.sdc in the synthesis run only

# The reset is one unbuffered net to every flop until placement buffers it, so
# its timing before then is meaningless and would hide the data paths. Its
# paths are left out here and timed by the layout run, which reads
# sbr_top.sdc alone with the reset input delay in place.
set_false_path -from [get_ports i_rst_n]
