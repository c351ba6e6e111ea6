rtl/msa_pkg.sv
dv/model/msa_model_pkg.sv
