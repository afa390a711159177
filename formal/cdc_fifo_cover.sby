# Crossing FIFO reachability

[tasks]
prove

[options]
mode cover
depth 22
vcd off
multiclock on

[engines]
smtbmc yices

[script]
read_slang --top lnc_cdc_fifo_formal lnc_sync.sv lnc_cdc_reset_ctrl.sv lnc_cdc_fifo.sv lnc_cdc_fifo_formal.sv
prep -top lnc_cdc_fifo_formal

[files]
../rtl/common/lnc_sync.sv
../rtl/common/lnc_cdc_reset_ctrl.sv
../rtl/common/lnc_cdc_fifo.sv
lnc_cdc_fifo_formal.sv
