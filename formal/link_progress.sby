# Link replay progress proof

[tasks]
prove

[options]
mode bmc
depth 22

[engines]
abc bmc3

[script]
read_slang --top lnc_link_progress_formal -G FAULTS=0 -G WORD_BOUND=19 lnc_pkg.sv lnc_flit_if.sv lnc_credit_if.sv lnc_circ_if.sv lnc_crc16.sv lnc_link_tx.sv lnc_link_rx.sv lnc_link_progress_formal.sv
prep -top lnc_link_progress_formal

[files]
../rtl/common/lnc_pkg.sv
../rtl/common/lnc_flit_if.sv
../rtl/common/lnc_credit_if.sv
../rtl/common/lnc_circ_if.sv
../rtl/common/lnc_crc16.sv
../rtl/router/lnc_link_tx.sv
../rtl/router/lnc_link_rx.sv
lnc_link_progress_formal.sv
