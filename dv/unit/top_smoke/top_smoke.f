-f rtl/msa_sim_front.f
rtl/msa_companion_top.sv
dv/unit/top_smoke/tb_top_smoke.sv
