-f rtl/router/router.f
-f rtl/regs/regs.f
-f rtl/ni_axis/ni_axis.f
rtl/top/lnc_mesh_wiring.sv
rtl/top/lnc_tile_core.sv
rtl/top/lnc_tile_axis.sv
rtl/top/lnc_mesh_axis.sv
