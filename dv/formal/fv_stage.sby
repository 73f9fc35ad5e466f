# staging store: one owner per ram, the commit engine always granted, no wait for
# the others when the protocol keeps them apart, and a word written and read
# back in the next cycle shows its data in the cycle after the read

# The behavioural ram needs SYNTHESIS undefined, which brings in the unit's own
# concurrent assertions, so the unit is read first without them and the harness after it.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS --ignore-assertions sbr_pkg.sv sbr_ram_sp.sv sbr_stage.sv --top sbr_stage
read_slang sbr_pkg.sv fv_stage.sv --top fv_stage
prep -top fv_stage

[files]
rtl/sbr_pkg.sv
rtl/sbr_ram_sp.sv
rtl/sbr_stage.sv
dv/formal/fv_stage.sv
