[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top order_props msa_pkg.sv msa_stagger_order.sv order_props.sv
prep -top order_props

[files]
../../build/formal/rtl/msa_pkg.sv
../../build/formal/rtl/msa_stagger_order.sv
order_props.sv
