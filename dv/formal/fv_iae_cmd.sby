# command engine with the staging store, the commit engine and the register
# file: a packet that ends bad starts nothing, writes no register, copies no
# landing slot, changes no bank flag and leaves the sequence state as it was

# The behavioural ram needs SYNTHESIS undefined, which brings in the store's own
# concurrent assertions, so the store is read first without them and the rest after it.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS --ignore-assertions sbr_pkg.sv sbr_ram_sp.sv sbr_stage.sv --top sbr_stage
read_slang sbr_pkg.sv sbr_iae_cmd.sv sbr_iae_shift.sv sbr_regs.sv fv_iae_cmd.sv --top fv_iae_cmd
prep -top fv_iae_cmd

[files]
rtl/sbr_pkg.sv
rtl/sbr_ram_sp.sv
rtl/sbr_stage.sv
rtl/sbr_iae_cmd.sv
rtl/sbr_iae_shift.sv
rtl/sbr_regs.sv
dv/formal/fv_iae_cmd.sv
