rtl/sbr_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_repair.sv
rtl/sbr_seq.sv
dv/unit/memctl/tb_memctl.sv
