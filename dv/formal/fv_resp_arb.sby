# response merge: one source per output flit, no interleaving, each source waits at most one packet

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS sbr_pkg.sv sbr_resp_arb.sv fv_resp_arb.sv --top fv_resp_arb
prep -top fv_resp_arb

[files]
rtl/sbr_pkg.sv
rtl/sbr_resp_arb.sv
dv/formal/fv_resp_arb.sv
