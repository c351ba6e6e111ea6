rtl/msa_pkg.sv
rtl/msa_ram_pkg.sv
-f dv/macros/macros.f
rtl/msa_ram_sp.sv
rtl/msa_ram_1r1w.sv
rtl/msa_clk_gate.sv
rtl/msa_fifo.sv
rtl/msa_refdma_track.sv
rtl/msa_refdma_walk.sv
rtl/msa_refdma_mc.sv
rtl/msa_refdma_dec.sv
rtl/msa_refdma_rd_rows.sv
rtl/msa_refdma_rd_codes.sv
rtl/msa_refdma_rd.sv
rtl/msa_refdma_enc.sv
rtl/msa_refdma_wr.sv
rtl/msa_refdma.sv
dv/unit/refdma/tb_refdma_mc.sv
dv/tb/msa_refdma_checks.sv
dv/tb/msa_refdma_rd_checks.sv
