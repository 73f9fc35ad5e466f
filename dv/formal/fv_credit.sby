# credit counter and resync of one link direction, with an abstract buffer and
# wires of six items that delay, reorder nothing and may lose any item.
# Full proof by k-induction, helped by the h_* invariants of the harness.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS sbr_pkg.sv sbr_credit.sv fv_credit.sv --top fv_credit
prep -top fv_credit

[files]
rtl/sbr_pkg.sv
rtl/sbr_credit.sv
dv/formal/fv_credit.sv
