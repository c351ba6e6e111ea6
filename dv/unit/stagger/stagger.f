rtl/msa_pkg.sv
rtl/msa_ecc_pkg.sv
rtl/msa_secded_enc.sv
rtl/msa_secded_dec.sv
rtl/msa_ram_pkg.sv
rtl/msa_ram_sp.sv
rtl/msa_clk_gate.sv
rtl/msa_rx.sv
dv/unit/stagger/order_triple.sv
rtl/msa_stagger_slots.sv
rtl/msa_stagger_port.sv
rtl/msa_stagger_head.sv
rtl/msa_stagger.sv
dv/macros/msa_macro_sp_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x28.sv
dv/macros/fakeram_32x46.sv
dv/macros/fakeram_512x8.sv
dv/macros/fakeram_64x20.sv
dv/macros/fakeram_64x22.sv
dv/unit/stagger/tb_stagger.sv
