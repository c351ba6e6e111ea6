rtl/msa_pkg.sv
-f dv/macros/macros.f
dv/model/msa_model_pkg.sv
+incdir+dv/tb
+incdir+dv/gate
dv/tb/msa_tb_pkg.sv
dv/tb/msa_sensor_bfm.sv
dv/tb/msa_apb_bfm.sv
dv/tb/msa_stream_sink.sv
dv/tb/msa_axi_mem.sv
dv/tb/msa_power_mon.sv
dv/tb/tb_top.sv
