+define+TB_CIRCUIT_X=4
+define+TB_CIRCUIT_Y=4
+define+TB_CIRCUIT_NUM_RVC=1
-f dv/circuit/tb_circuit.f
