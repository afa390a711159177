-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/ni/ni.f
rtl/common/lnc_axi_flat_to_if.sv
rtl/common/lnc_axi_if_to_flat.sv
rtl/ni/lnc_axi_ni_ports.sv
syn/lnc_axi_ni_syn.sv
