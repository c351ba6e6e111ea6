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
   * - denoising and reference traffic
     - planned, below

Planned tests
=============

These parts are not built yet. Their rules stand in the specification, and each case below gets a
test when its unit lands.

.. list-table::
   :header-rows: 1

   * - case
     - planned test
   * - denoising: static noisy scene, k = 1/4, 16 frames, residual within 10% of
       sqrt(k / (2 - k)) of the input noise
     - top-level denoising test on the noisy scenes of the scene generator
   * - reference traffic of exactly 2 bytes read and 2 written per pixel
     - byte counts of the AXI4 memory model over a filtering frame
   * - first frame after enable with filtering on reads nothing and does not hang
     - top-level test with filtering enabled from reset
   * - an AXI read error mid-frame with 1,000-cycle write latency, and an error on the last burst
       of a line
     - AXI memory model with error injection and fixed latency
   * - a bad filtering frame whose reference data is dropped: the head must not wait for it, and
       fill pixels carry BYPASS
     - missing short line in a filtering frame with LA_MAX 1 and 1,000-cycle read latency
   * - a truncated line with an outstanding look-ahead read, then a Q-channel request: accepted only
       after the last R beat, no SRAM access in blanking
     - Q-channel test with the AXI memory model at 1,000-cycle latency
   * - a reference table change between frames: next frame bypassed, no reads, then filtering
     - top-level test changing REF_SEG between frames
