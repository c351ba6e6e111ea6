-f rtl/msa_front.f
-f dv/macros/macros.f
