rtl/sbr_pkg.sv
rtl/sbr_regs.sv
dv/unit/memctl/tb_regs.sv
