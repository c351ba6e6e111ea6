rtl/msa_ram_pkg.sv
rtl/msa_ram_sp.sv
-f dv/macros/macros.f
dv/unit/wrappers/ram_sp_harness.sv
dv/unit/wrappers/tb_ram_sp.sv
