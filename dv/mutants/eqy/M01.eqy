# The first-stage registers load on every clock in the gate, so they and the valid shift register
# that guards their use are left unmatched and proved together by induction.
[gold]
read_slang gold/rtl/msa_pkg.sv gold/rtl/msa_pwl_dec.sv --top msa_pwl_dec
prep -top msa_pwl_dec

[gate]
read_slang gate/rtl/msa_pkg.sv gate/rtl/msa_pwl_dec.sv --top msa_pwl_dec
prep -top msa_pwl_dec

[match msa_pwl_dec]
gold-nomatch s1_*
gold-nomatch valid_q
gate-nomatch s1_*
gate-nomatch valid_q

[strategy sby]
use sby
depth 5
engine smtbmc yices
