+define+SBR_HUB1_TOP=sbr_top_gl
+define+SBR_HUB1_ID=0
-f dv/tb/tb_chain.f
dv/gate/fakeram7_256x32.sv
dv/gate/sbr_top_gl.sv
