rtl/common/lnc_secded_pkg.sv
rtl/common/lnc_secded_enc.sv
rtl/common/lnc_secded_dec.sv
dv/common/tb_lnc_secded.sv
