rtl/common/lnc_secded_pkg.sv
rtl/common/lnc_sync.sv
rtl/common/lnc_reset_sync.sv
rtl/common/lnc_cdc_reset_ctrl.sv
rtl/common/lnc_cdc_fifo.sv
rtl/common/lnc_crc16.sv
rtl/common/lnc_secded_enc.sv
rtl/common/lnc_secded_dec.sv
rtl/common/lnc_rr_arb.sv
rtl/common/lnc_prio_rr_arb.sv
rtl/common/lnc_ram_1r1w.sv
