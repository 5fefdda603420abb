--timescale 1ns/1ps
+define+CHR_SMALL
-f dv/gate/tb_gate.f
