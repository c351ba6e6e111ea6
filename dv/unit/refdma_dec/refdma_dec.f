+incdir+dv/unit/refdma_dec
rtl/msa_pkg.sv
dv/model/msa_model_pkg.sv
rtl/msa_refdma_dec.sv
dv/unit/refdma_dec/tb_refdma_dec.sv
