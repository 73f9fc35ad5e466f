dv/bfm/sbr_domain_pkg.sv
dv/model/sbr_lbist_model.sv
dv/bfm/sbr_domain.sv
dv/unit/lbist_model/tb_lbist_model.sv
