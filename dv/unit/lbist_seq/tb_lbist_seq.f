rtl/sbr_pkg.sv
rtl/sbr_lbist_pkg.sv
rtl/sbr_lbist_seq.sv
dv/unit/lbist_seq/tb_lbist_seq.sv
