rtl/sbr_pkg.sv
rtl/sbr_credit.sv
dv/unit/link_tx/tb_credit.sv
