-f dv/top/tb_top.f
dv/top/tb_top_trace_pkg.sv
dv/top/tb_top_router_trace.sv
dv/top/tb_top_tile_trace.sv
dv/top/tb_top_trace_bind.sv
