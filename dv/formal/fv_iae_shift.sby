# commit engine: segment steps in order, exactly length shifts before the update,
# no update after a stop, quiet within the stop bound, bank data in and out, for
# every length from 1 to 4,096

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 48

[engines]
smtbmc yices

[script]
read_slang sbr_pkg.sv sbr_iae_shift.sv fv_iae_shift.sv --top fv_iae_shift
prep -top fv_iae_shift

[files]
rtl/sbr_pkg.sv
rtl/sbr_iae_shift.sv
dv/formal/fv_iae_shift.sv
