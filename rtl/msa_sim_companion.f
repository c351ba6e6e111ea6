-f rtl/msa_companion.f
-f dv/macros/macros.f
