--timescale 1ps/1ps
+define+MSA_TB_NETLIST
-f dv/gate/testbench.f
