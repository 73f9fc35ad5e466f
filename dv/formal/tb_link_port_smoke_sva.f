rtl/sbr_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_crc16.sv
rtl/sbr_man_rx.sv
rtl/sbr_link_rx.sv
rtl/sbr_rx_fifo.sv
rtl/sbr_credit.sv
rtl/sbr_man_tx.sv
rtl/sbr_link_tx.sv
rtl/sbr_link_port.sv
dv/formal/fv_link_rx_sva.sv
dv/formal/fv_link_tx_sva.sv
dv/formal/fv_link_rx_bind.sv
dv/formal/fv_link_tx_bind.sv
dv/unit/link_port_smoke/tb_flit_source.sv
dv/unit/link_port_smoke/tb_flit_sink.sv
dv/unit/link_port_smoke/tb_link_port_smoke.sv
