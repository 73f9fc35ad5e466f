rtl/sbr_pkg.sv
rtl/sbr_bist.sv
dv/unit/bist/tb_bist_pkg.sv
dv/unit/bist/tb_bist_env.sv
dv/unit/bist/tb_bist.sv
