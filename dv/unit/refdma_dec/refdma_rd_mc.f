+incdir+dv/unit/refdma_dec
rtl/msa_pkg.sv
dv/model/msa_model_pkg.sv
rtl/msa_ram_pkg.sv
-f dv/macros/macros.f
rtl/msa_ram_sp.sv
rtl/msa_clk_gate.sv
rtl/msa_fifo.sv
rtl/msa_refdma_track.sv
rtl/msa_refdma_walk.sv
rtl/msa_refdma_dec.sv
rtl/msa_refdma_rd_rows.sv
rtl/msa_refdma_rd_codes.sv
rtl/msa_refdma_rd.sv
dv/unit/refdma_dec/tb_refdma_rd_mc.sv
