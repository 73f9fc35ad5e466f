rtl/sbr_pkg.sv
rtl/sbr_router.sv
rtl/sbr_resp_arb.sv
dv/unit/router/tb_stream_source.sv
dv/unit/router/tb_stream_sink.sv
dv/unit/router/tb_router.sv
