rtl/sbr_pkg.sv
rtl/sbr_router.sv
rtl/sbr_resp_arb.sv
dv/formal/fv_router_sva.sv
dv/formal/fv_resp_arb_sva.sv
dv/formal/fv_router_bind.sv
dv/unit/router/tb_stream_source.sv
dv/unit/router/tb_stream_sink.sv
dv/unit/router/tb_router.sv
