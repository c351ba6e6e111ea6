rtl/msa_pkg.sv
rtl/msa_refdma_valid.sv
dv/unit/refdma/tb_refdma_valid.sv
