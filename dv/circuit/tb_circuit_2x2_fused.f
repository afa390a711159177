+define+TB_CIRCUIT_X=2
+define+TB_CIRCUIT_Y=2
-f dv/circuit/tb_circuit.f
