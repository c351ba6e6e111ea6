rtl/msa_ram_pkg.sv
rtl/msa_ram_1r1w.sv
-f dv/macros/macros.f
dv/unit/wrappers/ram_1r1w_harness.sv
dv/unit/wrappers/tb_ram_1r1w.sv
