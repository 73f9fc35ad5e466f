rtl/sbr_pkg.sv
rtl/sbr_regs.sv
dv/formal/fv_regs_sva.sv
dv/formal/fv_regs_bind.sv
dv/unit/memctl/tb_regs.sv
