-f rtl/lnc_mesh_axis.f
syn/lnc_tile_axis_syn.sv
