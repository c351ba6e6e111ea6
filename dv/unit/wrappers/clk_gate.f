rtl/msa_clk_gate.sv
dv/unit/wrappers/tb_clk_gate.sv
