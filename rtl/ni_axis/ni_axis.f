rtl/ni/lnc_ni_pkg.sv
rtl/ni/lnc_axi_ni_fifo.sv
rtl/ni/lnc_axi_ni_inject.sv
rtl/ni/lnc_axi_ni_eject.sv
rtl/ni_axis/lnc_axis_ni_pkg.sv
rtl/ni_axis/lnc_axis_ni_send_sync.sv
rtl/ni_axis/lnc_axis_ni_send_unit.sv
rtl/ni_axis/lnc_axis_ni_send.sv
rtl/ni_axis/lnc_axis_ni_deliver.sv
rtl/ni_axis/lnc_axis_ni_recv_report.sv
rtl/ni_axis/lnc_axis_ni_recv.sv
rtl/ni_axis/lnc_axis_ni_pack.sv
rtl/ni_axis/lnc_axis_ni_mesh.sv
rtl/ni_axis/lnc_axis_ni_tile.sv
rtl/ni_axis/lnc_axis_ni.sv
