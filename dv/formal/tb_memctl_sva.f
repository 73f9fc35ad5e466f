rtl/sbr_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_repair.sv
rtl/sbr_seq.sv
dv/formal/fv_repair_sva.sv
dv/formal/fv_repair_bind.sv
dv/formal/fv_seq_sva.sv
dv/formal/fv_seq_bind.sv
dv/unit/memctl/tb_memctl.sv
