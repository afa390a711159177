rtl/common/lnc_crc16.sv
dv/common/tb_lnc_crc16.sv
