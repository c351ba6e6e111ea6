# default parameters, which are those of the companion top's encoder
[gold]
read_slang gold/rtl/msa_pkg.sv gold/rtl/msa_pwl_enc.sv --top msa_pwl_enc
prep -top msa_pwl_enc

[gate]
read_slang gate/rtl/msa_pkg.sv gate/rtl/msa_pwl_enc.sv --top msa_pwl_enc
prep -top msa_pwl_enc

[strategy sby]
use sby
depth 5
engine smtbmc yices
