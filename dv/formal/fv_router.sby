# command router: one output per flit, a packet keeps its output, hop count rule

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
read_slang -DSYNTHESIS sbr_pkg.sv sbr_router.sv fv_router.sv --top fv_router
prep -top fv_router

[files]
rtl/sbr_pkg.sv
rtl/sbr_router.sv
dv/formal/fv_router.sv
