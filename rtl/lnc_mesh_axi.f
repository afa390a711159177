-f rtl/router/router.f
-f rtl/regs/regs.f
-f rtl/ni/ni.f
rtl/common/lnc_axi_flat_to_if.sv
rtl/common/lnc_axi_if_to_flat.sv
rtl/ni/lnc_axi_ni_ports.sv
rtl/top/lnc_mesh_wiring.sv
rtl/top/lnc_tile_core.sv
rtl/top/lnc_tile_axi.sv
rtl/top/lnc_mesh_axi.sv
