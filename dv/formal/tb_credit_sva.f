rtl/sbr_pkg.sv
rtl/sbr_credit.sv
dv/formal/fv_credit_sva.sv
dv/formal/fv_credit_bind.sv
dv/unit/link_tx/tb_credit.sv
