rtl/sbr_pkg.sv
rtl/sbr_ram_sp.sv
rtl/sbr_stage.sv
rtl/sbr_iae_shift.sv
dv/unit/shift/tb_shift.sv
