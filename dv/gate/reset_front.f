--timescale 1ps/1ps
rtl/msa_pkg.sv
-f dv/macros/macros.f
+incdir+dv/gate
dv/gate/tb_gate_reset.sv
