rtl/sbr_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_crc16.sv
rtl/sbr_man_rx.sv
rtl/sbr_man_tx.sv
rtl/sbr_link_rx.sv
rtl/sbr_link_tx.sv
rtl/sbr_rx_fifo.sv
rtl/sbr_credit.sv
rtl/sbr_link_port.sv
rtl/sbr_router.sv
rtl/sbr_resp_arb.sv
rtl/sbr_iae_cmd.sv
rtl/sbr_iae_resp.sv
rtl/sbr_ram_sp.sv
rtl/sbr_stage.sv
rtl/sbr_iae_shift.sv
rtl/sbr_bist.sv
rtl/sbr_repair.sv
rtl/sbr_seq.sv
rtl/sbr_regs.sv
rtl/sbr_apb.sv
rtl/sbr_top.sv
