# logic bist companion: outputs toward the domain low from the second edge after the first
# stage samples a power fall, ABORTED from then on and no generator step in the abort cycle

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFV_POWER sbr_pkg.sv sbr_lbist_pkg.sv sbr_sync.sv sbr_lbist_ctrl.sv sbr_lbist_seq.sv sbr_lbist_gen.sv sbr_lbist_cmp.sv sbr_lbist.sv fv_lbist.sv --top fv_lbist
prep -top fv_lbist

[files]
rtl/sbr_pkg.sv
rtl/sbr_lbist_pkg.sv
rtl/sbr_sync.sv
build/formal/rtl/sbr_lbist_ctrl.sv
rtl/sbr_lbist_seq.sv
rtl/sbr_lbist_gen.sv
rtl/sbr_lbist_cmp.sv
rtl/sbr_lbist.sv
dv/formal/fv_lbist.sv
