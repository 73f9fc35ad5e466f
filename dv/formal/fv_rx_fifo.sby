# receive buffer at its default depth of 4: order, occupancy, retag and pending end, freed slots

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS sbr_pkg.sv sbr_rx_fifo.sv fv_rx_fifo.sv --top fv_rx_fifo
prep -top fv_rx_fifo

[files]
rtl/sbr_pkg.sv
rtl/sbr_rx_fifo.sv
dv/formal/fv_rx_fifo.sv
