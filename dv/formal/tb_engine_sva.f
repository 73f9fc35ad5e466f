rtl/sbr_pkg.sv
rtl/sbr_iae_cmd.sv
rtl/sbr_iae_resp.sv
rtl/sbr_ram_sp.sv
rtl/sbr_stage.sv
rtl/sbr_iae_shift.sv
rtl/sbr_regs.sv
rtl/sbr_apb.sv
dv/formal/fv_iae_cmd_sva.sv
dv/formal/fv_iae_cmd_bind.sv
dv/formal/fv_regs_sva.sv
dv/formal/fv_regs_bind.sv
dv/unit/engine/tb_engine.sv
