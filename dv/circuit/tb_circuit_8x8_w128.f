+define+TB_CIRCUIT_X=8
+define+TB_CIRCUIT_Y=8
+define+TB_CIRCUIT_FLIT_W=128
-f dv/circuit/tb_circuit.f
