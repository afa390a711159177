rtl/router/lnc_link_credit.sv
rtl/router/lnc_link_rx.sv
rtl/router/lnc_link_tx.sv
rtl/router/lnc_link.sv
