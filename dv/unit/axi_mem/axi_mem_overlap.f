--timescale 1ps/1ps
rtl/msa_pkg.sv
dv/model/msa_model_pkg.sv
dv/tb/msa_tb_pkg.sv
dv/tb/msa_axi_mem.sv
dv/unit/axi_mem/tb_axi_mem_overlap.sv
