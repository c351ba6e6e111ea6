rtl/msa_pkg.sv
rtl/msa_arith_pkg.sv
rtl/msa_clk_gate.sv
rtl/msa_log2q4.sv
rtl/msa_motion_conf.sv
rtl/msa_sat.sv
rtl/msa_motion.sv
rtl/msa_blend.sv
rtl/msa_motion2.sv
rtl/msa_blend2.sv
rtl/msa_merge.sv
dv/unit/merge/tb_merge.sv
