rtl/msa_pkg.sv
dv/macros/msa_macro_rf_model.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
rtl/msa_ram_pkg.sv
rtl/msa_ram_1r1w.sv
rtl/msa_clk_gate.sv
rtl/msa_stats_hist.sv
rtl/msa_stats.sv
dv/unit/stats/tb_stats.sv
