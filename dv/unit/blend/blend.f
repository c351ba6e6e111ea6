rtl/msa_pkg.sv
rtl/msa_blend.sv
dv/unit/blend/tb_blend.sv
