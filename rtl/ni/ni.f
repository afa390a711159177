rtl/common/lnc_axi_if.sv
rtl/ni/lnc_ni_pkg.sv
rtl/ni/lnc_axi_ni_fifo.sv
rtl/ni/lnc_axi_ni_skid.sv
rtl/ni/lnc_axi_ni_rob.sv
rtl/ni/lnc_axi_ni_wbuf.sv
rtl/ni/lnc_axi_ni_count_cdc.sv
rtl/ni/lnc_axi_ni_tags.sv
rtl/ni/lnc_axi_ni_rd_pack.sv
rtl/ni/lnc_axi_ni_wr_pack.sv
rtl/ni/lnc_axi_ni_resp_unpack.sv
rtl/ni/lnc_axi_ni_release.sv
rtl/ni/lnc_axi_ni_initiator.sv
rtl/ni/lnc_axi_ni_req_unpack.sv
rtl/ni/lnc_axi_ni_exclusive.sv
rtl/ni/lnc_axi_ni_resp_pack.sv
rtl/ni/lnc_axi_ni_target.sv
rtl/ni/lnc_axi_ni_tracker.sv
rtl/ni/lnc_axi_ni_fence.sv
rtl/ni/lnc_axi_ni_slots.sv
rtl/ni/lnc_axi_ni_inject.sv
rtl/ni/lnc_axi_ni_eject.sv
rtl/ni/lnc_axi_ni_stamp.sv
rtl/ni/lnc_axi_ni_mesh.sv
rtl/ni/lnc_axi_ni.sv
