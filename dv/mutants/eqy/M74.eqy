# Without either advance the gate loads lead_up, which is then lead_q itself, so the register
# keeps its value as in the gold and every register is matched by name. lead_up is left unmatched,
# so that its sum stays inside the partition of lead_q instead of becoming a free input.
[gold]
read_slang gold/rtl/msa_pkg.sv gold/rtl/msa_fifo.sv gold/rtl/msa_refdma_rd_rows.sv --ignore-assertions --top msa_refdma_rd_rows
prep -top msa_refdma_rd_rows
memory_map

[gate]
read_slang gate/rtl/msa_pkg.sv gate/rtl/msa_fifo.sv gate/rtl/msa_refdma_rd_rows.sv --ignore-assertions --top msa_refdma_rd_rows
prep -top msa_refdma_rd_rows
memory_map

[match msa_refdma_rd_rows]
gold-nomatch lead_up
gate-nomatch lead_up

[strategy sby]
use sby
depth 5
engine smtbmc yices
