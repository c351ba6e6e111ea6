rtl/msa_ecc_pkg.sv
rtl/msa_secded_enc.sv
rtl/msa_secded_dec.sv
dv/unit/wrappers/tb_secded.sv
