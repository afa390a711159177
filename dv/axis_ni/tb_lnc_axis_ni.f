-f rtl/macros/macros_sim.f
-f rtl/lnc_mesh_axis.f
-f rtl/common/common_chk.f
-f rtl/ni_axis/ni_axis_chk.f
dv/axis_ni/tb_lnc_axis_ni.sv
