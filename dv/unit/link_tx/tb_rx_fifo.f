rtl/sbr_pkg.sv
rtl/sbr_rx_fifo.sv
dv/unit/link_tx/tb_rx_fifo.sv
