+incdir+dv/unit/refdma_enc
rtl/msa_pkg.sv
dv/model/msa_model_pkg.sv
rtl/msa_refdma_enc.sv
dv/unit/refdma_enc/tb_refdma_enc.sv
