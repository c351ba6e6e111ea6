rtl/msa_sync.sv
dv/unit/wrappers/tb_sync.sv
