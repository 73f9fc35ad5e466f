dv/gate/fakeram7_256x32.sv
dv/gate/tb_reset_x.sv
