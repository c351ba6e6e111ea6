rtl/msa_reset_sync.sv
dv/unit/wrappers/tb_reset_sync.sv
