# M56 sets the reset value of fetched_r in the response builder to 1. Every
# use of fetched_r is qualified by count_r != 0, and count_r is 0 during reset
# and in the first cycle after it, where fetched_r is loaded with a request
# that cannot be made. The two designs therefore agree on every output from
# reset on.
#
# Both sides start from the state after one reset cycle, written back as
# initial values by a short simulation. fetched_r and count_r are left
# unmatched, so the partition that holds them is proved sequentially by PDR.
# gold/ is the design and rtl/ the mutant copy, as laid out by run.py.

[gold]
read_slang -DSYNTHESIS gold/sbr_pkg.sv gold/sbr_iae_resp.sv --top sbr_iae_resp
prep -top sbr_iae_resp
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w sbr_iae_resp

[gate]
read_slang -DSYNTHESIS rtl/sbr_pkg.sv rtl/sbr_iae_resp.sv --top sbr_iae_resp
prep -top sbr_iae_resp
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w sbr_iae_resp

[match *]
gold-nomatch fetched_r
gold-nomatch count_r
gold-nomatch body_ready
gate-nomatch fetched_r
gate-nomatch count_r
gate-nomatch body_ready

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
