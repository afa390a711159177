+incdir+dv/ni
-f rtl/macros/macros_sim.f
-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/ni/ni.f
-f rtl/ni/ni_chk.f
dv/ni/tb_ni_apb_if.sv
dv/ni/tb_ni_pkg.sv
dv/ni/tb_lnc_axi_ni.sv
