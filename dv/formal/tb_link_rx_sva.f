--timescale 1ns/1ps
rtl/sbr_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_crc16.sv
rtl/sbr_man_rx.sv
rtl/sbr_link_rx.sv
dv/formal/fv_link_rx_sva.sv
dv/formal/fv_link_rx_bind.sv
dv/unit/link_rx/tb_sbr_link_rx.sv
