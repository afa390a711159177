+define+LNC_SYNC_JITTER
-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/regs/regs.f
rtl/common/lnc_vr_chk.sv
rtl/regs/lnc_regs_chk.sv
rtl/regs/lnc_regs_bind.sv
dv/regs/tb_lnc_regs_stream.sv
