rtl/msa_pkg.sv
rtl/msa_rx.sv
rtl/msa_stagger_order.sv
dv/unit/order/tb_order.sv
