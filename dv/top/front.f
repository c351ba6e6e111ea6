--timescale 1ps/1ps
-f rtl/msa_sim_front.f
dv/model/msa_model_pkg.sv
+incdir+dv/tb
dv/tb/msa_tb_pkg.sv
dv/tb/msa_sensor_bfm.sv
dv/tb/msa_apb_bfm.sv
dv/tb/msa_stream_sink.sv
dv/tb/msa_axi_mem.sv
dv/tb/msa_power_mon.sv
dv/tb/msa_cover.sv
dv/tb/msa_refdma_checks.sv
dv/tb/msa_refdma_rd_checks.sv
dv/tb/tb_top.sv
