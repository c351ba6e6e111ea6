-f rtl/msa_sim_companion.f
rtl/msa_front_top.sv
dv/unit/top_smoke/tb_top_smoke.sv
