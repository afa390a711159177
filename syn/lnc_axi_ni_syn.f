-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/ni/ni.f
syn/lnc_axi_ni_syn.sv
