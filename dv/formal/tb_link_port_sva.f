+incdir+dv/unit/link_port
rtl/sbr_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_crc16.sv
rtl/sbr_man_rx.sv
rtl/sbr_man_tx.sv
rtl/sbr_link_rx.sv
rtl/sbr_rx_fifo.sv
rtl/sbr_credit.sv
rtl/sbr_link_tx.sv
rtl/sbr_link_port.sv
dv/formal/fv_link_rx_sva.sv
dv/formal/fv_link_tx_sva.sv
dv/formal/fv_link_rx_bind.sv
dv/formal/fv_link_tx_bind.sv
dv/bfm/sbr_wire.sv
dv/unit/link_port/sbr_line_mon.sv
dv/unit/link_port/tb_sbr_link_port.sv
