+incdir+dv/tb
-f rtl/sbr_top.f
-f rtl/sbr_lbist.f
dv/model/sbr_model.sv
dv/model/sbr_mem_model.sv
dv/bfm/sbr_domain_pkg.sv
dv/model/sbr_lbist_model.sv
dv/bfm/sbr_wire.sv
dv/bfm/sbr_tester.sv
dv/bfm/sbr_sram.sv
dv/bfm/sbr_power.sv
dv/bfm/sbr_segment_bank.sv
dv/bfm/sbr_domain.sv
dv/tb/tb_chain_monitor.sv
dv/tb/tb_chain.sv
