dv/gate/tb_lbist_reset_x.sv
