rtl/msa_pkg.sv
dv/model/msa_model_pkg.sv
rtl/msa_refdma_enc.sv
rtl/msa_refdma_dec.sv
dv/unit/refcodec/tb_refcodec.sv
