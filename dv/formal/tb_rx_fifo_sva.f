rtl/sbr_pkg.sv
rtl/sbr_rx_fifo.sv
dv/formal/fv_rx_fifo_sva.sv
dv/formal/fv_rx_fifo_bind.sv
dv/unit/link_tx/tb_rx_fifo.sv
