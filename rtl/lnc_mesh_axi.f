-f rtl/router/router.f
-f rtl/regs/regs.f
-f rtl/ni/ni.f
rtl/top/lnc_tile_core.sv
rtl/top/lnc_tile_axi.sv
rtl/top/lnc_mesh_axi.sv
