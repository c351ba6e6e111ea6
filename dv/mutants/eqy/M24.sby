# the intake against its m24 copy in one miter (M24_miter.sv), proved unbounded twice: by pdr,
# and by k-induction with the helper assertions of the miter
[tasks]
pdr
kind

[options]
mode prove
kind: depth 4

[engines]
pdr: abc pdr
kind: smtbmc yices

[script]
read_slang msa_pkg.sv msa_rx.sv msa_rx_gate.sv M24_miter.sv --top msa_rx_m24_miter
prep -top msa_rx_m24_miter

[files]
msa_pkg.sv gold/rtl/msa_pkg.sv
msa_rx.sv gold/rtl/msa_rx.sv
msa_rx_gate.sv gate/rtl/msa_rx.sv
M24_miter.sv ../../../../dv/mutants/eqy/M24_miter.sv
