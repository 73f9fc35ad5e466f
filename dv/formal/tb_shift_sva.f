rtl/sbr_pkg.sv
rtl/sbr_ram_sp.sv
rtl/sbr_stage.sv
rtl/sbr_iae_shift.sv
dv/formal/fv_stage_sva.sv
dv/formal/fv_stage_bind.sv
dv/formal/fv_iae_shift_sva.sv
dv/formal/fv_iae_shift_bind.sv
dv/unit/shift/tb_shift.sv
