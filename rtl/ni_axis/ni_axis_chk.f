rtl/ni/lnc_axi_ni_fifo_chk.sv
rtl/ni_axis/lnc_axis_ni_chk.sv
rtl/ni_axis/lnc_axis_ni_send_chk.sv
rtl/ni_axis/lnc_axis_ni_send_sync_chk.sv
rtl/ni_axis/lnc_axis_ni_send_unit_chk.sv
rtl/ni_axis/lnc_axis_ni_recv_chk.sv
rtl/ni_axis/lnc_axis_ni_deliver_chk.sv
rtl/ni_axis/lnc_axis_ni_pack_chk.sv
rtl/ni_axis/lnc_axis_ni_mesh_chk.sv
rtl/ni_axis/lnc_axis_ni_tile_chk.sv
rtl/ni_axis/lnc_axis_ni_bind.sv
rtl/ni_axis/lnc_axis_ni_send_bind.sv
rtl/ni_axis/lnc_axis_ni_recv_bind.sv
rtl/ni_axis/lnc_axis_ni_deliver_bind.sv
rtl/ni_axis/lnc_axis_ni_pack_bind.sv
rtl/ni_axis/lnc_axis_ni_mesh_bind.sv
rtl/ni_axis/lnc_axis_ni_tile_bind.sv
