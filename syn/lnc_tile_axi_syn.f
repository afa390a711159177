-f rtl/lnc_mesh_axi.f
syn/lnc_tile_axi_syn.sv
