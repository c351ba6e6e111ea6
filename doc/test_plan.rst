=========
Test plan
=========

Every test is a line of a ``*.tests`` file under ``dv/`` and runs in ``make test``. Unit tests
check one unit against a model in their own testbench. The top-level tests drive both tops through
their ports only and check every output beat against the bit-exact reference model in
``dv/model``, which was written from the specification without reading the design. A ``*`` in a
name stands for both variants (``front`` and ``comp``).

Invariants
==========

.. list-table::
   :header-rows: 1

   * - invariant
     - tests
   * - each output row comes from long row r and short row r exactly once
     - ``top_*_pairing`` (row-unique scenes), ``stagger_random_*``, ``stagger_errors_*``
   * - a clipped long pixel never contributes
     - ``top_*_clip``, ``blend_*``
   * - a static, unclipped pixel with no motion equals the long exposure exactly
     - ``top_*_static``, ``blend_*``
   * - a static radiance ramp stays monotone in the form of interface "Monotone ramp"
     - ``top_front_ramp`` at ratios 1, 16 and 256, ``model_self_test``

Corner cases
============

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - stagger changed between frames (32, 1, 17)
     - ``top_*_stagger_change``, ``stagger_change``
   * - a short line dropped mid-frame, and in the short-only tail
     - ``top_*_drop_short_mid``, ``top_*_drop_short_tail``
   * - a long line dropped in the head and mid-frame
     - ``top_*_drop_long``, ``top_*_order_faults``
   * - the first short line lost at STAGGER 32
     - ``top_*_lost_first_short``
   * - ratios of exactly 1 and 256
     - ``top_*_ratio_edges``, ``sat_*``
   * - a clipped region touching the border
     - ``top_*_clip``, ``top_front_accuracy`` (scene ``border_clip``)
   * - truncated, over-long and unterminated lines, SOF in a fill
     - ``top_*_line_length``, ``top_*_no_tlast_sof``, ``top_*_sof_in_fill``
   * - single-exposure and forced linear frames
     - ``top_*_single_exposure``, ``top_*_linear_forced``, ``stagger_linear``
   * - overflow, ECC injection, short blanking with a configuration change
     - ``top_*_overflow``, ``top_*_ecc``, ``top_*_short_blank``, ``lbuf_ecc_*``, ``stagger_ecc``
   * - each reset alone in mid-traffic, an access in the first clock after each reset
     - ``top_*_reset_core``, ``top_*_reset_apb``, ``top_*_reset_stats``, ``top_*_reset_at_commit``,
       ``ctrl_*``
   * - Q-channel: accept, late wake, deny mid-frame, APB wake, deny during APB
     - ``top_*_q_*``
   * - registers: reset values, access, strobes, PSLVERR, commit, clamps, interrupt, statistics
       window
     - ``top_*_regs_*`` (an independent register model), ``ctrl_*``
   * - motion against the ratio-scaled noise model, and a moving edge
     - ``top_*_motion_noise_*``, ``top_*_motion_edge``

Targets
=======

.. list-table::
   :header-rows: 1

   * - target
     - test
   * - throughput
     - ``top_*_throughput``, ``stagger_throughput``
   * - merge accuracy
     - ``top_front_accuracy``
   * - power: enables and SRAM accesses in blanking and in stopped units
     - ``top_*_power``, ``stagger_power``, ``stats_sleep``, ``lbuf_linear``
   * - throughput with the temporal filter on, read latency 50 to 1,000 clocks
     - ``top_front_tnr_throughput``, ``refdma_rate*``
   * - head rate at a constant 1,000-clock latency (stated, not a pass limit)
     - ``top_front_tnr_rate_1000``, ``top_front_tnr_rate_1000_full_sink``, ``refdma_rate_1000``
   * - denoising: static noisy scene, k = 1/4, 16 frames, residual within 10% of
       sqrt(k / (2 - k)) of the input noise
     - ``top_front_tnr_denoise``, ``model_tnr_denoise``, ``model_tnr_ref_curve``
   * - reference traffic of exactly 2 bytes read and 2 written per pixel
     - ``top_front_tnr_throughput`` and every ``top_front_tnr_*`` test (byte counts of the AXI4
       memory model per frame)
   * - power of the filter and the DMA in frames without TNR_EN, in blanking and in the companion
     - ``top_front_tnr_power``, ``top_comp_tnr_power``, ``tnr_*`` (stage registers hold while
       their stage is empty)

Temporal filter and reference DMA
=================================

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - the filter's arithmetic against the specification's formulas, k = 256, K_MIN above K_MAX,
       d = 0, saturation
     - ``tnr_*``, ``model_tnr``, ``top_front_tnr_multi_*``
   * - reference validity: first frame, write error, bad frame, a commit that changes TNR_EN,
       REF_BASE, REF_STRIDE, WIDTH, HEIGHT or the REF table, a frame with ENABLE 0
     - ``top_front_tnr_invalid_commit``, ``top_front_tnr_invalid_bad``, ``refdma_valid_*``,
       ``model_tnr``
   * - an AXI read error on the last burst of a line and in mid-row, and a write error
     - ``top_front_tnr_read_error_last``, ``top_front_tnr_read_error_mid``,
       ``top_front_tnr_write_error``, ``refdma_rd_error_*``, ``refdma_wr_error*``
   * - frame end with writes outstanding and the next start of frame close behind
     - ``top_front_tnr_late_writes``
   * - a bad filtering frame in mid-row with LA_MAX 1 and slow memory
     - ``top_front_tnr_bad_mid_row``, ``refdma_bad_*``
   * - a bypassed frame that still writes, with WR_MAX 1 and slow write responses
     - ``top_front_tnr_bypass_writes``
   * - LA_MAX and WR_MAX at 0, 1 and 15, and the reserved entry
     - ``top_front_tnr_limits_*``, ``refdma_limits_*``, ``refdma_reserved_*``, the tracker proofs
       of ``make formal``
   * - a core reset in mid-burst, an APB reset while filtering, an access in the first clock after
       each
     - ``top_front_tnr_reset_core``, ``top_front_tnr_reset_apb``
   * - the Q-channel with the tracker busy and empty
     - ``top_front_tnr_q``
   * - responses out of order, short last bursts, 4 KB, slot reuse
     - ``refdma_out_of_order``, ``refdma_width_*``, ``refdma_stride_*``, ``refdma_slot_reuse``
