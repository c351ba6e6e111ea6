rtl/msa_pkg.sv
rtl/msa_fifo.sv
rtl/msa_refdma_rd_codes.sv
dv/unit/refdma_dec/tb_refdma_rd_codes.sv
