rtl/msa_pkg.sv
rtl/msa_arith_pkg.sv
rtl/msa_ecc_pkg.sv
rtl/msa_lbuf_pkg.sv
rtl/msa_secded_enc.sv
rtl/msa_secded_dec.sv
rtl/msa_ram_pkg.sv
rtl/msa_ram_sp.sv
rtl/msa_ram_1r1w.sv
rtl/msa_clk_gate.sv
rtl/msa_sync.sv
rtl/msa_reset_sync.sv
rtl/msa_fifo.sv
rtl/msa_pwl_dec.sv
rtl/msa_pwl_enc.sv
rtl/msa_ctrl_event.sv
rtl/msa_ctrl_qch.sv
rtl/msa_ctrl_regs.sv
rtl/msa_ctrl_commit.sv
rtl/msa_ctrl.sv
rtl/msa_rx.sv
rtl/msa_stagger_port.sv
rtl/msa_stagger_slots.sv
rtl/msa_stagger_order.sv
rtl/msa_stagger_head.sv
rtl/msa_stagger.sv
rtl/msa_lbuf_lines.sv
rtl/msa_lbuf_window.sv
rtl/msa_lbuf_plane.sv
rtl/msa_lbuf.sv
rtl/msa_sat.sv
rtl/msa_log2q4.sv
rtl/msa_motion_conf.sv
rtl/msa_motion.sv
rtl/msa_blend.sv
rtl/msa_motion2.sv
rtl/msa_blend2.sv
rtl/msa_merge.sv
rtl/msa_stats_hist.sv
rtl/msa_stats.sv
rtl/msa_tnr_ref_dec.sv
rtl/msa_tnr.sv
rtl/msa_refdma_track.sv
rtl/msa_refdma_walk.sv
rtl/msa_refdma_mc.sv
rtl/msa_refdma_dec.sv
rtl/msa_refdma_rd_rows.sv
rtl/msa_refdma_rd_codes.sv
rtl/msa_refdma_rd.sv
rtl/msa_refdma_enc.sv
rtl/msa_refdma_wr.sv
rtl/msa_refdma.sv
rtl/msa_refdma_valid.sv
rtl/msa_core.sv
rtl/msa_out_stage.sv
rtl/msa_front_top.sv
