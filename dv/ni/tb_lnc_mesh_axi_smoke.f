-f rtl/macros/macros_sim.f
-f rtl/lnc_mesh_axi.f
-f rtl/common/common_chk.f
-f rtl/ni/ni_chk.f
dv/ni/tb_ni_apb_if.sv
dv/ni/tb_ni_pkg.sv
dv/ni/tb_lnc_mesh_axi_smoke.sv
