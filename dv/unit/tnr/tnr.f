rtl/msa_pkg.sv
rtl/msa_clk_gate.sv
rtl/msa_log2q4.sv
rtl/msa_pwl_enc.sv
rtl/msa_tnr_ref_dec.sv
rtl/msa_tnr.sv
dv/unit/tnr/tb_tnr.sv
