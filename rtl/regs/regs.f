rtl/regs/lnc_regs_apb.sv
rtl/regs/lnc_regs_mesh.sv
rtl/regs/lnc_regs_pkg.sv
rtl/regs/lnc_regs_counters.sv
rtl/regs/lnc_regs_file.sv
rtl/regs/lnc_regs.sv
