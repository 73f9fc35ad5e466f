+define+SBR_LBIST1_TOP=sbr_lbist_gl
-f dv/tb/tb_chain.f
dv/gate/sbr_lbist_gl.sv
