+incdir+dv/unit/model
-f dv/model/model.f
dv/unit/model/tb_model_mc.sv
