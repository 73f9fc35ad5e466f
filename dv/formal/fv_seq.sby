# sequencer with the real allocator and chain engine and a free march engine:
# memory ready only with final states and idle engines, the wake handshake order,
# quiet within the stop bound after a power-off request, no record after a stop or expiry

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
read_slang sbr_pkg.sv sbr_repair.sv sbr_seq.sv fv_seq.sv --top fv_seq
prep -top fv_seq

[files]
rtl/sbr_pkg.sv
rtl/sbr_repair.sv
rtl/sbr_seq.sv
dv/formal/fv_seq.sv
