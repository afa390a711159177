+define+LNC_SYNC_JITTER
rtl/common/lnc_sync.sv
rtl/common/lnc_cdc_reset_ctrl.sv
rtl/common/lnc_cdc_fifo.sv
rtl/common/lnc_cdc_fifo_chk.sv
rtl/common/lnc_cdc_fifo_bind.sv
rtl/common/lnc_vr_chk.sv
dv/common/tb_lnc_cdc_fifo.sv
