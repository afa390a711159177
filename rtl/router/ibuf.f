rtl/router/lnc_ibuf_pkg.sv
rtl/router/lnc_ibuf_vc.sv
rtl/router/lnc_ibuf_credit.sv
rtl/router/lnc_ibuf_pool.sv
rtl/router/lnc_ibuf.sv
rtl/router/lnc_bist.sv
