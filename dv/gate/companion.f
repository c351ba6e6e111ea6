--timescale 1ps/1ps
+define+MSA_TB_NETLIST
+define+MSA_TB_COMPANION
-f dv/gate/testbench.f
