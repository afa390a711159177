-f rtl/macros/macros_sim.f
rtl/common/lnc_ram_1r1w.sv
rtl/common/lnc_ram_chk.sv
rtl/common/lnc_ram_bind.sv
dv/common/tb_lnc_ram_1r1w.sv
