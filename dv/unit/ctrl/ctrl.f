rtl/msa_pkg.sv
rtl/msa_sync.sv
rtl/msa_reset_sync.sv
rtl/msa_ctrl_event.sv
rtl/msa_ctrl_qch.sv
rtl/msa_ctrl_regs.sv
rtl/msa_ctrl_commit.sv
rtl/msa_ctrl.sv
dv/unit/ctrl/ctrl_spec_pkg.sv
dv/unit/ctrl/ctrl_tb.sv
dv/unit/ctrl/ctrl_tb_companion.sv
dv/unit/ctrl/ctrl_header.c
