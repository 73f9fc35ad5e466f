# repair chain engine: the load bits of each mode, the same bits shifted twice,
# update only after a clean check, never after a stop or watchdog expiry

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS sbr_pkg.sv sbr_repair.sv fv_repair.sv --top fv_repair
prep -top fv_repair

[files]
rtl/sbr_pkg.sv
rtl/sbr_repair.sv
dv/formal/fv_repair.sv
