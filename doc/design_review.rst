=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and saw only
the requirements and the plan. Each row gives the failing case they showed, its severity, the fix
now in the design, and the test or run that covers it. Test names are lines of the ``*.tests``
files and run in ``make test``.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - STAGGER 32 with long line 10 lost: the long-minus-short count stays in range, so every
       later row pairs long r + 1 with short r and no error is raised. A short line lost in the
       short-only tail mispairs the remaining rows the same way.
     - serious
     - Exact line order (interface "Line order"), checked line by line. The line-gap watchdog
       catches a loss in the short-only tail.
     - ``top_*_drop_long``, ``top_*_drop_short_mid``, ``top_*_drop_short_tail``,
       ``top_*_order_faults``, the stagger unit tests, and the proofs of ``make formal`` (line order
       against a reference of the legal sequence, unbounded).
   * - 2
     - A bad frame ends while a look-ahead read is outstanding. The read returns in blanking into a
       sleeping SRAM, or a Q-channel request is accepted with reads outstanding.
     - serious
     - Frame end and Q-channel accept require an empty tracker. A bad frame stops look-ahead, and
       late read data is taken and dropped.
     - ``top_front_tnr_late_writes`` (slow write responses and a start of frame close behind:
       nothing stale is read), ``top_front_tnr_q`` (a request while the tracker is busy is denied,
       and accepted once it is empty), ``top_front_tnr_bad_mid_row`` and ``refdma_bad_*`` (late
       read data taken and dropped), ``top_front_tnr_power`` (no DMA clock or SRAM access in
       blanking).
   * - 3
     - Static scene, k = 1/4, reference step equal to the sensor sigma: residual noise 0.50 sigma
       against at most 0.416 sigma. Integer rounding of k(cur - prev) adds a further bias.
     - serious
     - Reference curve with a step of at most sigma/4, four fraction bits in the reference, the
       encoder rounds to nearest, the stream rounds half to even.
     - ``top_front_tnr_denoise`` (16 frames at k = 1/4, 3840 wide, residual within 10% of
       sqrt(k / (2 - k))), ``model_tnr_ref_curve`` (the scene's reference curve has a step of at
       most sigma/4 at every level), ``model_tnr_denoise``, ``tnr_*``.
   * - 4
     - Firmware reads the histograms after frame end: 512 macro reads in blanking.
     - serious
     - Banks swap at frame end. The finished bank is read from the next SOF until the following
       frame end, and a window read in blanking ends with PSLVERR.
     - ``ctrl_*`` (PSLVERR in blanking), ``stats_sleep`` (no SRAM access in blanking),
       ``stats_*`` (reads of the finished bank while the next frame updates),
       ``top_*_reset_stats``.
   * - 5
     - ``aresetn`` alone during a statistics read: the unit resets, PREADY never rises and the CPU
       hangs.
     - serious
     - While the core is in reset, every access to core state ends with PSLVERR and zero data,
       including one already waiting.
     - ``ctrl_*``, ``top_*_reset_stats``, ``top_*_reset_core``.
   * - 6
     - First frame with filtering on has no valid reference, and the head waits for reference words
       that never come.
     - serious
     - The head waits for reference words only while the frame filters, and for write room
       whenever the frame writes its reference.
     - ``top_front_tnr_invalid_commit`` (first frame after enable: bypassed, written, and the
       next frame filters), ``top_front_tnr_bypass_writes`` (WR_MAX 1 and slow write responses:
       exact written bytes, the head never issues past the write buffer),
       ``top_front_tnr_read_error_last`` (a read error with 1,000-clock write latency: no hang, exact
       written bytes, the next frame filters), ``stagger_*``.
   * - 7
     - The reference table changes between frames, and the next frame decodes old codes with the
       new table.
     - serious
     - Any commit that changes the filter enable, REF_BASE, REF_STRIDE, the size or the reference
       table invalidates the reference.
     - ``top_front_tnr_invalid_commit`` (a change of REF_BASE, REF_STRIDE, WIDTH, HEIGHT, the
       REF table, PWL_NSEG.REF, TNR_EN, or a frame with ENABLE 0 bypasses the next frame, which
       reads nothing, and filtering resumes after it), ``refdma_valid_*``, ``model_tnr``.
   * - 8
     - Quiesced at frame end, the first beats of the next frame are lost while the exit handshake
       runs.
     - serious
     - The controller must end quiescence before the next SOF. QACTIVE follows TVALID, a late wake
       is reported as a bad frame, and the next frame is taken normally.
     - ``top_*_q_frame_end``, ``top_*_q_late_wake``, ``top_*_q_mid_frame``, ``ctrl_*``.
   * - 9
     - Ratio 256 with a 128-LSB clip ramp: inside one short step the long-driven weight rises while
       Sn lies below L, and the output falls 32 LSB while radiance rises 64.
     - serious
     - The specification derives the bound ``ceil(E^2 / W_c + E / 256)`` on the drop and states the
       invariant in that form (interface "Monotone ramp").
     - ``top_front_ramp`` (ratios 1, 16 and 256, at and above the bound, and a narrow ramp below
       it), ``model_*``.
   * - 10
     - STAGGER 32 single-exposure frame: long line 33 arrives with no short line, which is both an
       order error and linear mode.
     - minor
     - Linear mode wins when no short line has arrived in the frame.
     - ``top_*_single_exposure``, stagger unit tests.
   * - 11
     - The last line without TLAST swallows the next frame's SOF, and a SOF during a bad frame's
       zero fill is dropped.
     - minor
     - A SOF always ends a discard and starts a frame. Frames overlap between input and head, and
       the configuration travels with its frame.
     - ``top_*_no_tlast_sof``, ``top_*_sof_in_fill``, ``top_*_short_blank``.
   * - 12
     - Budget figures: 2.07 GB/s counted 2,250 rows, and 16 bursts for 1,000 cycles ignored the
       reserved entry.
     - minor
     - 1.99 GB/s over active rows and 2.2 GB/s peak. 15 entries cover 1,000 cycles at 3.8 bytes
       per clock, and a constant 1,000-cycle latency slows the head to about 0.94 pixel per clock.
     - ``top_front_tnr_throughput`` (one pixel per clock at latency 50 to 1,000),
       ``top_front_tnr_rate_1000`` and ``top_front_tnr_rate_1000_full_sink`` (the head's rate at a
       constant 1,000-clock latency, in the README), ``refdma_rate*``.
   * - 13
     - ``prev + k (cur - prev)`` has a 25-bit signed difference and breaks the multiply rule.
     - minor
     - Computed as ``((256 - k) prev + k cur) / 256``.
     - ``tnr_*`` (the unit against the formulas), ``top_front_tnr_multi_*`` (bit-exact against
       the model), and ``make synth``.
   * - 14
     - Flat field: one histogram bin every clock, and a 1R1W RAM without forwarding counts about
       half the pixels.
     - minor
     - Read-modify-write with forwarding.
     - ``stats_flat``, ``stats_flat_gaps``.

Second review
=============

A second reading of the plan found the cases below, each of which held for the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 15
     - A bad filtering frame waits at the head for reference words that the DMA drops, so the frame
       never ends and every later frame overflows. The zero fill pixels would also be filtered.
     - serious
     - A bad frame no longer filters: the head stops waiting for reference data, and fill pixels
       carry BYPASS.
     - ``top_front_tnr_bad_mid_row`` (LA_MAX 1 and reads stalled at the truncation: no hang,
       fill pixels with BYPASS, the next frame runs), ``refdma_bad_*``, ``stagger_*``.
   * - 16
     - After quiescence the controller stops the clock, which is also the APB clock. An APB access
       then is lost or hangs, because QACTIVE ignores APB.
     - serious
     - QACTIVE includes PSEL, a request during an APB transfer is denied, and PREADY stays low while
       stopped, so the access completes after the exit.
     - ``top_*_q_apb_wake``, ``top_*_q_apb_deny``, ``ctrl_*``.
   * - 17
     - STAGGER 32 with short line 0 lost: long row 32 arrives before any short line, so the frame
       turns linear and is reported good.
     - serious
     - A short line that arrives in an automatically linear frame marks the frame bad.
     - ``top_*_lost_first_short``, stagger unit tests.
   * - 18
     - ``presetn`` asserted asynchronously in the setup window of a commit: the frame set captures a
       mix of old and reset values. The core reset likewise corrupts event capture.
     - serious
     - Each reset's assertion is synchronized, and its early copy blocks commits and event
       captures into the other domain one clock before the registers clear.
     - ``top_*_reset_at_commit``, ``ctrl_*``, ``reset_sync_*``.
   * - 19
     - The motion test uses ``v = a x + b`` at every ratio, although scaling the short exposure by R
       scales its noise, so most static pixels read as motion at high ratios.
     - serious
     - ``MOT_A`` and ``MOT_B`` hold ``(1 + R) a`` and ``(1 + R^2) b``, sized for R = 256, and
       software rewrites them with the ratio (interface "Motion confidence").
     - ``top_*_motion_noise_*`` (a static noisy scene at ratios 1, 16 and 256 reads as still with
       the scaled registers and as moving with the plain ones), ``top_*_motion_edge``,
       ``motion_*``.

Three exposures
===============

The architecture of the third exposure and of LED-flicker mitigation was reviewed in the same way.
Rows 23 to 27 are the three-exposure cases of that review, where they are rows 15 to 19. That
review graded no severity for them.

.. list-table::
   :header-rows: 1
   :widths: 4 38 32 26

   * - #
     - failing case
     - fix
     - test or run
   * - 23
     - LFM on, a one-pixel LED that the long clips and the short misses. The floor raised the
       neighbours of the LED, whose clip weight comes from the LED alone.
     - The floor applies only where the longer exposure's own centre is at or above CLIP_HI
       (interface "Merge" and "Stage 2").
     - ``top_*_triple_lfm_neighbours`` (dual and triple frames)
   * - 24
     - Triple frame, LFM on, RATIO 8, a 5% duty LED that the long averages below CLIP_LO, that
       the short catches and clips and that the very short misses. The output must equal L in
       every frame.
     - A flagged pixel leans to the long at every level, and w2 is 0 wherever w1 is 0
       (interface "Short weight and lean" and "Stage 2").
     - ``top_*_triple_lfm_duty``
   * - 25
     - Triple, then dual, then triple. The very-short histogram of the triple frame, read during
       the dual frame, must equal the model, the dual frame's bank must read as invalid, and no
       SRAM may be accessed in blanking.
     - The very-short update path stops outside triple frames, VS_VALID is kept per bank, and a
       read of an invalid bank returns zero without an SRAM access (interface "Statistics").
     - ``top_*_triple_vs_hist``
   * - 26
     - A dual frame fed three exposures loses a short line in the tail, and a forced linear frame
       fed two exposures loses a long line. Both must raise a gap error and go bad without a
       mispaired row.
     - Discarded lines do not restart the line-gap watchdog (interface "Line-gap watchdog").
     - ``top_*_triple_gap_kept_dual``, ``top_*_triple_gap_kept_linear``
   * - 27
     - A commit of STAGGER 30 with STAGGER_VS 8 must raise CFG_ERR and run with STAGGER_VS 2 as a
       good frame.
     - The triple commit limits STAGGER_VS to ``min(32, HEIGHT - 1) - STAGGER`` (interface
       "Configuration sets").
     - ``top_*_triple_clamp``

Found in verification
=====================

The randomized top-level tests found the cases below after the design was complete. Each held for
the specification as it then stood.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 20
     - A quiescence request is accepted and ``aresetn`` is pulsed with ``qreqn`` held low, as the
       specification advises before a core reset. The core reset also reset the Q-channel, so
       ``qacceptn`` rose with ``qreqn`` low, ``TREADY`` was high for two clocks after the release,
       and the block then stopped again on its own.
     - serious
     - The Q-channel has its own reset synchronizer, asserted only while both reset pins are low,
       so a reset of one domain leaves a stopped block stopped until ``qreqn`` rises.
     - ``top_*_stress_q_reset``, ``ctrl_*``.
   * - 21
     - A request between the lines of a frame committed with ``ENABLE`` 0 was accepted or denied
       depending on the line timing, and the beats lost while stopped raised ``SOF_ERR`` and
       ``FRAME_BAD`` for a frame that raises nothing.
     - minor
     - A disabled frame never counts as started, and its lost beats raise nothing unless one
       carries a start of frame (interface "Input stream" and "Q-channel").
     - ``top_*_stress_q_disabled_*``.
   * - 22
     - The specification did not say in which clock the request and ``s_axis_tvalid`` are sampled,
       so a controller could not time its exit before a start of frame.
     - minor
     - The decision clock after the request synchronizer and the intake condition are specified
       (interface "Q-channel").
     - ``top_*_stress_q_edges``.
   * - 28
     - A core reset is released in the middle of a triple frame, and the sensor sends the next
       start-of-frame beat in the first clock after the release. ``TREADY`` rose one clock later,
       three edges after ``aresetn`` rose, so the beat and its frame were lost. Release 1.0 did
       the same.
     - serious
     - ``TREADY`` follows the synchronized core reset itself, so it rises with the release
       (interface "Reset").
     - ``top_*_triple_reset_core_beat``.

Split-pixel input
=================

One reviewer who had no part in the plan read the requirements and the plan with its section on
split-pixel dual-gain input. Slot use (at most two rows), the SRAM port load (0.75 in split dual,
0.875 in split triple), lost lines in every other position of a row, the reference fetch ahead of
the first output row and both merge stages with w1 = c and w2 = c2 were recomputed without fault.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 29
     - A dual frame with LFM on ends with m = 40 and the short darker, and the next frame is split
       dual. The stopped detector keeps presenting m = 40 and its flicker sign, so an unclipped
       high-gain pixel gets w1 = 160 instead of 0 and leaves as a blend of L and Sn with MOTION
       set. A split frame first after reset reads the detector's unreset registers.
     - serious
     - Both blend stages take m, m2 and both flicker flags as 0 from the pipeline set's split bit,
       outside the stopped detectors, with an assertion on the forced zero in each stage
       (interface "Motion confidence", "LED flicker" and "Stage 2").
     - ``top_*_split_basic``, ``top_*_split_review``, ``top_*_split_review_random_init``, the
       merge and blend unit tests.
   * - 30
     - Split dual with S0 lost (L0, L1, S1, ...). The frame falls back to linear at L1, and if
       the later short lines were discarded as in a committed mode, the frame would complete good
       with its highlights clipped. The same holds for VS0 in split triple.
     - serious
     - A line of an exposure that a fallback gave up is an order error, as in staggered frames,
       so the frame is bad at S1 or VS1 (interface "Line order" and "Automatic fallback").
     - ``top_*_split_drop_dual``, ``top_*_split_drop_triple``, ``top_*_split_fallback``, the order
       unit tests and the line-order proof of ``make formal``.
   * - 31
     - The plan gave a split frame's drain as one line time, but after the last line the head
       still sends the last row and the two mirrored rows, about 3.1 line times at 95% sink
       ready.
     - minor
     - The plan states three to four line times, as for staggered frames.
     - ``top_*_split_drain`` (a quiescence request right after the last line, with the drain
       time printed).

Lossless reference compression
==============================

One reviewer who had no part in the plan read the requirements and the plan with its section on
lossless reference compression. The read-before-write order of the length table across frames, the
4 KB rule for short last bursts and the validity rules were recomputed without fault. Two further
findings fell away with the fix of row 32: the worst-case row length for widths that are not a
multiple of 8 (the commit clears the low three bits of ``WIDTH``) and four read-buffer places
beyond two rows in uncompressed frames (the buffer keeps its 60 places).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 32
     - A 3840-wide frame of random reference codes at a constant 1,000-clock latency with
       ``REF_COMP`` set. Coded blocks of 133 bits made each row 32 read and 32 write bursts against
       30 uncompressed, about 4,360 clocks a row on 15 entries against a 4,259-clock line time, so
       the stagger buffer overflowed and every second frame was lost.
     - serious
     - A block is coded only while the row stays within its uncompressed length, and the rest of
       the row is stored as plain codes from a raw start kept in the length table, so no row
       exceeds W/8 beats (interface "Row format").
     - ``top_front_comp_raw_rows`` (uniform latency) and ``top_front_comp_raw_rows_1000``
       (constant latency, the same head rate as uncompressed frames since a waiting write is
       granted ahead of a look-ahead read), the codec tests
       ``refcodec_raw_start`` and ``refcodec_fit``.
   * - 33
     - The head reserved write-buffer room for the longest encoding, and room came back only as
       beats left on W. On a flat frame 488 pixels pack into under three beats, no burst is ever
       complete, and the head waits for room forever in the first row. With random codes at
       W = 3688 the row's padding beat was never reserved, so the room count ran ahead of the
       buffer and the encoder overwrote unsent beats.
     - serious
     - Room is counted in beats. The head charges one beat per 8 pixels, the encoder gives back
       what the row cannot need any more (the rule H(k) of interface "Flow control", which keeps
       a reserve for the 5 bits by which a coded block can exceed its beat), and each beat sent on
       W gives back its place. Giving back everything not yet used, as the plan first said, could
       leave a later incompressible stretch of the row without room, so the reserve was added.
     - ``top_front_comp_write_stall``, with the assertion in ``msa_refdma_wr`` that packed beats
       never exceed the room, and the give-back checks of ``refcodec_*``.
   * - 34
     - A core reset in mid-row leaves that row's first bursts new, its tail old and its table
       entry old. If the next frame filtered, it would decode the torn row into wrong codes rather
       than stale ones.
     - minor
     - A core reset invalidates the reference (interface "Validity, resets and power").
     - ``top_front_comp_reset``, ``top_front_refcomp_reset_core``.
   * - 35
     - The plan said the demand read is always a burst of the row that the output is in or waits
       to start. When every burst of that row is already requested, the oldest unrequested read
       lies in the next row.
     - minor
     - The demand read is the oldest read not yet requested while the output waits for reference
       data, and it can then be a look-ahead burst (interface "Flow control").
     - The compressed tasks of the reference DMA proof in ``make formal`` and their assertions in
       simulation.

Motion compensation
===================

One reviewer who had no part in the plan read the requirements and the plan with its section on
motion compensation. The buffer toggle and the table banks with MC turned on and off, vectors of
each sign, zero and at the limits, the decoder's pace at row changes for each sign of DX, the read
buffer, the demand read and the reserved entry, write room, the four error kinds, both resets
alone, the Q-channel and the budgets were recomputed without fault. Rows 36 to 38 are that
review's rows 27 to 29.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 36
     - Reads started at the start of frame, so a frame whose start of frame arrived while the frame
       before still drained read with the vector and ``BUF`` of the next frame.
     - serious
     - Reads start when the frame enters the pipeline, after the frame before has ended, with the
       vector, buffers and table banks that the frame fixed at its entry (interface "Buffers").
     - ``top_front_mc_vector_change``, ``top_front_mc_vector_change_comp`` (DY from 0 to +10 and
       both signs flipped, every start of frame while the frame before drains)
   * - 37
     - DY = +30 at H = 64 with short blanking. A frame's first reads are rows 60 to 63, which the
       frame before writes last, and their writes could still wait for their responses.
     - serious
     - Falls away with row 36. A frame enters the pipeline only after every write response of the
       frame before (interface "DMA flow control").
     - ``top_front_mc_entry_order``, ``top_front_mc_entry_order_comp`` (in place and with ``MC``).
       The memory model flags a read that overlaps a write without its response in every test.
   * - 38
     - A compressed frame with ``MC`` reads each needed row whole and can read up to two bursts per
       row more than the same frame uncompressed, so a bound on the frame's traffic taken from
       uncompressed frames does not hold.
     - minor
     - The bound is stated per row: no needed row is read with more than W/8 beats (interface
       "Traffic").
     - ``top_front_mc_raw_rows``, ``top_front_mc_raw_rows_comp`` (random codes at 3840 wide,
       DX of +128 and -128, the bursts of every row against the model)
