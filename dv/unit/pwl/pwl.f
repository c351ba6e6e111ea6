rtl/msa_pkg.sv
rtl/msa_pwl_dec.sv
rtl/msa_pwl_enc.sv
dv/unit/pwl/tb_pwl.sv
