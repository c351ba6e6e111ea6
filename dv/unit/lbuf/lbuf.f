rtl/msa_pkg.sv
rtl/msa_ecc_pkg.sv
rtl/msa_lbuf_pkg.sv
rtl/msa_secded_enc.sv
rtl/msa_secded_dec.sv
rtl/msa_ram_pkg.sv
rtl/msa_ram_sp.sv
rtl/msa_clk_gate.sv
rtl/msa_pwl_dec.sv
rtl/msa_lbuf_lines.sv
rtl/msa_lbuf_window.sv
rtl/msa_lbuf_plane.sv
rtl/msa_lbuf.sv
-f dv/macros/macros.f
dv/unit/lbuf/tb_lbuf.sv
