-f dv/model/model.f
dv/tb/msa_tb_pkg.sv
dv/unit/model/tb_triple_example.sv
