rtl/msa_pkg.sv
rtl/msa_arith_pkg.sv
rtl/msa_log2q4.sv
rtl/msa_motion_conf.sv
rtl/msa_motion.sv
dv/unit/motion/tb_motion.sv
