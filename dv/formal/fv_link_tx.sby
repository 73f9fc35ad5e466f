# link transmitter with its crc, line encoder cut off: a good end sends the crc of the flits sent, a bad end a stomped trailer

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 130
cover: skip 75

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS sbr_pkg.sv sbr_crc16.sv fv_man_tx_cut.sv sbr_link_tx.sv fv_link_tx.sv --top fv_link_tx
cover: read_slang -DSYNTHESIS -DFV_COVER sbr_pkg.sv sbr_crc16.sv fv_man_tx_cut.sv sbr_link_tx.sv fv_link_tx.sv --top fv_link_tx
prep -top fv_link_tx

[files]
rtl/sbr_pkg.sv
rtl/sbr_crc16.sv
rtl/sbr_link_tx.sv
dv/formal/fv_man_tx_cut.sv
dv/formal/fv_link_tx.sv
