+incdir+dv/tb
-f rtl/sbr_top.f
dv/model/sbr_model.sv
dv/bfm/sbr_wire.sv
dv/bfm/sbr_tester.sv
dv/tb/tb_chain_monitor.sv
dv/tb/tb_chain.sv
