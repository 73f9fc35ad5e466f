# link receiver with its crc, line decoder cut off: an end is good only with the crc of the flits pushed

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 130
cover: skip 80

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS sbr_pkg.sv sbr_sync.sv sbr_crc16.sv fv_man_rx_cut.sv sbr_link_rx.sv fv_link_rx.sv --top fv_link_rx
cover: read_slang -DSYNTHESIS -DFV_COVER sbr_pkg.sv sbr_sync.sv sbr_crc16.sv fv_man_rx_cut.sv sbr_link_rx.sv fv_link_rx.sv --top fv_link_rx
prep -top fv_link_rx

[files]
rtl/sbr_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_crc16.sv
rtl/sbr_link_rx.sv
dv/formal/fv_man_rx_cut.sv
dv/formal/fv_link_rx.sv
