[tasks]
safety
progress
cover

[options]
safety: mode prove
progress: mode bmc
progress: depth 40
cover: mode cover
cover: depth 40

[engines]
safety: abc pdr
progress: smtbmc boolector
cover: smtbmc boolector

[script]
safety: read_slang --top head_props msa_pkg.sv msa_stagger_head.sv head_props.sv
progress: read_slang -D PROGRESS -D NARROW -G HEIGHT_MAX=3 --top head_props msa_pkg.sv msa_stagger_head.sv head_props.sv
cover: read_slang -D PROGRESS -D NARROW -G HEIGHT_MAX=3 --top head_props msa_pkg.sv msa_stagger_head.sv head_props.sv
prep -top head_props

[files]
../../build/formal/rtl/msa_pkg.sv
../../build/formal/rtl/msa_stagger_head.sv
head_props.sv
