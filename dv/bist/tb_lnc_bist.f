+incdir+dv/ibuf
-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/router/ibuf.f
rtl/router/lnc_ibuf_chk.sv
rtl/router/lnc_ibuf_bind.sv
rtl/router/lnc_bist_chk.sv
rtl/router/lnc_bist_bind.sv
dv/ibuf/tb_lnc_ibuf_if.sv
dv/ibuf/tb_lnc_ibuf_pkg.sv
dv/bist/tb_lnc_bist.sv
