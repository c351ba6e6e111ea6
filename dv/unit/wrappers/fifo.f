rtl/msa_ram_pkg.sv
rtl/msa_ram_1r1w.sv
rtl/msa_fifo.sv
-f dv/macros/macros.f
dv/unit/wrappers/fifo_harness.sv
dv/unit/wrappers/tb_fifo.sv
