+incdir+dv/unit/refdma_enc
rtl/msa_pkg.sv
dv/model/msa_model_pkg.sv
rtl/msa_ram_pkg.sv
-f dv/macros/macros.f
rtl/msa_ram_1r1w.sv
rtl/msa_clk_gate.sv
rtl/msa_fifo.sv
rtl/msa_refdma_track.sv
rtl/msa_refdma_enc.sv
rtl/msa_refdma_wr.sv
dv/unit/refdma_enc/tb_refdma_enc_wr.sv
