rtl/msa_pkg.sv
rtl/msa_arith_pkg.sv
rtl/msa_sat.sv
dv/unit/sat/tb_sat.sv
