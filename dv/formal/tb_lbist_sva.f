+incdir+dv/unit/lbist
-f rtl/sbr_lbist.f
dv/formal/fv_lbist_sva.sv
dv/formal/fv_lbist_bind.sv
dv/bfm/sbr_domain_pkg.sv
dv/bfm/sbr_domain.sv
dv/model/sbr_lbist_model.sv
dv/unit/lbist/tb_lbist_pkg.sv
dv/unit/lbist/tb_lbist.sv
dv/unit/lbist/tb_lbist_tops.sv
