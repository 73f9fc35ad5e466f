rtl/sbr_pkg.sv
rtl/sbr_lbist_pkg.sv
rtl/sbr_sync.sv
rtl/sbr_lbist_ctrl.sv
rtl/sbr_lbist_seq.sv
rtl/sbr_lbist_gen.sv
rtl/sbr_lbist_cmp.sv
rtl/sbr_lbist.sv
