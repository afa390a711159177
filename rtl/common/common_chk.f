rtl/common/lnc_vr_chk.sv
rtl/common/lnc_ram_chk.sv
rtl/common/lnc_arb_chk.sv
rtl/common/lnc_cdc_fifo_chk.sv
rtl/common/lnc_ram_bind.sv
rtl/common/lnc_arb_bind.sv
rtl/common/lnc_cdc_fifo_bind.sv
