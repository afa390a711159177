-f rtl/router/router.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/router/router_chk.f
+incdir+dv/checkers
dv/checkers/lnc_credit_link_chk.sv
dv/circuit/tb_circuit_if.sv
dv/circuit/tb_circuit_pkg.sv
dv/circuit/tb_circuit_test_pkg.sv
dv/circuit/tb_circuit.sv
