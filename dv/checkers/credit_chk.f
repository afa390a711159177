dv/checkers/lnc_credit_link_chk.sv
dv/checkers/lnc_mesh_credit_chk.sv
dv/checkers/lnc_mesh_credit_bind.sv
