+define+TB_CIRCUIT_X=3
+define+TB_CIRCUIT_Y=3
+define+TB_CIRCUIT_NUM_RVC=1
-f dv/circuit/tb_circuit.f
