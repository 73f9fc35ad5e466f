# logic bist companion: each capture window with its programmed pulses at its interval and
# scan enable back in its last cycle, and the data segment busy up to the end of its window

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFV_WINDOW -DFV_HELPERS sbr_pkg.sv sbr_lbist_pkg.sv sbr_sync.sv sbr_lbist_ctrl.sv sbr_lbist_seq.sv sbr_lbist_gen.sv sbr_lbist_cmp.sv sbr_lbist.sv fv_lbist.sv --top fv_lbist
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
