dv/bfm/sbr_tester.sv
dv/bfm/tb_sbr_tester.sv
