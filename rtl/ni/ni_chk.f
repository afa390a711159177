rtl/ni/lnc_axi_ni_chk.sv
rtl/ni/lnc_axi_ni_tags_chk.sv
rtl/ni/lnc_axi_ni_fifo_chk.sv
rtl/ni/lnc_axi_ni_skid_chk.sv
rtl/ni/lnc_axi_ni_rob_chk.sv
rtl/ni/lnc_axi_ni_exclusive_chk.sv
rtl/ni/lnc_axi_ni_mesh_chk.sv
rtl/ni/lnc_axi_ni_tracker_chk.sv
rtl/ni/lnc_axi_ni_sync_chk.sv
rtl/ni/lnc_axi_ni_bind.sv
