=========
Test plan
=========

Every test is a line of a ``*.tests`` file under ``dv/`` and runs in ``make test``. Unit tests
check one unit against a model in their own testbench. The top-level tests drive both tops through
their ports only and check every output beat against the bit-exact reference model in
``dv/model``, which was written from the specification without reading the design. A ``*`` in a
name stands for both variants (``front`` and ``comp``).

The top-level testbench draws no value from the simulator's own random streams, whose contents
depend on the order in which processes start. Every draw comes from a named generator (the test's
stimulus, the sensor model, the stream sink, the AXI memory model and the stall process of the
stress tests) seeded from ``+test``, ``+seed`` and its name, so that a new process or a new test
changes no other test's stimulus. The log prints the seed of the stimulus stream. The unit testbenches still draw from the
simulator's streams.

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

Three exposures and LED flicker
===============================

These tests run triple frames, and dual frames with ``CTRL.LFM`` set, against the bit-exact model
like every other top-level test. Their own checks rest on a second, independent evaluation of the
merge formulas of the specification (``triple_terms`` in the testbench), and the accuracy and LED
scenes are written at test time by ``dv/scripts/msa_scenes.py`` into ``build/scenes/triple`` with
the double-precision model of ``dv/scripts/msa_double.py``. The scenes of ``top_*_triple_basic``
and ``top_front_triple_tnr_throughput`` are drawn from a generator of the test's own
(``msa_draw``), so they are the same in every simulator and in every build of the testbench.

.. list-table::
   :header-rows: 1

   * - check
     - tests
   * - triple frames with LFM off and on, then a dual and a forced linear frame fed very-short
       lines: every beat equal to the model. Stage 2 must change pixels of both triple frames, and LFM
       must change pixels of the second triple frame and of the dual frame
     - ``top_*_triple_basic``
   * - 3840 wide at STAGGER 24 and STAGGER_VS 8, sink ready 95%: no ready clock without a pixel
       inside a row, no input beat lost, output equal to the model
     - ``top_*_triple_throughput``, ``top_front_triple_tnr_throughput`` (filter on, read and write
       latency 50 to 1,000 clocks, the second frame the first one's scene with fresh noise, which
       the filter must change)
   * - merge accuracy of the noise-free static triple scenes: 99.9% of pixels within 1 LSB or
       2^-12 of the double model, and every pixel outside printed
     - ``top_front_triple_accuracy``
   * - zero clock enables and SRAM accesses of every instance whose path contains ``stage2``,
       ``vshort`` or ``plane[2]`` in dual and linear frames that are sent very-short lines,
       activity of those instances in triple frames, and nothing in blanking
     - ``top_*_triple_scene_power``
   * - each output row from long, short and very-short row r exactly once, at (STAGGER,
       STAGGER_VS) of (1, 1), (24, 8), (13, 3) and (4, 8), with all three exposures weighted in
       most pixels
     - ``top_*_triple_pairing``
   * - a clipped long pixel gives Sn (or the stage-2 merge of Sn) and a clipped short pixel gives
       VSn, with clipped blocks of each kind on every border
     - ``top_*_triple_clip``
   * - a static unclipped pixel with no motion equals L in triple and dual frames, with LFM on and
       off, and LFM changes no pixel of a static scene without LEDs
     - ``top_*_triple_static``
   * - a static ramp through both transitions stays within the bound of interface "Monotone
       ramp" (the sum of both bounds where the transitions overlap) at RATIO 1, 16 and 256 with
       RATIO_VS equal to RATIO and 256
     - ``top_front_triple_ramp``
   * - LED scene with LFM on: no interior LED pixel that the long saw lit leaves below
       min(L, CLIP_HI) less 1 LSB or 2^-12. With LFM off the same scene must show dark LED
       pixels, and their count is printed
     - ``top_*_triple_lfm_led``
   * - the same-colour neighbours of a one-pixel LED that the long clips and the short misses
       keep their own short value, in dual and triple frames
     - ``top_*_triple_lfm_neighbours``
   * - triple, LFM on, RATIO 8, a 5% duty LED averaged below CLIP_LO and LEAN_LEVEL by the long,
       caught and clipped by the short and missed by the very short: the output equals L in
       every frame
     - ``top_*_triple_lfm_duty``
   * - ``aresetn`` alone in the long-only head, the interleaved middle, the short and very-short
       tail, the very-short-only tail and the blanking of a triple frame: STATUS ends with PSLVERR
       and other registers work while it is asserted, and in the first clock after the release a
       STATUS read completes without error with REF_VALID 0 and the next start of frame is taken.
       The cut frame is exact up to the cut, and the next frame is exact. A release into a line of
       the cut frame takes that beat, discards the rest with SOF_ERR and FRAME_BAD, and the next
       frame is exact
     - ``top_*_triple_reset_core_points``
   * - ``presetn`` alone at the same points: a read issued in the reset completes after the release,
       a CTRL read and a beat of the running frame fall in the first clock after it, the running
       frame is exact, and the counters, EVENT, ECC_INJECT (armed before the frame in the head case),
       CTRL and STAGGER_VS read their reset values. The next commit takes ENABLE 0 and drops its
       frame. A start of frame in the reset keeps the previous frame set, and one in the first clock
       after the release commits the reset values
     - ``top_*_triple_reset_apb_points``
   * - a double error in the very-short line buffer plane (very-short row 0) and in the stagger slot
       of very-short row 10: every pixel whose taps read the word carries ERROR and the value
       computed from the uncorrected code, every other pixel and the next frame are exact, and the
       ECC counters count the word
     - ``top_*_triple_ecc_vs_values``
   * - a start-of-frame beat with exposure id 3, in a triple and a dual frame: the line is long row
       0, the frame is exact without an order error, and the next frame is exact
     - ``top_*_triple_id3_sof``
   * - STATUS read in every clock from 15 clocks before a commit until the committed frame is at
       the output, from dual to triple, triple to dual, triple to triple, triple to a frame clamped
       to dual, triple to forced linear with TRIPLE set, and to triple frames that fall back to dual
       and to linear: LINEAR, TRIPLE and SPLIT are 0 while HEAD_ACTIVE is 0, give the leading
       frame's mode before the commit and the trailing frame's mode after any fallback while the
       head runs it, and change only where HEAD_ACTIVE changes, the head moves on to the next
       frame or, for a frame at the head that falls back, in the clock in which its LINEAR or DUAL
       event is raised. The clock of every change is printed
     - ``top_*_triple_status_commit``

The value of a pixel flagged by a double error is computed with data bits 0 and 1 of the word taken
as the two low bits of the code of the word's first pixel, as in the pixel order of
``s_axis_tdata``, because the interface does not give the layout of a memory word. The head cannot
take a frame before the previous frame has ended at the output, so the STATUS test holds the mode
bits to the trailing frame alone in a run of HEAD_ACTIVE that starts after that end. The clock of a
fallback event is taken from three more passes that read EVENT in every clock with the same timing.
An event raised in clock t is first read in clock t + 1, while a live STATUS bit that changes in
clock t reads the new value in that clock, so the mode bits must first read new one clock before
EVENT shows the fallback.

The interior of an LED disc is the set of pixels whose nine same-colour taps all lie on the disc.
The LED check takes the long exposure's decoded centre as the true radiance, because it is the
exposure that saw the LED lit, and a clipped long stands for any radiance at or above CLIP_HI.

Split-pixel frames
==================

These tests run split dual and split triple frames against the bit-exact model, which decodes each
capture with its own black level, takes c2 from ``CLIP2_LO``, ``CLIP2_HI`` and ``CLIP2_GAIN`` and
forces m, m2, f1 and f2 to 0. Every split frame is committed with ``CTRL.MOTION`` and ``CTRL.LFM`` set
and with ``STAGGER`` and ``STAGGER_VS`` at 0, which a staggered frame would clamp. The testbench
sends a split frame row by row (L, S and, in split triple, VS of each row). The accuracy scenes are
written by ``dv/scripts/msa_scenes.py`` into ``build/scenes/split``. Their captures come from one
radiance: the high gain clips at its largest code, the low gain at a full well below its largest
code, the small photodiode has a sensitivity of its own, and each capture has its own pedestal per
channel.

.. list-table::
   :header-rows: 1

   * - check
     - tests
   * - split dual first after reset, then split dual and split triple frames after dual and triple
       frames that leave both motion detectors with motion and flicker: every output beat equal to
       the model, no ``CFG_ERR``, ``DUAL`` or ``LINEAR`` event and no error event. The scene must
       hold pixels where a running detector would give a nonzero m or m2 (the count is printed)
     - ``top_*_split_basic``
   * - merge accuracy of the noise-free static split scenes of both modes: 99.9% of pixels within
       1 LSB or 2^-12 of the double model, every pixel outside printed. The moving, LED and noisy
       split scenes are compared with the bit-exact model only
     - ``top_front_split_accuracy``
   * - zero clock enables of ``u_motion_gate`` and ``u_stage2_motion_gate`` in every split frame,
       and a window fails when either gate is not found. In split dual frames, which are sent
       very-short lines, zero enables and SRAM accesses of every instance whose path contains
       ``stage2``, ``vshort`` or ``plane[2]``. The stage-2 merge (``u_stage2_gate``) runs in split
       triple frames, and nothing runs in blanking
     - ``top_*_split_power``
   * - black level per capture, c2 from CLIP2, the forced zeros of m, m2, f1 and f2, the side
       byte, the commit clamps of split frames, the split line order with its fallbacks and lost
       lines, and the statistics of the kept captures, against hand-worked values. The model on the
       static split scenes meets the accuracy bound of ``top_front_split_accuracy``
     - ``model_split``
   * - split dual (sent very-short lines) and split triple at 3840 wide and 24 rows, one row every
       4,259 clocks, sink ready 95%: no ready clock without a pixel inside a row, no input beat
       lost, output equal to the model. In each frame the power checks of ``top_*_split_power``,
       and nothing in blanking
     - ``top_*_split_targets``
   * - the same frames with the temporal filter on, read and write latency 50 to 1,000 clocks: the
       split dual frame without a reference, then split triple and split dual frames filtered
     - ``top_front_split_tnr_targets``
   * - each output row from the captures of row r exactly once, in split dual and split triple:
       every capture a geometric progression over the rows (model rows checked distinct), both clip
       ramps over the whole code range so that every capture weighs in every pixel, and every beat
       equal to the merge of its own row's captures
     - ``top_*_split_rows``
   * - a clipped high-gain pixel gives Sn in split dual and the stage-2 merge of Sn and VSn in
       split triple, and a pixel with c2 = 256 and w1 above 0 gives VSn. Clipped blocks of each
       kind touch every border, c2 is found below and inside its ramp, and CLIPPED equals c = 256
     - ``top_*_split_clip``
   * - moving bars and a blinking disc seen alike by every capture, with ``CTRL.MOTION`` and
       ``CTRL.LFM`` set: MOTION is 0 in every beat, and every pixel with c = 0 equals the high-gain
       capture exactly
     - ``top_*_split_static``
   * - a static ramp through both transitions of split triple at RATIO 1, 4, 16 and 256 with
       RATIO_VS equal to RATIO and to 256, CLIP2 a quarter of the ramp width above CLIP: no fall
       beyond the bound of interface "Monotone ramp" with the split thresholds, the largest fall
       printed against it
     - ``top_front_split_ramp``
   * - design review row 20: a split dual frame first after reset (also with every register of the
       design at a random value), then dual and triple frames that end with m = 63 and the flicker
       sign in both stages (printed), each followed by a split dual or split triple frame: every
       beat equal to the model, MOTION 0, every pixel with c = 0 equal to the high-gain capture
     - ``top_*_split_review``, ``top_*_split_review_random_init``
   * - split triple, split dual (sent very-short lines), split triple and a dual frame, each bank
       read through the statistics window during the next frame against the model: the histograms
       with each capture's black level, the zone short counts against CLIP2_HI, VS_VALID 1 after
       split triple and 0 after split dual. The scenes must hold short pixels at CLIP2_HI and
       below CLIP_HI, and short bins that the high gain's black level would move
     - ``top_*_split_stats``
   * - lost L, S and VS lines in split triple, a lost S line in split dual, a split dual frame fed
       the high gain alone (LINEAR) and a split triple frame fed two captures (DUAL), then a dual
       and a split dual frame: verdicts and run modes from the model's line checks, every beat
       equal to the model, four order errors and four bad frames. This test is written to hit
       the cover points of split frames
     - ``top_*_split_cover``

The invariant checks of these tests rest on ``split_terms`` in the testbench, an evaluation of the
merge of split frames written from the specification apart from the model. A frame whose captures
are clipped or not is taken from the decoded taps, with the black level of each capture.

Split-pixel errors and modes
============================

These tests send split dual and split triple frames of 64 x 12 pixels with the faults of the
interface's line order, fallback, error and reset rules, and compare every output beat with the
bit-exact model. Where a test says where a fault is reported, the interrupt is enabled for that one
event, and the clock in which ``irq`` rises must fall between the first beat of the line that the
rule names and the first beat of the line after it. A fallback event must raise ``irq`` within six
clocks of the first beat of L1, and a gap error within six clocks of ``LINE_GAP_MAX`` after the last
line's first beat. The model's line checks must read every faulty frame as the rule does. A bad
frame must stop after whole exact rows or complete its row with fill pixels, and the good frame sent
after it must be exact. The counters of order, gap, early start and FRAME_BAD events are checked
after each case. The order check keeps counting the lines of a bad frame until the next start of frame.
The testbench counts every line of an exposure that the committed mode keeps, the faulty ones
included, decides each fallback on these counts when its line arrives and takes a kept line after
the last legal line as an extra row. The LINEAR and DUAL events after the first fault and the
SOF_ERR count (one for each extra row, and one for the next start of frame when the frame never
completes) are taken from this count.

.. list-table::
   :header-rows: 1

   * - check
     - tests
   * - L and S lost in the first, a middle and the last row of a split dual frame, and the last line
       with the watchdog on. The line after the loss reports it, except a lost S0 (LINEAR at L1, then
       ORDER_ERR at S1) and a lost L0 (S0 takes the start of frame and stands for L0, LINEAR at L1,
       ORDER_ERR at S1). The last line is reported by SOF_ERR at the next start of frame, or by
       GAP_ERR
     - ``top_*_split_drop_dual``
   * - L, S and VS lost at the same rows of a split triple frame. A lost VS0 gives DUAL at L1 and
       ORDER_ERR at VS1, and a lost L0 or S0 gives ORDER_ERR at VS0, then LINEAR at L1 and two extra
       rows (S11 and VS11)
     - ``top_*_split_drop_triple``
   * - a line with exposure id 3 in the middle of a split dual and a split triple frame: ORDER_ERR
       at that line. The same frames with id 3 on the start-of-frame beat are exact, with no order
       error
     - ``top_*_split_id3``
   * - split dual and split triple frames fed the staggered order (STAGGER 4, STAGGER_VS 2): LINEAR
       at L1, then ORDER_ERR at S0, and the lines after L11 are extra rows. Dual and triple frames at STAGGER 3 fed the split order:
       ORDER_ERR at S0. A dual frame at STAGGER 1 fed the split dual order is exact. An extra L line
       right after the last line of a split dual frame gives SOF_ERR and a bad frame, and an extra S
       line in blanking after a split triple frame has left gives SOF_ERR with the frame exact
     - ``top_*_split_order``
   * - split dual and split triple frames fed the high gain alone run linear (LINEAR at L1), a
       split triple frame fed two captures runs split dual (DUAL at L1), all exact. An S line after
       the linear fallback and a VS line after the dual fallback give ORDER_ERR at that line
     - ``top_*_split_fallback``
   * - dual, split triple, triple, split dual, linear (with SPLIT set) and split triple frames with
       eight clocks of blanking, each start of frame before the previous frame's last output beat:
       every frame exact, no error or fallback event
     - ``top_*_split_mode_seq``
   * - split frames with STAGGER 0 and 63 and STAGGER_VS 0 and 15: exact, no ``CFG_ERR`` and a clamp
       count of 0. RATIO_VS below RATIO and at 0xFFFF in split triple frames: one clamp and
       ``CFG_ERR`` each. RATIO_VS 0x0100 in a split dual frame: no clamp. The pending registers read
       back the values written
     - ``top_*_split_stagger_fields``
   * - random codes over the whole code range with BLACK_LEVEL, BLACK_S and BLACK_VS all 0, all
       0xFFFF and mixed per channel, CLIP2_LO 0 with CLIP2_HI 0xFFFF, CLIP2_LO equal to and above
       CLIP2_HI, CLIP2_GAIN 0 and 0xFFFF and CLIP2_GAIN.SHIFT 0 and 31, in split triple and split
       dual frames: every beat exact
     - ``top_*_split_black_clip``
   * - line buffer errors armed before the frame: a double error in the long plane (with a single
       one in the short plane when both bits are armed) and in the very-short plane, and single
       errors in the long and very-short planes. The flagged pixels of rows 0 and 2, columns 0 to
       9, carry ERROR and the value computed from the uncorrected code, which must change at least
       one of them, every other pixel and the next frame are exact, and each word is counted twice
     - ``top_*_split_ecc_lbuf``
   * - stagger buffer errors armed in the gap before L6, S6 or VS6: a double error flags rows 4, 6
       and 8 as above and is counted once by the stagger counter and not by the line buffer
       counters, and a single error is corrected and counted once
     - ``top_*_split_ecc_stagger``
   * - ``aresetn`` alone at S8 of a split dual and a split triple frame: STATUS ends with PSLVERR
       while other registers work, a STATUS read and the next start-of-frame beat in the first clock
       after the release are taken, the cut frame is exact up to the cut, and the next frame is exact
     - ``top_*_split_reset_core``
   * - ``presetn`` alone at L8 of the same frames, twice: a read in the reset completes after the
       release, a CTRL read and a beat fall in the first clock after it, the running frame is exact,
       the counters, EVENT, CTRL, CLIP2_LO, CLIP2_HI, CLIP2_GAIN, BLACK_S and BLACK_VS read their
       reset values, the next frame is dropped (ENABLE 0) and the one after it is exact
     - ``top_*_split_reset_apb``
   * - a split triple frame of 512 x 10 pixels with lines at the budget's line time scaled to the
       row width (568 clocks), sink ready 95%: a quiescence request right after the last input beat
       is denied, and repeated requests are accepted only after the last output beat and within
       four line times of the last input beat. The drain in clocks and line times is printed
     - ``top_*_split_drain``
   * - the STATUS check of ``top_*_triple_status_commit`` from dual to split dual, split triple to
       triple, split dual to split triple, split triple to forced linear with SPLIT set, and split
       frames that fall back: split triple fed two captures (DUAL), split dual and split triple fed
       the high gain alone (LINEAR). Two of the fallbacks are repeated with the previous frame ended
       in blanking, so that the head holds the split frame when L1 decides its fallback
     - ``top_*_split_status_commit``

An armed line buffer double error goes to the long word, so the short plane is checked with a
single error only (see `Cover points`_).

Event and reset clocks
======================

These tests check the clock of an event or of a reset's effect at the ports. Clock b is the clock in
which the first beat of a line is taken. Each read is aimed at a first access clock, and the
testbench checks from the APB signals that the read was sampled in that clock. The sink is always
ready and the sensor sends without gaps, so every pass of a frame has the same timing, which each
pass checks.

.. list-table::
   :header-rows: 1

   * - check
     - tests
   * - a dual frame fed the long exposure alone, and triple frames fed two exposures and the long
       exposure alone, with the first beat of the line that causes the fallback (L(S), S(V) and
       L(S)) taken in clock b, so that the line starts in b + 2: EVENT reads the LINEAR or DUAL
       bit as 0 in b + 3 and as 1 in b + 4, b + 5 and b + 6, STATUS reads HEAD_ACTIVE and the
       committed mode in b + 2 and the mode of the fallback in b + 3, b + 4 and b + 5 (one read in
       each of eight passes), and irq, enabled for that event alone, rises in b + 5. Every frame
       is exact with no other error event
     - ``top_*_fallback_clock``
   * - the same for a split dual frame fed the high gain alone, and split triple frames fed two
       captures and the high gain alone, with L1 as the line that causes the fallback
     - ``top_*_split_fallback_clock``
   * - ``presetn`` alone, low for six clocks from clock f, around the end of a 64 x 12 dual frame at
       STAGGER 1 whose last output beat is in clock L. The pin falls 40, 9, 8, 7, 4, 2 and 1 clocks
       before L, in L, 1, 2 and 5 clocks after it, 300 clocks after it in blanking, in the first
       and the fourth clock of long line 8, and so that the next start of frame falls 4 clocks
       after f or in the first clock after the release. Counter 0 reads 0 in the first clock after
       the release (R). Read after the frames, counter 0 and EVENT.FRAME_DONE count exactly the
       frame ends in R or later, among them that of the next frame whose commit the reset blocked.
       Every frame is exact
     - ``top_*_reset_apb_frame_end``

With the pin low from clock f for six clocks, the registers are in reset from f + 3 and R is f + 8.
A frame end up to f + 1 is counted and then cleared by the reset, one from f + 2 to R - 1 is lost
because the early copy of the reset stops event captures and the counters are held in reset, and
one from R on is counted. A read does not see an increment of its own first access clock, so the
read in R returns 0 in every case. A frame that does not write a reference ends in the clock of its
last output beat (interface "Flow control"), so FRAME_DONE falls in L. L is taken from a frame sent
without a reset.

Frame status bits
=================

These tests check ``INPUT_ACTIVE``, ``HEAD_ACTIVE``, ``BLANKING`` and ``STOPPED`` against the
interface section "Status". The frames are 64 x 12 dual frames at STAGGER 3 with the sink always
ready. Where a frame is read in every clock, STATUS is read back to back, one read every three
clocks, and each read is dated by its first access clock. The sensor starts each of three passes
of the same frame one clock later, so that the three passes together read every clock around the
frame. Each read is compared with the value that the section gives for its clock, from the clocks
of the start-of-frame beat (s), of the beat that ends the last line (i) and of the frame's end (e),
all taken at the ports.

.. list-table::
   :header-rows: 1

   * - check
     - tests
   * - STATUS 0x04 after reset, then three passes of a frame read in every clock from before its
       start of frame to after its end, which cover the input, the drain after input completion
       and blanking. Then a frame committed with ``ENABLE`` 0, in which every read gives 0x04
     - ``top_*_status_frame``
   * - two frames, the first with its vertical blanking cut to 10 clocks, in three
       passes read in every clock. ``HEAD_ACTIVE`` reads 0 in the clock after the first frame's
       end alone, and ``BLANKING`` reads 0 from s + 3 of the first frame to the second frame's end
     - ``top_*_status_back_to_back``
   * - a frame, then a Q-channel request in blanking, accepted. A STATUS read started in the
       stopped state completes in the clock in which ``qacceptn`` rises and returns 0x04 with
       ``STOPPED`` 0. A read after the wake-up returns 0x04, and a further frame is read in every
       clock
     - ``top_*_status_qch``
   * - a frame cut after 12 lines by the next start of frame. ``INPUT_ACTIVE`` reads 1 in every
       read from s + 3 of the cut frame to the next start of frame. The next frame is read in
       every clock from its last line on, is exact and raises ``SOF_ERR`` and ``FRAME_BAD``
     - ``top_*_status_early_sof``
   * - a frame whose last line (short row 11) is lost, with ``LINE_GAP_MAX`` at 1.5 line slots.
       A read two clocks after irq rises for ``FRAME_BAD`` and a read in blanking after the frame
       find ``INPUT_ACTIVE`` 0 (STATUS 0x04 in blanking). A following frame is read in every clock
     - ``top_*_status_line_gap``
   * - a core reset after 8 lines of a frame. STATUS reads ``INPUT_ACTIVE`` and ``HEAD_ACTIVE``
       before the reset, ends with ``PSLVERR`` and zero data while ``aresetn`` is asserted, and
       reads 0x04 after the release while the rest of the sensor frame arrives and after it. The
       next frame is read in every clock. Then ``presetn`` alone, low for six clocks after 6 lines
       of a frame, and a read after its release gives the value of its clock with
       ``INPUT_ACTIVE`` 1
     - ``top_*_status_reset``
   * - front: a frame that writes its reference and three that filter, with every write response
       1,500 clocks after its burst and reads at 100 clocks, each read in every clock
       (``REF_VALID`` masked). Every frame has write responses outstanding after its last output
       beat, and every read in that time has ``HEAD_ACTIVE`` 1 and ``BLANKING`` 0
     - ``top_front_status_write_response``

``top_*_status_line_gap`` failed on the RTL of release 1.3, where ``INPUT_ACTIVE`` stayed set after
the watchdog had made the frame bad, up to the next start of frame. The unit test
``stagger_bad_status`` sends one frame of each cause of ``FRAME_BAD`` to the stagger buffer and
checks that ``INPUT_ACTIVE`` clears in the clock of the event and that the unit is idle after the
drain and between the discarded lines.

Q-channel after bad frames
==========================

Each test makes one frame bad by one input fault and checks the Q-channel against the interface
sections "Q-channel", "Status" and "Bad frames". A good frame of the same configuration runs first,
and the frame after the fault is exact. The frames are 64 x 12 dual frames at STAGGER 3 (64 x 40 at
STAGGER 4 for the overflow), with the sink ready 95% of the clocks. The front runs with ``TNR_EN``
set, so that the bad frame filters until it turns bad and every frame writes its reference, and
write responses return 1,500 to 2,500 clocks after their bursts. The fault comes late in the frame,
after the sink has been stopped inside output row 1, so that rows of the bad frame are still in the
pipeline when its input is over.

The clock in which ``FRAME_BAD`` is raised (f) is taken as two clocks before irq rises, with
``FRAME_BAD`` the only enabled event. STATUS is read every third clock from before the start of
frame (s) to 30 clocks after irq rises, and must read 0x04 before s + 3, 0x01 in s + 3, 0x03 up to
f - 1 and 0x02 from f on (``REF_VALID`` masked). With the sensor idle and ``FRAME_BAD`` raised, a
request is denied (``qdeny`` high, ``qacceptn`` high, ``Q_DENY`` set, ``qactive`` high before it).
In the front, a second request after the last output beat with write responses still outstanding is
denied too. STATUS is then read every third clock until blanking, and must read 0x02 up to the
frame's end e (the last output beat, or two clocks after the last write response if later) and 0x04
from e + 1. A request in that blanking is accepted with ``qactive`` low, ``TREADY`` is low and no
SRAM or AXI access happens for 300 clocks, and the block wakes before the next start of frame.

.. list-table::
   :header-rows: 1

   * - fault
     - tests
   * - truncated line: long row 11 ends three beats early
     - ``top_*_qch_bad_trunc``
   * - missing ``TLAST`` on the frame's last line (short row 11), so that the discard lasts to the
       next start of frame
     - ``top_*_qch_bad_no_tlast``
   * - order error from a lost line (short row 8) and from a swapped pair (long row 11 sent in the
       place of short row 8)
     - ``top_*_qch_bad_order_lost``, ``top_*_qch_bad_order_swap``
   * - line-gap watchdog: short row 11 lost, ``LINE_GAP_MAX`` at 1.5 line slots
     - ``top_*_qch_bad_line_gap``
   * - overflow: the sink stopped inside row 1 until the stagger buffer has no free slot
     - ``top_*_qch_bad_overflow``
   * - early start of frame: a frame cut after 20 of its 24 lines. A request between its last line
       and the next start of frame is denied, with STATUS 0x03 and irq low, and ``INPUT_ACTIVE``
       reads 1 in every third clock through the next start of frame, after which ``FRAME_BAD`` is
       raised. The cutting frame is exact, a request in its blanking is accepted, and in the front
       the frame after the wake-up filters
     - ``top_*_qch_bad_early_sof``

After each bad frame the fault's own event and counter and ``FRAME_BAD`` are set and no other error
event. The ``SOF_ERR`` count at the next start of frame is printed and not checked against the rule
of the interface section "Line order" that every kept line counts for its exposure when it starts.

Disabled commits and frames that stop filtering
===============================================

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - commits with ``ENABLE`` 0 over clamped values, with CFG_ERR enabled in ``IRQ_ENABLE``: the
       example of the interface section "Events and interrupt" (WIDTH 16, HEIGHT 4, STAGGER 10,
       RATIO 0x10), each clampable field alone, several at once, the triple no-fit fallback and, in
       the front, ``MC_VEC``. EVENT reads FRAME_START alone, counter 14 is unchanged and irq stays
       low. An enabled commit that clamps then raises CFG_ERR and counts, and the frames after it are
       exact
     - ``top_*_disabled_clamp``, ``ctrl_*``
   * - a filtering 24 x 4 frame made bad by one extra long row, whose first beat moves one clock
       from frame to frame across the return of the frame's last read (72 positions), at fixed read
       latencies of 38, 48 and 55 clocks, with a clean frame after each. Output, memory, events,
       every counter and STATUS are checked, and the run fails unless the rows cross that return
     - ``top_front_bad_read_*``
   * - a frame that stops filtering (bad, or on a read or write error response) in the clock in which
       a read burst returns into the slot that the head leaves. The ``refdma_bad_at_return`` lines
       fail unless the two meet
     - ``refdma_bad_at_return*``, ``refdma_stop_at_return``, ``refdma_mc_stop_at_return``
   * - ``ARREADY`` held after a frame's first read until the second burst has been written, once a
       read error or ``frame_bad`` has stopped filtering. Each line fails unless a read follows its
       write
     - ``refdma_rd_error_ar_held``, ``refdma_bad_ar_held``
   * - the first frame after a core reset (16 x 4, STAGGER 1), cut before the head takes it by a
       start of frame committed with ``ENABLE`` 0 one or two clocks later, its first line truncated
       or cut, with the design's assertions on: the first frame's ``FRAME_BAD``, ``SOF_ERR`` and
       ``OVERFLOW``, counters 1, 4 and 7 at 1 and still over 1,000 idle clocks, no output and no
       AXI request, ``STATUS`` 0x004 and a Q-channel request accepted in blanking. Each test
       repeats the stimulus after one linear frame as a control
     - ``top_*_ctrl_edge_trunc``, ``top_*_ctrl_edge_cut``, ``top_*_ctrl_edge_adjacent``,
       ``top_*_ctrl_edge_adjacent_cut``, ``top_*_ctrl_edge_after_frame`` (the controls alone)
   * - the same after a pulse of ``aresetn`` alone, with the pending set at ``CTRL`` 0x19 and the
       write of 0x18 completing in the clock of the first start of frame, then one more whole frame
       committed with ``ENABLE`` 0 and a second request in blanking. In the front also with
       ``TNR_EN``, with ``REF_COMP`` and with ``REF_COMP`` and ``MC`` in the first frame
     - ``top_*_ctrl_edge_disabled_frame_trunc``, ``top_*_ctrl_edge_disabled_frame_cut``,
       ``top_front_ctrl_edge_disabled_frame_tnr*``
   * - the second start of frame 1 to 6 clocks after the first, truncated and cut, each after a
       pulse of ``aresetn`` alone: dropped whole with ``OVERFLOW`` up to 2 clocks, an early start of
       frame alone from 3 clocks on
     - ``top_*_ctrl_edge_sweep``
   * - the stagger unit's run enable at the control unit's ports after a core reset. It stays low
       through a commit with ``ENABLE`` 0 and an enabled pending set that is not committed. An
       enabled commit followed one or two clocks later by a commit with ``ENABLE`` 0 raises it. It
       stays high for 64 clocks with both the frame and pipeline sets disabled, while the line
       buffer, merge and output enables stay low, and for 8 clocks after each of a further disabled
       commit, a register reset and the stopped state. It is low while stopped and after the next
       core reset
     - ``ctrl_*``
   * - a Q-channel request while ``aresetn`` alone is asserted: ``qdeny``, the ``Q_DENY`` event and
       irq, then a denial in mid-frame as a control
     - ``top_*_ctrl_edge_reset_deny``
   * - the decision clock of a request swept from 3 to 42 clocks after an ``aresetn`` pin fell: the
       denial, ``EVENT`` and ``IRQ_STATUS`` reading ``Q_DENY`` alone, irq, and ``EVENT`` after the
       release. Requests decided up to two clocks after the pin fell, idle and with a frame in
       flight. A request decided in the clock of the early copy is accepted or denied, with or
       without ``Q_DENY``, and the outcome is printed only
     - ``top_*_reset_events_sweep``, ``top_*_reset_events_edge``, ``ctrl_*``
   * - a request denied while ``presetn`` alone is asserted, decided 0 to 16 clocks after the pin
       fell: ``EVENT``, ``IRQ_ENABLE`` and ``IRQ_STATUS`` at their reset values after the release.
       ``aresetn`` alone pulsed at six points of a frame: ``EVENT`` and every counter exactly as the
       specification allows for the cut frame, then a good frame
     - ``top_*_reset_events_apb``, ``top_*_reset_events_mid_frame``
   * - statistics window reads back to back across the frame end of a frame with ``STATS_EN`` 0,
       at every phase of a read's access: the cut read's ``PSLVERR`` and zero data, ``qactive`` low
       and a request accepted in blanking, also after one more frame with ``STATS_EN`` 0. The same
       with ``STATS_EN`` 1 as a control. In the unit, reads dropped one to three clocks after their
       start with the run enable low leave the unit idle with its clock closed
     - ``top_*_stats_quiesce_off``, ``top_*_stats_quiesce_on``, ``stats_dropped``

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
     - ``top_*_overflow``, ``top_*_ecc``, ``top_*_cover_ecc_short``, ``top_*_short_blank``,
       ``lbuf_ecc_*``, ``stagger_ecc``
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
   * - random multi-frame runs that mix configuration changes, sensor faults, backpressure,
       overflow, AXI errors, resets and Q-channel requests
     - ``top_*_stress_*``
   * - a core reset while stopped, a request between the lines of a disabled frame, and the
       Q-channel's decision clock
     - ``top_*_stress_q_reset``, ``top_*_stress_q_disabled_*``, ``top_*_stress_q_edges``
   * - the place of very-short row 0 once a line has broken the order (interface "Automatic
       fallback"), by the line counts: DUAL at S6 after a long line in the place of VS0 (H 13,
       S 6, V 6), and at a line that arrives with H long and H short lines counted; no DUAL when
       the short count is V but the long count is not S above it; in split triple frames DUAL at
       L1 after an id-3 line in the place of VS0 and at L(H-1) with H short lines counted, none at
       L1 with two short lines counted. Each case checks the line that raised DUAL and the extra
       rows after the frame completes, worked out by hand from the rule
     - ``order_after_bad``
   * - the same rule after 4,089 short lines with one long line counted (H 40, S 8, V 1), where
       a 12-bit sum of the short count and S wraps: no DUAL may be raised. Fails on the design
       (known failures)
     - ``order_count_wrap``

Targets
=======

.. list-table::
   :header-rows: 1

   * - target
     - test
   * - throughput
     - ``top_*_throughput``, ``stagger_throughput``
   * - throughput, bit exactness, reference traffic and blanking power on whole 3840 x 2160 frames
     - ``full_front`` and ``full_comp`` (dual, STAGGER 32), ``full_front_triple`` and
       ``full_comp_triple`` (triple, STAGGER 24 and STAGGER_VS 8, LFM on), ``full_front_split``
       and ``full_comp_split`` (split triple with MOTION and LFM set, both motion detector clock
       gates never enabled), and ``full_front_comp`` and ``full_front_comp_random`` (dual with
       REF_COMP set, on the scene and on random codes that store every row at W/8 beats: stored
       bytes and decoded codes of every row against the model's encoding, traffic against 16 x
       sum of L) of ``dv/top/full_frame.list``, run by ``make fullframe`` outside ``make test``
   * - throughput, bit exactness, the contents of both reference buffers and the bytes read and
       written against the read window of the vector, on whole 3840 x 2160 frames with motion
       compensation
     - ``full_front_mc`` (DX 128, DY -32) and ``full_front_mc_comp`` (DX -128, DY 32, REF_COMP set)
       of ``dv/top/full_frame.list``, three dual frames each on a scene that moves by the vector, so
       that the third frame reads buffer 0 again, run by ``make fullframe`` outside ``make test``
   * - throughput in split dual and split triple frames
     - ``top_*_split_targets``, ``top_front_split_tnr_targets`` (filter on)
   * - merge accuracy
     - ``top_front_accuracy``
   * - power: enables and SRAM accesses in blanking and in stopped units
     - ``top_*_power``, ``stagger_power``, ``stats_sleep``, ``lbuf_linear``, ``lbuf_vs_power``,
       ``top_*_triple_scene_power``, ``top_*_triple_vs_in_dual``, ``top_*_split_power``,
       ``top_*_split_targets`` (split frames at 3840 wide)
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
   * - throughput with motion compensation at the corner vectors, read latency 50 to 1,000 clocks
     - ``top_front_mc_throughput_*``, ``top_front_mc_comp_throughput_*``,
       ``top_front_mc_comp_random_*``
   * - denoising of a scene moved by the frame's vector, residual within 10% of sqrt(k / (2 - k))
     - ``top_front_mc_denoise``, with ``top_front_mc_denoise_off`` printing the residual without MC
   * - power of the vector logic and the second length-table bank
     - ``top_front_mc_power``

Temporal filter and reference DMA
=================================

After an AXI error response the first BYPASS pixel of a frame must lie between the number of the
frame's output beats accepted when the response arrived and, for a read error, the first pixel of
the failed burst, or, for a write error, that number plus one row. The number counts the frame's own
beats, so a response that arrives before the frame's first output beat gives 0. With a read and a
write error in one frame only the bound of the error that arrived first applies, because the filter
stops at the first response.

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
   * - frame end in the clock of the last output beat when every write response is already back,
       so that ``HEAD_ACTIVE`` clears in the next clock
     - ``refdma_end_drained``, ``refdma_end_drained_seed2``, ``top_front_mc_status``
   * - look-ahead of two rows in compressed frames of short rows: the head never waits after row 0
       at width 768 with read latency 50 to 1,000 clocks
     - ``refdma_comp_rate_short_rows``
   * - a bad filtering frame in mid-row with LA_MAX 1 and slow memory
     - ``top_front_tnr_bad_mid_row``, ``refdma_bad_*``
   * - a bypassed frame that still writes, with WR_MAX 1 and slow write responses
     - ``top_front_tnr_bypass_writes``
   * - LA_MAX and WR_MAX at 0, 1 and 15, and the reserved entry
     - ``top_front_tnr_limits_*``, ``refdma_limits_*``, ``refdma_reserved_*``, the tracker proofs
       of ``make formal``
   * - a core reset in mid-burst, an APB reset while filtering, an access in the first clock after
       each. Both resets wait on the output count of the running frame itself and fail unless that
       frame has sent its start of frame and some but not all of its pixels when they are asserted
     - ``top_front_tnr_reset_core``, ``top_front_tnr_reset_apb``
   * - the Q-channel with the tracker busy and empty
     - ``top_front_tnr_q``
   * - responses out of order, short last bursts, 4 KB, slot reuse
     - ``refdma_out_of_order``, ``refdma_width_*``, ``refdma_stride_*``, ``refdma_slot_reuse``
   * - grant order: the demand read first, then a waiting write, then a look-ahead read, each
       counting the entries taken ahead of it in the clock. ``a_write_first`` of the tracker fails
       a look-ahead read granted while a write within ``WR_MAX`` waits with its address port free
     - the tracker proofs of ``make formal`` (``a_write_first``, ``c_ahead_yields``), the
       tracker's assertions in every ``refdma_*`` and ``top_front_tnr_*`` test,
       ``top_front_tnr_limits_demand`` (16 bursts outstanding with a demand read in the last entry)
   * - every write burst at its row's address plus 256 j, rows from the frame's start address at
       ``REF_STRIDE``, with 16 beats or the row's last length in uncompressed frames, and only a
       full burst followed by another of the same row in compressed frames (``a_aw_address`` of
       the write side)
     - every ``refdma_*``, ``refdma_enc_wr_*`` and ``top_front_tnr_*`` test, ``top_front_comp_*``

Reference compression codec
===========================

The unit testbench ``tb_refcodec`` drives the reference encoder with rows of codes and feeds the
beats and table entries that it writes to the reference decoder. The expected beats, entries and
held counts come from the row format functions of the model. The testbench also holds an encoder
and a decoder of its own, written from the specification apart from the model, and every row and
every hand-made faulty row is checked against both.

Every beat of the encoder is compared in all 128 bits, padding included, together with its
``beat_row_end`` and every table entry. The give-backs of a row must add up to B - L. They are
counted in row order, and a row may not have given back more than (k + 1) - H(k) after block k has
been input, which also limits it to one per block. The beats packed for a row must never exceed the
beats that it holds (its charge less its give-backs), every give-back of a row must come before the
entry of the next row, and ``busy`` must be high while a row taken in is not finished.

The encoder's own testbench ``tb_refdma_enc`` compares every block's width and kind and every beat
with the model. After a clock in which ``active`` was low and no code or ``start`` came in, the next
clock must give no beat and no give-back, ``active`` must stay low and ``busy`` must not change,
so a clock gate that follows ``active`` stops nothing that runs (``refdma_enc_w8_gaps``,
``refdma_enc_w3840_gaps``). The assertion ``a_width_exact`` checks every block width against the
bit length of the OR of the block's residuals.

Every code of the decoder is compared with the encoder's input. A frame with a format error must
pulse ``fmt_error`` for exactly one clock, and a clean frame never. No code at or after the first
pixel that cannot be rebuilt (see "Format errors" in the interface) may be taken before the clock
after the pulse, and every beat offered after the error must be taken. After ``stop``, no code is
offered until the next ``start``, and the entries and beats that the decoder still takes are
dropped, so the next frame decodes exactly. A code offered while
``code_ready`` is low must be held until it is taken. A cycle watchdog ends a hung run with an
error.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - every width 0 to 16 in block 0 (16 as a plain block), in a middle block, in the last block
       and in whole rows
     - ``refcodec_widths``
   * - raw start 0, 1 to 19, B - 1 and none
     - ``refcodec_raw_start``
   * - a row end at each of the 128 bit offsets of a beat
     - ``refcodec_offsets``
   * - a coded block that ends on the last bit of its beat, and a raw start at a block one bit over
     - ``refcodec_fit``
   * - WIDTH 8 and 3840, and 4,094 rows of WIDTH 8 in one frame
     - ``refcodec_width_*``
   * - random rows and widths over many frames with a start between frames, gaps on every input and
       ``code_ready`` low at random
     - ``refcodec_random_*``, ``refcodec_sequential``, ``refcodec_feed_model``
   * - one code per clock with every input offered and ``code_ready`` high: the codes of a frame
       span exactly as many clocks as there are codes
     - ``refcodec_rate_*``
   * - legal rows that the encoder never writes: a lower raw start, padding that is not zero, and
       blocks coded past their own beat within B beats
     - ``refcodec_noncanonical``, ``refcodec_overfull``
   * - a width above 16, a row that needs more than L beats, an unused beat, length 0, length above
       B, raw start above B, and two faulty rows in one frame, each followed by a clean frame
     - ``refcodec_err_*``
   * - ``stop`` in mid-row, at a row boundary, before the first code and with ``code_ready`` mostly
       low, each followed by a clean frame
     - ``refcodec_stop``
   * - reset from a random state
     - ``refcodec_random_init_*``

Reference compression
=====================

These tests run frames with ``CTRL.REF_COMP`` set on the front variant. The model encodes the
reference codes that it expects a frame to write into rows of the format of interface "Reference
compression (front)", and decodes them again with the checks of its "Format errors". After each
compressed frame the AXI memory model compares every stored row bit for bit with that encoding,
padding included, and counts 16 x sum of L(r) bytes written and, in a frame that filters, 16 x sum
of L(r) of the stored frame read. It reads every row of a compressed frame as one run of bursts of
16 beats and a shorter last one, and it decodes the codes that a filtering frame reads from the
rows that it finds in memory with the lengths and raw starts of the stored frame. The test
configuration sets K_MAX to 160, so that every filtered pixel keeps part of its reference and a
wrongly decoded code shows in the output. The random-code tests fix k at 0 instead, which keeps
the stored codes random and makes the output the decoded reference itself. The order and write
stall tests fix k at 256, so that the stored rows follow the scene and change length from frame to
frame.

The memory model's order flag, set by default, marks a write request of a row whose reads have
not all returned while the frame filters, a write of a row with a read of it outstanding, and a
read of a row after a write to it in the same frame. A write request must be raised in a clock
after the handshake of the row's last read beat.

In a frame whose rows all take W/8 beats the encoder gives back no charge, so output pixel i may
lead the W beats accepted by then by at most 64 blocks, ``ceil((i + 1) / 8) - W <= 64``. The
random-code tests check this bound on every output pixel.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - row format, L and R, hand-packed rows of W = 8, 16 and 32 (flat, ramp, plain from block 0
       and from block 1), full-width rows, each format error with its first pixel, 400 random rows
       decoded back, the write charge H(k) of interface "Flow control"
     - ``model_comp``
   * - the memory model's own checks against a scripted AXI master: a clean write-only and a clean
       filtering frame, a write before the row's reads, a write during one, a flipped data bit,
       write bursts out of order and a row one beat too long, each raising exactly its errors
     - ``axi_mem_comp``
   * - eight frames (TNR_EN cleared in one, flat, ramp, noisy and random content) give the same
       output with REF_COMP clear and set, 384, 8 and 1000 pixels wide, and the first compressed
       frame after uncompressed ones does not filter
     - ``top_front_comp_equal``, ``top_front_comp_equal_w8``, ``top_front_comp_equal_w1000``
   * - random codes store every row at W/8 beats; one pixel per ready clock at latency 50 to
       1,000, and at a constant 1,000 clocks a head rate not below that of uncompressed frames on
       the same frames (memory handshakes and sink always ready)
     - ``top_front_comp_raw_rows``, ``top_front_comp_raw_rows_1000``
   * - WIDTH 3688, flat and random frames in turn, AWREADY and WREADY held low for 3,000 clocks in
       every 4,000: no hang, no input loss, stored rows equal to the model
     - ``top_front_comp_write_stall``
   * - a core reset in the middle of a row while a write burst is on W; the next frame does not
       filter and the one after it filters and matches the model
     - ``top_front_comp_reset``
   * - in-place update at LA_MAX 1 and 1,000 clocks, frames of flat, random and ramp rows in turn,
       so that rows shrink from eight bursts to one and grow back
     - ``top_front_comp_order``
   * - blocks of every coded width from 1 to 5, written and then decoded while filtering, from a
       DEC table that gives one reference code per long code, so that a residual is the step of
       the long code two columns apart; the stored frame must hold blocks of each width
     - ``top_front_comp_widths``
   * - flat rows of 152 pixels (127 bits) at a new level every frame: every row stored in one beat
       and read as 16 bytes a row while filtering
     - ``top_front_comp_one_beat``
   * - rows of one burst, LA_MAX 1, WR_MAX 15, write responses after 60,000 clocks: a read of a
       filtering frame accepted with 16 bursts outstanding, which only a demand read may take
     - ``top_front_comp_demand_reserved``
   * - rows of 64 pixels in linear frames, with a DEC table of 16 LSB per long code, whose coded
       blocks of 12 to 16 bits end at exactly 512 or 768 bits, and rows whose next block would end
       one bit past its beat, so that the row is plain from that block; written by one frame and
       decoded by the next, which filters. The stored rows must hold at least one block ending on
       its beat and one plain start caused by the one-bit excess, both read back from memory
     - ``top_front_comp_exact_fit``

.. list-table::
   :header-rows: 1

   * - target
     - test
   * - 3840 wide, STAGGER 32, read latency 50 to 1,000, sink ready 95%: no ready clock without a
       pixel inside a row and no input beat lost, on the noisy scene and on random codes
     - ``top_front_comp_throughput``, ``top_front_comp_raw_rows``
   * - denoising at k = 1/4 over 16 frames within the bound of uncompressed frames
     - ``top_front_comp_denoise``
   * - bytes per pixel read and written by a filtering frame, printed for the flat, ramp and random
       scenes at 3840 x 16 (third frame) and for the denoising scene at 3840 x 40 (frame 16)
     - ``top_front_comp_traffic_flat``, ``top_front_comp_traffic_ramp``,
       ``top_front_comp_traffic_random``, ``top_front_comp_denoise``

Reference compression: errors, modes, resets and power
======================================================

These tests run compressed frames as above, with the same checks of the memory model, and add
AXI and format errors, changes of ``REF_COMP``, a bad frame, resets, the Q-channel, the DMA limits
and power. A format error is made by writing the memory model's contents between two frames, at the
bit position of a field that the testbench's own encoder of the row format gives. The codes that the
next frame reads are then decoded from memory both by the model and by the testbench's own decoder,
which must agree on the error and on its first pixel, and the first BYPASS pixel must lie between
the first pixel two rows before the faulty row (reads run at most two rows ahead) and the pixel that
interface "Format errors" names. Events, counters and ``STATUS.REF_VALID`` are checked after the
frames, and the counter of reference format errors at the end of every test.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - an AXI read error on the first burst of a row and on the last, short burst of a row of
       more than 16 beats, and a write error: ``AXI_ERR``, its counter and the interrupt, no read
       requested after the response, the first BYPASS pixel at or before the first pixel of the
       failed row, the reference valid after a read error and invalid after a write error, and no
       format error
     - ``top_front_refcomp_read_error_first``, ``top_front_refcomp_read_error_last``,
       ``top_front_refcomp_write_error``
   * - a read error on burst 0 of row 0, whose response arrives before the frame's first output
       beat, so that every pixel of the frame carries BYPASS, with the checks of the row above
     - ``top_front_refcomp_read_error_row0``
   * - a read error on row 3 and a write error on row 8 of the same frame, the read error
       arriving first: one count in each counter, the first BYPASS pixel within the bounds of the
       read error, and the reference invalid after the frame
     - ``top_front_refcomp_read_write_error``
   * - a format error made in memory between frames: a width field above 16 (and a second one two
       rows later, which is not counted again), a row that needs more beats than its length, and a
       row that leaves its last beat unused. ``REF_FMT``, counter 15 at 1 and the interrupt, no
       ``AXI_ERR``, no read requested after the interrupt, the first BYPASS pixel from the first
       pixel two rows before the faulty row to the bound of the specification, the padding bits
       of an earlier row set without effect, and the next frame filtering against a valid reference
     - ``top_front_refcomp_format_width``, ``top_front_refcomp_format_long``,
       ``top_front_refcomp_format_short``
   * - a length table entry of length 0, and one whose raw start lies past the row, made by
       forcing the table's read data in the clock of one row's look-up: ``REF_FMT`` and counter 15
       at 1 within four clocks of the look-up, no burst of that row read and no read requested
       after the interrupt, no ``AXI_ERR``, the first BYPASS pixel from three rows before the
       faulty row, writes going on and the next frame filtering. The force reaches into the
       design, so these tests do not run on netlists
     - ``top_front_comp_table_zero``, ``top_front_comp_table_raw``
   * - ``REF_COMP`` changed between frames in both directions, one frame without filtering after
       each change, with the byte counts of each format
     - ``top_front_refcomp_mode_change``
   * - the first frame after reset and the first after a frame with ``ENABLE`` 0 read nothing and
       write the reference, and the next frame filters
     - ``top_front_refcomp_first_frame``
   * - a filtering frame made bad in mid-row by a dropped line while the output is held: fill from
       a pixel inside the row, the fill codes stored, no frame filtering against it, the one after
       filtering
     - ``top_front_refcomp_bad_mid_row``
   * - a core reset with read or write bursts in progress, a STATUS read and the start of frame of
       the next frame in the first clock after the release, no event for the cut frame, the next
       frame not filtering and the one after it filtering
     - ``top_front_refcomp_reset_core``
   * - an APB reset while a compressed frame filters: the frame stays compressed, CTRL reads 0 in
       the first clock after the release, and a frame configured without writing the byte of CTRL
       that holds ``REF_COMP`` runs uncompressed
     - ``top_front_refcomp_reset_apb``
   * - Q-channel requests between compressed frames accepted, no SRAM access and no AXI request
       while stopped, and the next frame filtering
     - ``top_front_refcomp_q``
   * - ``LA_MAX`` and ``WR_MAX`` at 1 and at 15 in compressed frames
     - ``top_front_refcomp_limits_1``, ``top_front_refcomp_limits_15``
   * - no enable of the encoder and decoder clock gates and no access of the length table in
       frames without ``REF_COMP`` or without ``TNR_EN``, no decoder enable in compressed frames
       that do not filter (after a format change and after a frame without ``TNR_EN``), activity of
       each in the frames that use it, and no SRAM access or enable in blanking
     - ``top_front_refcomp_power``
   * - a compressed frame that filters at a constant read latency of 1,000 clocks: no clock in
       which the decoder waits for a read beat with its clock gate enabled, once its last beat,
       entry and code have passed eight clocks before, and at least one such wait in the frame
     - ``top_front_comp_power``

Reference compression: random frames
====================================

These tests draw compressed frames of the front variant from the seed of their test line and run
them with the checks of the compression tests above. Every output beat is compared with the
bit-exact model, every stored row with the model's encoding, and the bytes read and written, the
order of the reads and writes of each row and the start of each row of a filtering frame after its
last read are checked. The testbench encodes the written codes once more with its own encoder of
the row format, which must give the lengths and raw starts of the model.

Frames are sent in groups of one to four. The registers of the next frame are written after each
start of frame, and the blanking after a frame is either 64 to 400 clocks, so that the next start
of frame commits while the frame still drains, or a whole line slot. Whether a frame filters is
decided by the test from interface "Filtering and reference validity", whose key includes
``REF_COMP``, and must agree with the model and with the frame's reads and BYPASS flags. After each
group ``STATUS.REF_VALID`` and the events are checked: FRAME_START and FRAME_DONE set, and no error
event, ``REF_FMT``, ``FRAME_BAD``, ``Q_DENY``, LINEAR or DUAL. The interrupt is enabled for these
events and must stay low throughout. At the end the counters of frames done, clamped values,
format errors, AXI errors, bad frames and overflows are checked, and no input beat may be lost.
The commit and demand tests send one frame at a time instead and read ``STATUS.REF_VALID`` after
every frame.

Each row of a frame has one kind of content: flat, a ramp, a slope that falls by one code every 6 to
40 pixels, grain of up to 48 codes, random codes, or saturated codes. The short and very-short
codes of the first four kinds are the long radiance over the ratios. The gain of a frame is fixed
at 256, so that its stored rows follow the scene, fixed at 0, so that its output is the decoded
reference itself, or drawn with K_MIN from 0 to 64 and K_MAX from 96 to 160. ``LA_MAX`` and
``WR_MAX`` are drawn from 0 to 15 for every frame. The memory timing of a group is drawn from read
and write latencies of 1 to 4, 50 to 1,000, 1,000, 1 to 2,000 and 1,500 to 4,000 (reads) or 2,000
to 5,000 (writes) clocks, AXI ready signals high in 30%, 90% or every clock, read beats offered in
40%, 95% or every clock, and the sink ready in 70%, 95% or every clock. In a third of the groups
of all but the Q-channel test, AWREADY and WREADY are held low for 100 to 1,500 clocks in every four
to eight times as many. The line slot is twice the time that this timing needs for a row with
LA_MAX + 1 reads and WR_MAX writes (four at most) in flight, and a group whose longest frame would
take more than 200,000 clocks runs with latencies of 1 to 4 clocks instead. A test fails when its
stimulus misses what it is there for.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - widths of 8, 16, 24 to 152, 136, 136 to 376, 1,000, 16 to 760, 1920 to 3832 and 3840
       pixels, the first group at 152 or less with seven rows in ten flat and the last at 1920 or
       more, with 3 or 4 rows above 1,024 pixels, 3 to 10 above 256 and 3 to 16 below; one frame in
       six triple, split dual or split triple, and a quiescence request after one group in six. Each
       seed must store a row of one beat, a row coded throughout, a row with a raw start and a frame
       whose rows differ in length
     - ``top_front_comp_random_rows_s1``, ``top_front_comp_random_rows_s2``
   * - dual, triple (STAGGER_VS from 1 to 8, RATIO_VS from RATIO to 256), split dual and split
       triple frames, with LFM on or off, and one frame in ten forced linear, drawn frame by frame
       while the frames filter, with 10 to 18 rows
     - ``top_front_comp_random_modes_s1``
   * - widths and rows as in the first row; ``REF_COMP`` inverted before a third of the frames,
       ``TNR_EN`` cleared in one frame in ten and a segment of the reference curve changed in one
       in twenty, with frames sent back to back; CTRL written with ``REF_COMP`` inverted after a
       third of the starts of frame and written back 1 to 200 clocks later, which must leave the
       next frame's format as it was. Each seed must change the format twice and filter in the new
       format in the frame after a change
     - ``top_front_comp_random_switch_s1``, ``top_front_comp_random_switch_s2``
   * - a quiescence request after each group with the tracker empty, accepted, with no AXI request
       and no SRAM access while stopped, and the next frame filtering; in every second group write
       responses after 1,000 to 2,000 clocks and a request right after the last output beat, which
       must be denied with ``Q_DENY``
     - ``top_front_comp_random_q_s1``
   * - rounds of three frames: one without ``TNR_EN``, one whose CTRL write with ``REF_COMP``
       inverted is aimed to complete one clock before, in or one clock after the clock of its
       commit (it must land within three clocks of it), and one written with the inverted format.
       The second frame takes the write only when it completes in a clock before the commit
       (interface "Configuration sets"), and the third frame filters only then. Both outcomes must
       occur
     - ``top_front_comp_random_commit_s1``
   * - flat rows of one beat at a width of 8 to 152 and 40 rows, ``LA_MAX`` and ``WR_MAX`` at 15,
       reads answered after 1 to 50 clocks and writes after 15,000 to 25,000, so that writes hold
       15 tracker entries and the head waits for a read that no look-ahead read could take. A read
       of a filtering frame must be granted with 15 entries taken, which only the demand read of
       interface "Flow control" of reference compression may do
     - ``top_front_comp_random_demand_s1``

Reference compression: memory interface
=======================================

These tests run compressed frames of the front variant one at a time, with the checks of the
compression tests above, and watch the AXI port of the master with a monitor of their own. Every
burst address request must be an INCR burst of 16-byte beats, 1 to 16 beats long, 256-byte aligned
and inside one 4 KB page, and every write burst must carry ``WLAST`` on its last beat and on no
other. After each frame the monitor compares the bursts, in order, with those that the model's row
lengths give: row r at ``REF_BASE + r x REF_STRIDE``, burst j 256 j bytes further on, 16 beats
except the last, which holds ``L(r) - 16 j``. The writes must match the frame's own rows, and the
reads of a filtering frame the rows of the frame before it, or a prefix of them when the frame stops
filtering. Bytes read and written are counted from the beats taken on R and W and must equal 16 x
the sum of L(r) over the rows that interface "Transfers" of reference compression names, as must
the memory model's counts. Every output beat is compared with the model, every stored row with the
model's encoding, and the events, counters, interrupt and ``STATUS.REF_VALID`` are read after the
frames.

The write room is checked on every output pixel that starts a block of 8. When it enters the
pipeline, the rows before it hold at least their lengths (a row whose blocks have all been charged
holds H(k) plus one beat for each block not yet packed, which is never less than L), its own row
holds at least the beat just charged, and at most the W beats accepted before the pixel's output
handshake have been given back, so::

    sum of L(r) over the rows before it + 1 - W beats accepted <= 64

Rows of random codes fill W/8 beats. The tests that need them fix k at 0, so that the stored rows
stay at W/8 beats and the output is the decoded reference itself. Flat rows take the even rows and
random rows the odd ones, because the merge reads only rows two apart, so the flat rows stay flat
(one beat at 152 pixels, six at 1,000, 19 at 3,840).

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - ``REF_BASE`` at the top of the 32-bit address space and ``REF_STRIDE`` at its smallest
       legal value: 1,000 x 10 at ``0xFFFF_B000`` and stride ``0x800`` (rows of 125 beats that end
       in a burst of 13, rows of 6), 1,024 x 6 at ``0xFFFF_D000`` and stride ``0x800`` (a full last
       row of 128 beats that ends on byte ``0xFFFF_FFFF``), and 3,840 x 4 at ``0xFFFF_8800`` and
       stride ``0x1E00`` (rows starting at offsets 0x800, 0x600, 0x400 and 0x200 of their pages,
       so that bursts end on a page boundary in mid-row), each written and then read while
       filtering. The last byte of the address space must be read and written
     - ``top_front_comp_axi_top_address``
   * - 4,094 rows of WIDTH 8 at ``REF_STRIDE`` 256, the smallest stride there is, with the last
       row at ``0xFFFF_FF00``, written and read back while filtering with latencies of 1 to 20
       clocks, so that every entry of the length table is written and read
     - ``top_front_comp_axi_top_rows``
   * - read latencies drawn from 1 to 3,000 clocks a burst, so that any burst can return before
       every earlier one still outstanding, and read beats offered in 30% of clocks, at
       ``LA_MAX`` 15 and ``WR_MAX`` 4, on rows of one beat and of 19 beats (152 wide) and of 19 and
       480 beats (3,840 wide). A burst must be seen to overtake at least two earlier ones at 152
       pixels, where the read buffer holds four bursts, and ten at 3,840, where the tracker limits
       the reads in flight, with more than 1,000 clocks without a beat inside read bursts
     - ``top_front_comp_axi_reorder``
   * - read error responses on the only burst of a one-beat row (``SLVERR``), on the last, 13-beat
       burst of a 125-beat row (``DECERR``) and on the first read that is granted with 15 bursts
       outstanding (``LA_MAX`` 1, ``WR_MAX`` 15, write responses after 60,000 clocks), which only
       the demand read may be. The faulty frame raises ``AXI_ERR``, counts one read error, ends
       with ``FRAME_DONE``, raises the interrupt, keeps ``REF_VALID`` and raises neither
       ``REF_FMT`` nor ``FRAME_BAD``, and it requests no read after the response. The memory
       model's error data in place of the one-beat row would need more than one beat, so a decoder
       that took it would find a format error. The next frame filters against the faulty frame's
       complete rows
     - ``top_front_comp_axi_read_error_one_beat``, ``top_front_comp_axi_read_error_full_last``,
       ``top_front_comp_axi_read_error_demand``
   * - a write error response on the 13-beat last burst of a 125-beat row of a filtering frame:
       ``AXI_ERR``, one write error, ``REF_VALID`` cleared and every row still written. The next
       frame does not filter and the one after it does
     - ``top_front_comp_axi_write_error_short_last``
   * - a write error response on the 13-beat last burst of the last row, answered 3,000 clocks
       after its last W beat and so after the frame's last output beat: every pixel filtered,
       ``AXI_ERR``, one write error and ``REF_VALID`` cleared at the frame's end. The next frame
       does not filter
     - ``top_front_comp_axi_write_error_after_output``
   * - rows of 11 to 27 beats at 2,048 pixels with ``AWREADY`` and ``WREADY`` held low for 30,000
       clocks and every AXI ready signal and the sink held low for 2,000 clocks in every 40,000,
       and the sink otherwise ready in 70% of clocks. No input beat may be lost and the frames must
       end. The output must go on by more than 1,024 pixels within one hold, where a head that gave
       no charge back would stop after 64 blocks, and the room bound above must reach 48 beats
     - ``top_front_comp_axi_hold``

The memory model holds AWREADY and WREADY together and every ready signal together, so neither W
alone (with AW accepted) nor AR alone is held in these tests. Its error response covers every beat
of one read burst and one write burst a frame, so an error on a single beat of a burst and errors on
several bursts of a frame are not tested here. It returns each read burst whole, so the beats of
bursts of different IDs are never interleaved.

Reference compression: configuration changes and bad frames
============================================================

These tests run compressed frames of the front variant while the configuration changes between
frames and while frames fall back or turn bad. Every frame is checked as in the tests above: its
output against the bit-exact model, its stored rows against the model's encoding, and its reads
and writes against the stored table. The bytes that a frame writes are also taken from the
testbench's own encoder of the row format, 16 x sum of L(r) over the rows it sent, and those of a
frame that filters from the same encoder over the rows of the frame before it. A frame without
``TNR_EN`` must move no byte on the bus. Whether a frame filters is given by each test from
interface "Filtering and reference validity" and must agree with the model, with the BYPASS flags
and with the reads. ``STATUS.REF_VALID`` is read after every frame run on its own and after every
group of frames sent back to back, and the events and counters of each case are read after it.

Frames sent back to back have the registers of the next frame written after the start of frame
before it, so that the writes land while that frame runs, and a blanking of 64 or 200 clocks, so
that the next start of frame commits while the frame before still drains. In the geometry test the
pending ``CTRL``, ``WIDTH``, ``HEIGHT``, ``REF_BASE`` and ``REF_STRIDE`` are first written to other
values, with ``REF_COMP`` and ``TNR_EN`` inverted, and then to the next frame's values.

A frame turns bad in a way that the test sets up so that the case is certain, and the test fails
when its stimulus misses the case: the frame must still be in the pipeline (or must have ended,
for the extra row in blanking), must have written rows before the fault, or must have reads
outstanding at it. Where the bad frame's output stops depends on timing, so the output check takes
whole rows or a row completed with fill, and the stored rows and the frames-done count follow what
was sent. An extra row that arrives after the frame's last output beat but before its last write
response makes the frame bad, because the frame has not ended, and the frame, whose end-of-frame
marker was sent, must still raise FRAME_DONE and be counted as done (interface "Bad frames").

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - ``HEIGHT`` raised and lowered (12, 16, 7 rows) and ``WIDTH`` raised (256 to 320), then
       ``REF_BASE`` and ``REF_STRIDE`` moved and moved back to the key of two frames before, each
       change followed by a frame that does not filter and one that filters, frames back to back
       with decoy values in mid-frame
     - ``top_front_comp_cfg_geometry``
   * - ``TNR_EN`` cleared for one frame, with ``REF_COMP`` set and once with it clear: no access,
       BYPASS on every pixel and ``REF_VALID`` clear after it, the next frame writes and reads
       nothing, the one after filters
     - ``top_front_comp_cfg_tnr_toggle``
   * - compressed triple, split dual and split triple frames, and frames that fall back while they
       filter: dual to linear, triple to dual, split triple to split dual and split dual to linear,
       with their ``LINEAR`` or ``DUAL`` event, no order error, ``REF_VALID`` set, and the next
       frame filtering against them
     - ``top_front_comp_cfg_fallback``
   * - an early start of frame cutting a filtering frame (``SOF_ERR``, ``FRAME_BAD``, the rows sent
       stored, the next frame not filtering); an extra row in blanking after the frame has ended
       (``SOF_ERR`` only, ``REF_VALID`` set, the next frame filtering); an extra row right after the
       last line and one after the last output beat with write responses outstanding (bad,
       ``REF_VALID`` clear)
     - ``top_front_comp_cfg_bad_sof``
   * - the last short line lost with ``LINE_GAP_MAX`` set (``GAP_ERR``, the rows sent stored), and
       a line of exposure id 3 before the first output row while the frame's first reads are
       outstanding (``ORDER_ERR``, nothing sent or written, the read data dropped), each followed
       by a frame that does not filter and one that filters
     - ``top_front_comp_cfg_bad_lost``
   * - ``SHADOW.HOLD`` set while the pending set holds another geometry with ``REF_COMP`` and
       ``TNR_EN`` clear: the held frames filter in the compressed format and raise FRAME_START, and
       after the release the new set does not filter in its first frame
     - ``top_front_comp_cfg_hold``
   * - frames of 4,094 rows, 16 pixels wide, after a frame of 100 rows and before one, so that every
       entry of the length table is written and read back, with rows of both lengths
     - ``top_front_comp_cfg_tall``
   * - while a filtering frame still sends its last rows, a one-line frame dropped whole by the start
       of frame after it (``OVERFLOW``, ``FRAME_BAD``, ``SOF_ERR``), and a frame committed with
       ``ENABLE`` 0: the draining frame ends good but leaves ``REF_VALID`` clear, so the next frame,
       whose key is the same, does not filter
     - ``top_front_comp_cfg_drain``
   * - noisy rows of 640 pixels with ``AWREADY`` and ``WREADY`` held low, so that the head waits for
       write room inside a row, then an early start of frame: fill from a pixel inside the row,
       written once the channel is released, and the stored rows exact
     - ``top_front_comp_cfg_bad_stall``

The Q-channel between compressed frames is tested by ``top_front_refcomp_q`` and
``top_front_comp_random_q_s1`` above, and this group adds no test of its own.

Motion compensation
===================

These tests run frames of the front variant with ``CTRL.MC`` set against the bit-exact model, which
follows interface "Motion compensation (front)". The model keeps ``BUF`` with the reference
validity and fixes each frame's read and write buffer at its entry. It filters pixel (x, y) against
the read buffer's code at (x + 2 DX, y + 2 DY) where that position lies in the frame and passes the
other pixels with BYPASS, and it holds the contents of both buffers, with the length-table bank of
each in compressed frames. Its read bytes and bursts per row follow interface "Traffic". The tests
translate the scene by each frame's vector, so that the filter smooths it.

The AXI memory model takes the buffers and the window of every frame from the test. It flags a
write outside the write buffer, a read outside the read buffer's needed rows (and, uncompressed,
its bursts b0 to b1), a read out of raster order within the window and a burst read twice. After
every frame the test compares the output with the model, the codes or compressed rows written, the
bursts read of each reference row and the bytes read and written, then reads ``STATUS.REF_VALID``
and ``STATUS.BUF`` and compares both buffers in memory with the model. A buffer that the model
holds no frame in must hold no written word. Back-to-back runs take an image of memory in the
clock in which the first request of the next frame arrives, when the frame's last write response
has been taken and no write of the next frame has landed, and compare both buffers of each image
with the model after that frame, so a buffer is checked before a later frame overwrites it.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - registers, the vector clamp (front only, frames with ``MC`` and ``TNR_EN``, each field one
       count, ``ENABLE`` not needed, split frames included), ``BUF`` and the buffers of each frame
       through bad, disabled and TNR_EN-clear frames, ``REF_BASE_B`` in the key, the window at its
       edges and empty in each direction, the traffic table (28 bursts a row at W = 3840 and
       DX = 128 uncompressed, 30 compressed with random codes), the displaced filter against
       hand-picked pixels, and both buffers with their banks
     - ``model_mc``
   * - the memory model's checks against a scripted AXI master: the first frame writing buffer 1
       only, reads of a window with writes of the other buffer before and between them, a burst
       left of the window and a row below it, two bursts swapped, a burst read twice, a frame in
       place on buffer 1, an empty window, and a compressed frame reading rows 2 to 5 whole, each
       raising exactly its errors and reading the model's bytes
     - ``axi_mem_mc``
   * - six frames with ``MC`` clear, then the same six with ``MC`` set and a zero vector in other
       buffers (TNR_EN cleared in one): the same output, bytes and bursts read and written, frame by
       frame, 384 pixels wide, and 1000 wide compressed
     - ``top_front_mc_zero``, ``top_front_mc_zero_comp``
   * - ``MC`` switched on and off over eight frames, with a vector also in the frames without
       ``MC``: every frame after the first filters, ``BUF`` toggles only with ``MC``
     - ``top_front_mc_zero_alternate``, ``top_front_mc_zero_alternate_comp``
   * - a new vector in every frame: zero, one step of each sign on both axes, the four corners
       (DX of 128 and -128 with DY of 32 and -32), and a vector that leaves no overlap, at
       256 x 16 back to back, 3840 x 8, 384 x 72 (where the corners leave a window) and 1000 x 24
       (where the window edges cut bursts), also back to back at 1000 uncompressed. At 384 x 72 no
       vector in range leaves the frame without overlap
     - ``top_front_mc_signs``, ``top_front_mc_signs_comp``, ``top_front_mc_width_3840``,
       ``top_front_mc_width_3840_comp``, ``top_front_mc_width_384``,
       ``top_front_mc_width_384_comp``, ``top_front_mc_width_1000``,
       ``top_front_mc_width_1000_comp``, ``top_front_mc_width_1000_sequence``
   * - windows empty in columns (DX of 128 and -128 at W = 256) and in rows (DY of 8 and -8 at
       H = 16): no read, every pixel its own value with BYPASS, the reference written, and the next
       frame filtering against it
     - ``top_front_mc_no_overlap``, ``top_front_mc_no_overlap_comp``
   * - ``MC_VEC`` beyond its range in each direction with ``MC`` and ``TNR_EN`` (200, -40 and -129,
       33): the clamped vector filters, ``CFG_ERR`` and counter 14 at two a frame, ``MC_VEC``
       reading back as written; no clamp and no ``CFG_ERR`` with ``TNR_EN`` clear or ``MC`` clear
     - ``top_front_mc_limits``
   * - a demand read in the reserved tracker entry: 128 x 24 with DX 2 and DY 1, ``LA_MAX`` 1,
       ``WR_MAX`` 15 and write responses after 60,000 clocks, so that 15 writes hold every other
       entry; the filtering frame must have reads that take the last free entry, and output, both
       buffers and traffic equal the model
     - ``top_front_mc_demand_reserved``, ``top_front_mc_demand_reserved_comp``
   * - ``REF_BASE_B`` changed with ``MC`` set and with ``MC`` clear and ``BUF`` at 1: one frame
       without filtering, then filtering again; frames with ``MC`` clear in place on each buffer
     - ``top_front_mc_base_b``, ``top_front_mc_base_b_comp``
   * - the first frame with ``MC`` after the start and after a core reset in blanking with ``BUF``
       at 1: no filtering, buffer 1 written, ``BUF`` 1; a frame with ``TNR_EN`` clear keeps ``BUF``
     - ``top_front_mc_first``, ``top_front_mc_first_comp``
   * - throughput target with ``MC`` set at 3840 wide, STAGGER 32, read and write latency uniform in
       50 to 1,000 clocks and sink ready 95%, over three frames of 40 + 2 abs(DY) rows (40 rows with
       a reference position), the first of which does not filter: no ready clock without a pixel
       inside an output row and no input beat lost. Uncompressed at the four corner vectors, at
       DX 3 DY -1 and at a zero vector, and compressed at DX 128 DY 32, DX -128 DY -32 and a zero
       vector, on the moving noisy scene and on random codes
     - ``top_front_mc_throughput_pp``, ``top_front_mc_throughput_mm``,
       ``top_front_mc_throughput_pm``, ``top_front_mc_throughput_mp``,
       ``top_front_mc_throughput_small``, ``top_front_mc_throughput_zero``,
       ``top_front_mc_comp_throughput_pp``, ``top_front_mc_comp_throughput_mm``,
       ``top_front_mc_comp_throughput_zero``, ``top_front_mc_comp_random_pp``,
       ``top_front_mc_comp_random_mm``, ``top_front_mc_comp_random_zero``
   * - denoising: 16 frames of 1920 x 64 of the scene generator's noisy scene moved by DX 3, DY -1
       every frame, with that vector in ``MC_VEC`` and ``K_MIN`` = ``K_MAX`` = 64 (k = 1/4). The
       standard deviation of output minus clean merge of the last frame, over rows 30 to 63 and
       columns 0 to 1829 (the pixels whose 15 earlier reference positions lie inside the frame),
       divided by that of the first frame at the same scene points, must lie within 10% of
       sqrt(k / (2 - k)) = 0.378. The same frames with ``MC`` clear print their residual and must
       miss 1.1 times that bound. The double-precision model gives 0.379 with ``MC`` and 8.21
       without
     - ``top_front_mc_denoise``, ``top_front_mc_denoise_off``
   * - power over ten frames of 256 x 12: the vector logic (its load enable, bound as
       ``u_vector_mon``) never enabled in frames without ``MC`` or ``TNR_EN`` and enabled in
       filtering frames with both; the second length-table bank neither accessed nor awake in
       frames that do not use buffer 1 (uncompressed frames, ``TNR_EN`` clear, and compressed
       frames that read and write buffer 0) and accessed in compressed frames that write or read
       it, with ``MC`` set and clear; no decoder enable in a compressed frame with DX 128, whose
       window is empty; and no SRAM access, awake SRAM or enable of the filter's and the DMA's
       clock gates in blanking
     - ``top_front_mc_power``
   * - frames of 256 x 16 with ``MC`` one at a time: one frame with ``TNR_EN`` clear (no access,
       ``BUF`` kept, the next frame writing without filtering), one committed with ``ENABLE`` 0
       (``BUF`` kept, ``REF_VALID`` clear), two frames under ``SHADOW.HOLD`` that reuse the held
       vector while the pending set has ``MC`` clear and another vector, then forced linear, triple,
       split dual and split triple frames, each filtering against the displaced reference and
       toggling ``BUF``, and a change of ``REF_BASE_B`` costing one frame. ``MC_VEC`` and ``CTRL``
       read back the pending set under ``SHADOW.HOLD``, and no value is clamped
     - ``top_front_mc_modes``, ``top_front_mc_modes_comp``
   * - eight frames of 256 x 12 back to back, uncompressed, with ``MC`` set and clear and one with
       ``TNR_EN`` clear, sink always ready. The last output beat of each frame is held until the next
       start of frame has been taken and the frame's write responses have returned, and is then let
       go in a chosen clock e. ``STATUS`` is read back to back and exactly in clock e + 2, where
       ``HEAD_ACTIVE`` rises for the next frame, and in e - 1 (in s + 4 for the first frame, which
       starts from blanking). Every read must show the ``BUF`` of the last frame whose rise came at
       or before it, and the read at the rise ``HEAD_ACTIVE`` set
     - ``top_front_mc_status``
   * - the companion variant with ``CTRL.MC`` and ``TNR_EN`` set, ``MC_VEC`` at DX 200 and DY -40
       and ``REF_BASE_B`` not 0: three frames equal at the port to the same frames with ``MC``
       clear and to the model, ``STATUS.BUF`` 0 in every read during and after them, no
       ``CFG_ERR``, counter 14 at 0, and ``MC_VEC`` and ``CTRL`` reading back as written
     - ``top_comp_mc_ignored``

The proofs ``refdma mc_progress`` and ``refdma mc_comp_progress`` of ``make formal`` run the
whole reference DMA with ``MC`` and a free vector at small sizes, uncompressed and compressed. They
check that every read lies in the buffer named by ``BUF`` at the frame start and every write of a
frame with ``MC`` in the other one, that look-ups and writes of the length table go to the banks
of those buffers, that exactly the pixels with a reference position are filtered, that only the
needed rows are read, in order and at most two rows ahead of the head, and that the demand read
keeps the reserved tracker entry and its bound. ``refdma mc_cover`` and ``refdma mc_comp_cover``
show frames with each sign of DX and DY reaching their last pixel (uncompressed) or a filtered
pixel (compressed), an empty window and a demand read. The same properties, except the bound of
the demand read, run in simulation as assertions bound into the reference DMA.

The rule of interface "Motion compensation (front)", section "Head and demand read", that the first
pixel of a frame with ``MC`` enters no earlier than five clocks after the frame enters the pipeline
has no test, because no port shows the clock in which a pixel enters. The frame's entry can be
read in ``STATUS``, but the specification gives no latency from the head to ``m_axis``, and the
output FIFO and ``TREADY`` lie between them. A pixel with a reference position waits for its burst,
which at the read latencies of these tests (50 clocks or more) returns well after the five clocks,
and a pixel without one carries BYPASS whenever it enters, so neither the output nor the traffic
would change if the head took the first pixel earlier.

.. list-table::
   :header-rows: 1

   * - cover point
     - observes
     - test
   * - ``mc_dx_negative``, ``mc_dx_positive``, ``mc_dy_negative``, ``mc_dy_positive``
     - a frame entering the pipeline with ``MC`` and a field of its vector of each sign
     - ``top_front_mc_signs``
   * - ``mc_dx_min``, ``mc_dx_max``, ``mc_dy_min``, ``mc_dy_max``
     - a frame entering the pipeline with ``MC`` and a field of its vector at a limit
     - ``top_front_mc_limits``
   * - ``mc_buf_to_1``, ``mc_buf_to_0``
     - ``BUF`` toggling in each direction
     - ``top_front_mc_zero``
   * - ``mc_turned_on``, ``mc_turned_off``
     - a frame with ``MC`` after one without, and the reverse
     - ``top_front_mc_zero``
   * - ``mc_outside_left``, ``mc_outside_right``, ``mc_outside_top``, ``mc_outside_bottom``
     - a pixel of a filtering frame without a reference position for each reason
     - ``top_front_mc_signs``
   * - ``mc_window_empty``
     - a filtering frame whose window is empty
     - ``top_front_mc_no_overlap``
   * - ``mc_skip_row_start``, ``mc_skip_row_end``
     - a read of an uncompressed frame whose window leaves out the first burst of each row (b0 above
       0) or the last one (b1 below the last burst)
     - ``top_front_mc_raw_rows``
   * - ``mc_burst_cut``
     - a read of an uncompressed frame whose window edge cuts a burst
     - ``top_front_mc_width_1000``
   * - ``mc_drop_row_start``, ``mc_drop_row_end``
     - the decoder dropping codes at the start of a row (DX above 0) and at its end (DX below 0) in
       a filtering compressed frame
     - ``top_front_mc_signs``
   * - ``mc_bank_1_read``, ``mc_bank_1_write``
     - a look-up and a write of an entry of table bank 1
     - ``top_front_mc_signs``
   * - ``mc_demand_reserved``
     - a demand read of a frame with ``MC`` granted the last free tracker entry
     - ``top_front_mc_demand_reserved``
   * - ``mc_reset_buf_1``
     - a core reset while ``BUF`` is 1
     - ``top_front_mc_reset_core``

These points are in ``dv/tb/msa_cover.sv``, and the coverage set runs the MC tests that hit them.

Motion compensation: review rows, errors and modes
==================================================

These tests run frames of the front variant with ``CTRL.MC`` set against the bit-exact model, which
follows interface "Motion compensation (front)". A reference monitor of the testbench gives every
AXI request to the frame that makes it, and for each frame compares with the model the bursts read
of every row of its read buffer, the rows written to its write buffer with their lengths, the bytes
moved, the raster order of reads and of writes, the ``LA_MAX`` and ``WR_MAX`` limits, and that the
frame's first request comes after the last response of the frame before. After every frame both
buffers in memory are compared with the model's two buffers, and ``STATUS.BUF`` and
``STATUS.REF_VALID`` with its reference state. In every test of the front variant the memory model
flags a read whose bytes overlap a write burst that has been accepted and has no response yet,
except where a test line switches that check off with ``+read_over_write_allowed``. Frames are 256
to 1,024 pixels wide and 12 to 28 rows high unless a case says otherwise, and every case runs
uncompressed and compressed unless it names one format.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - the memory model's check of reads over outstanding writes against a scripted AXI master: a
       read of the last beat of a burst whose response has not come, a read of a burst whose data
       has not come, reads that end just before and start just after a burst, a read after the
       response, and the check switched off, each raising exactly its errors
     - ``axi_mem_overlap``
   * - six frames back to back with a blanking of 64 clocks, every start of frame arriving while the
       frame before still sends output or waits for write responses: DY from 0 to +10, then
       (+6, +3), (-6, -3) and (+5, -4), output, both buffers and the traffic of each frame equal to
       the model (design review row 36)
     - ``top_front_mc_vector_change``, ``top_front_mc_vector_change_comp``
   * - 64 rows with DY of +30, a blanking of 8 clocks and write latency of 500 to 1,000 clocks,
       three frames in place and then three with ``MC``, so that each frame with ``MC`` reads first
       the rows that the frame before wrote last (design review row 37)
     - ``top_front_mc_entry_order``, ``top_front_mc_entry_order_comp``
   * - random codes at 3840 x 6 with k fixed at 0, DX of +128, -128 and +128: every needed row read
       in the model's bursts, 28 uncompressed and 30 compressed, and no row read with more than
       W / 8 beats (design review row 38)
     - ``top_front_mc_raw_rows``, ``top_front_mc_raw_rows_comp``
   * - a read error and a write error in a frame with ``MC``: ``AXI_ERR`` and its counter, the first
       BYPASS pixel with a reference position no earlier than the output at the response and, for
       a read error, no later than the first pixel whose reference lies in the failed burst, no
       read requested after the response, ``BUF`` toggled, and the next frame reading the buffer
       that the faulty frame wrote (filtering after a read error, not after a write error)
     - ``top_front_mc_read_error``, ``top_front_mc_read_error_comp``, ``top_front_mc_write_error``,
       ``top_front_mc_write_error_comp``
   * - a width field above 16 in a coded block of the codes dropped at the end of the last needed
       row (DX of -8): ``REF_FMT`` counted once and seen in ``EVENT`` no later than ``FRAME_DONE``,
       read back without a break from the last output beat, no BYPASS before the head reaches two
       rows ahead of the faulty row, and the next two frames filtering (compressed only)
     - ``top_front_mc_format_error``
   * - a frame with ``MC`` made bad by a lost line while the sink holds the output inside a row:
       ``ORDER_ERR``, fill from a pixel inside a row, the rows sent stored with fill codes,
       ``REF_VALID`` clear, the next frame writing without filtering and the one after filtering
     - ``top_front_mc_bad_mid_row``, ``top_front_mc_bad_mid_row_comp``
   * - a core reset with two or more bursts outstanding in a frame that set ``BUF``: ``STATUS``
       read in the first clock after the release with ``BUF`` and ``REF_VALID`` 0, the next frame
       reading nothing and writing buffer 1, the one after filtering against it
     - ``top_front_mc_reset_core``, ``top_front_mc_reset_core_comp``
   * - ``presetn`` pulsed while a frame with ``MC`` filters: the frame keeps its vector and buffers,
       ``BUF`` unchanged, ``CTRL`` read in the first clock after the release as 0 and ``MC_VEC`` and
       ``REF_BASE_B`` as 0, the next frame dropped with ``ENABLE`` 0 and ``REF_VALID`` clear
       (uncompressed only)
     - ``top_front_mc_reset_apb``
   * - two Q-channel requests between frames with ``MC``: accepted, no access while stopped,
       ``BUF`` and ``REF_VALID`` the same after the wake-up, the next frame filtering against the
       buffer and table bank written before the request
     - ``top_front_mc_q``, ``top_front_mc_q_comp``
   * - ``LA_MAX`` and ``WR_MAX`` at 1 and at 15 with vectors of both signs and write latency of
       500 to 2,000 clocks: outstanding reads and writes within the limits, no write in the last free
       tracker entry, and every frame as the model gives it
     - ``top_front_mc_dma_limits_1``, ``top_front_mc_dma_limits_15``,
       ``top_front_mc_dma_limits_1_comp``, ``top_front_mc_dma_limits_15_comp``
   * - ``REF_BASE_B`` four rows after ``REF_BASE``, so that the buffers share all but four rows,
       over five frames with changing vectors: every frame ends with its whole output and
       ``FRAME_DONE``, and ``STATUS`` reads blanking after it. Output values, stored rows and format
       errors are not checked, and the check of reads over outstanding writes is off.
     - ``top_front_mc_overlap``, ``top_front_mc_overlap_comp``

Cover points
============

The cover points are ``cover property`` statements in ``dv/tb/msa_cover.sv``. The module
``msa_cover``, which the top-level testbench instantiates, reads the design's state by
hierarchical reference. The points of the line order, the clip weights and the short weight sit in
modules bound by name to ``msa_stagger_order``, ``msa_sat`` and ``msa_blend`` and read only their
ports, and those of split frames' modes, fallbacks, lost lines and status sit in a module bound to
``msa_ctrl``. The stage-2 terms (m2, w2, the flags and the floors) are at no port of the merge units, so
those points read the terms that the testbench computes for the pixel of each accepted output beat.
The testbench drives them only when the beat carries the value it computed, and the frame is also
compared with the model. Each
point stands on its own source line, because Verilator merges the counts of one line. At the end of
a run every point prints its count (``cover NAME COUNT``), since the simulator reports no cover
statistics of its own, and ``make coverage`` reads the same points from Verilator's data. Points of
the temporal filter, the DMA and the reference encoder exist only in the front build, and those of
the output encoder only in the companion build. Every point must be hit by the coverage set
(``dv/coverage/tests.txt``), and ``make coverage`` fails on a point whose count is zero.

.. list-table::
   :header-rows: 1

   * - cover point
     - observes
     - test
   * - ``stagger_1``, ``stagger_17``, ``stagger_32``
     - short row 0 taken as a legal line at STAGGER 1, 17 and 32
     - ``top_*_pairing`` (1 and 32), ``top_*_stagger_change`` (all three)
   * - ``ratio_1``, ``ratio_256``
     - a merging pixel normalized with a committed RATIO of 0x0080 and 0x8000
     - ``top_*_ratio_edges``
   * - ``stagger_vs_1``, ``stagger_vs_8``, ``delay_32``
     - very-short row 0 of a triple frame at STAGGER_VS 1 and 8, and at STAGGER + STAGGER_VS = 32
     - ``top_*_triple_cover``, ``top_*_triple_pairing``, ``top_*_triple_stagger_vs``
   * - ``ratio_vs_at_ratio``, ``ratio_vs_256``
     - a triple pixel with RATIO_VS equal to RATIO and equal to 0x8000
     - ``top_*_triple_cover``
   * - ``short_clip_below``, ``short_clip_ramp``, ``short_clip_above``
     - c2 of a triple pixel at 0, inside the ramp and at 256
     - ``top_*_triple_cover``
   * - ``stage2_motion_0``, ``stage2_motion_63``
     - m2 of 0 (where w1 is not 0) and 63 at the output
     - ``top_*_triple_cover``
   * - ``stage2_weight_0``, ``stage2_weight_full``
     - w2 of 0 (where w1 is not 0) and 256 at the output
     - ``top_*_triple_cover``
   * - ``flicker_in_blend``, ``flicker_stage1``, ``flicker_stage2``
     - the stage-1 flag at the input of ``msa_blend``, and the flag of each stage at the output
     - ``top_*_triple_cover``
   * - ``floor_stage1``, ``floor_stage2``
     - the clip floor of each stage raising its input (Sn below CLIP_HI, VSn below F2)
     - ``top_*_triple_cover``
   * - ``dual_fallback``
     - a triple frame falling back to dual
     - ``top_*_triple_err_fallback``
   * - ``order_exposure_3``
     - an order error on a line with exposure id 3
     - ``top_*_triple_id3``
   * - ``triple_lost_in_head``, ``triple_lost_in_middle``, ``triple_lost_in_short_tail``,
       ``triple_lost_in_vshort_tail``
     - an order error in the long-only head, in the interleaved middle and in the tail of short and
       very-short lines, and a line-gap error in the very-short-only tail of a triple frame, each
       placed by the line starts of each exposure since the start of frame
     - ``top_*_triple_drop_head``, ``top_*_triple_drop_mid``, ``top_*_triple_drop_tail``,
       ``top_*_triple_drop_vs_tail``
   * - ``lbuf_vshort_ecc_single``, ``lbuf_vshort_ecc_double``
     - a single and a double error injected into a very-short line buffer word
       (``inject_ack_vs_single`` and ``inject_ack_vs_double`` of ``msa_lbuf``)
     - ``top_*_triple_ecc_lbuf``
   * - ``dec_segment_0`` to ``dec_segment_15``
     - the segment chosen by the long centre-row decoder with a table of 16 segments
     - ``top_*_cover_pwl``
   * - ``dec_code_0``, ``dec_code_4095``
     - codes 0 and 4095 entering that decoder
     - ``top_*_cover_pwl``
   * - ``enc_segment_0`` to ``enc_segment_15``
     - the segment chosen by the companion output encoder with a table of 16 segments
     - ``top_comp_cover_pwl``
   * - ``enc_code_0``, ``enc_code_4095``
     - output codes 0 and 4095 of the companion encoder
     - ``top_comp_cover_pwl``
   * - ``ref_segment_0`` to ``ref_segment_15``
     - the segment chosen by the reference encoder with a table of 16 segments
     - ``top_front_cover_pwl``
   * - ``clip_below``, ``clip_ramp``, ``clip_above``
     - a clip weight c of 0, inside the ramp, and 256
     - ``top_*_basic``
   * - ``clip_border_top``, ``clip_border_bottom``, ``clip_border_left``, ``clip_border_right``
     - a pixel in the first or last row or column with c = 256 from a neighbour, while its own long value is below T_hi
     - ``top_*_basic``
   * - ``motion_0``, ``motion_63``
     - motion confidence 0 and 63 of a merging pixel with MOTION set
     - ``top_*_basic``
   * - ``weight_0``, ``weight_full``
     - short weight 0 and 256 of a merging pixel
     - ``top_*_basic``
   * - ``line_truncated``, ``line_over_long``
     - the TRUNC_LINE and LONG_LINE events
     - ``top_*_line_length``
   * - ``line_missing_tail``
     - a line-gap error after a short line was lost in the tail
     - ``top_*_drop_short_tail``
   * - ``line_missing_at_sof``
     - a start of frame before the frame had all its lines
     - ``top_*_line_length``
   * - ``line_extra``
     - a line after the frame was complete
     - ``top_*_order_faults``
   * - ``order_short_for_long``, ``order_long_for_short``
     - an order error on a short line where a long line was due, and the reverse
     - ``top_*_line_length``
   * - ``overflow``
     - the OVERFLOW event
     - ``top_*_overflow``
   * - ``stagger_ecc_single``, ``stagger_ecc_double``
     - a corrected and an uncorrectable word read from the stagger buffer
     - ``top_*_ecc``
   * - ``lbuf_long_ecc_single``, ``lbuf_long_ecc_double``
     - a corrected and an uncorrectable word read from the long half of the line buffers
     - ``top_*_ecc``
   * - ``lbuf_short_ecc_single``
     - a corrected word read from the short half of the line buffers
     - ``top_*_cover_ecc_short``
   * - ``out_fifo_full``
     - the output FIFO full while TREADY is low
     - ``top_*_overflow``
   * - ``q_accept``, ``q_deny``, ``q_exit``
     - QACCEPTn falling, a denied request, and QREQn rising while stopped
     - ``top_*_q_apb_deny``
   * - ``q_wake``
     - QACTIVE high while stopped
     - ``top_*_q_apb_wake``
   * - ``reset_core_mid_frame``, ``reset_apb_mid_frame``
     - ARESETn or PRESETn falling while an input frame or the head is active
     - ``top_*_reset_stats`` (core), ``top_*_reset_apb``
   * - ``reset_core_stats_read``
     - ARESETn falling while a statistics window read waits
     - ``top_*_reset_stats``
   * - ``axi_read_error``, ``axi_write_error``
     - an AXI read error and a write error response
     - ``top_front_tnr_read_error_last``, ``top_front_tnr_write_error``
   * - ``axi_read_error_row_end``
     - an error beat of a read burst that was requested as the last burst of its row
     - ``top_front_tnr_read_error_last``
   * - ``tracker_full_demand``
     - a demand read granted the last free tracker entry, so that all 16 are busy
     - ``top_front_tnr_limits_demand_narrow``
   * - ``la_max_reached``, ``wr_max_reached``
     - a look-ahead read or a write held back by LA_MAX or WR_MAX (above 1) while the buffer has room
     - ``top_front_tnr_limits_4``
   * - ``read_out_of_order``
     - the last beat of a read burst that is not the oldest outstanding read
     - ``top_front_tnr_multi_natural``
   * - ``read_page_end``, ``write_page_end``
     - a read or write burst that ends exactly at a 4 KB boundary
     - ``top_front_tnr_bad_mid_row``
   * - ``read_short_burst``, ``write_short_burst``
     - a read or write burst of fewer than 16 beats, the last of a row
     - ``top_front_tnr_read_error_last``
   * - ``frame_end_writes_outstanding``
     - the last output beat of a frame taken while write bursts are outstanding
     - ``top_front_tnr_multi_natural``
   * - ``ref_dec_width_0`` to ``ref_dec_width_16``
     - a coded block of width 0 to 16 starting in the field extractor of the reference decoder
     - ``top_front_comp_order`` (0 and 6 to 16), ``top_front_comp_reset`` (11 to 14),
       ``top_front_comp_widths`` (0 to 5)
   * - ``ref_enc_width_0`` to ``ref_enc_width_16``
     - a coded block of width 0 to 16 packed by the reference encoder
     - ``top_front_comp_order``, ``top_front_comp_equal`` (0 and 6 to 16), ``top_front_comp_widths``
       (0 to 5)
   * - ``ref_raw_start_0_written``, ``ref_raw_start_mid_written``, ``ref_raw_start_none_written``
     - a length table entry written with a raw start of 0, between 0 and B, and of B
     - ``top_front_comp_equal``, ``top_front_comp_order``
   * - ``ref_raw_start_0_read``, ``ref_raw_start_mid_read``, ``ref_raw_start_none_read``
     - the same raw starts in an entry that the decoder takes at a row start
     - ``top_front_comp_order`` (all three), the compressed tests of the set (B)
   * - ``ref_row_beats_1_written``, ``ref_row_beats_full_written``, ``ref_row_beats_1_read``,
       ``ref_row_beats_full_read``
     - an entry written or taken by the decoder with a length of 1 beat and of B beats, in a frame
       of more than one block per row
     - ``top_front_comp_order`` (B beats, both), ``top_front_comp_equal`` (B beats, written),
       ``top_front_comp_one_beat`` (1 beat, both)
   * - ``ref_comp_read_short_last``, ``ref_comp_write_short_last``
     - a read or write burst of fewer than 16 beats in a compressed frame that does not start its
       row, so the last of a row of more than 16 beats whose length is not a multiple of 16
     - ``top_front_comp_equal``, ``top_front_comp_order``, ``top_front_refcomp_read_error_last``
       and the other compressed tests of the set
   * - ``ref_row_wait``
     - the head held by ``row_wait`` at the first pixel of a row while it has a pixel to issue
     - ``top_front_comp_equal``, ``top_front_comp_order``, ``top_front_comp_reset``
   * - ``ref_comp_demand_reserved``
     - a demand read of a compressed frame granted the last free tracker entry
     - ``top_front_comp_demand_reserved``
   * - ``ref_format_error``
     - the REF_FMT event
     - ``top_front_refcomp_format_width``, ``top_front_refcomp_format_long``,
       ``top_front_refcomp_format_short``
   * - ``ref_format_width``, ``ref_format_long``, ``ref_format_short``
     - the decoder check that found a format error: a width field above 16, a row that needs more
       beats than its length, and a row that leaves a whole beat unused
     - ``top_front_refcomp_format_width``, ``top_front_refcomp_format_long``,
       ``top_front_refcomp_format_short``
   * - ``ref_comp_set``, ``ref_comp_cleared``
     - a frame with TNR_EN entering the pipeline with REF_COMP set after a frame that left a valid
       uncompressed reference, and with REF_COMP clear after a compressed one
     - ``top_front_refcomp_mode_change`` (both), ``top_front_comp_equal`` (set)
   * - ``split_dual_run``, ``split_triple_run``
     - a merging pixel of a frame whose pipeline set has SPLIT, running as split dual and as split
       triple (at the ports of ``msa_sat``)
     - ``top_*_split_clip``, ``top_*_split_cover``
   * - ``split_clip2_below``, ``split_clip2_ramp``, ``split_clip2_above``
     - c2 of a split triple pixel at 0, inside the CLIP2 ramp and at 256
     - ``top_*_split_clip``
   * - ``split_black_long``, ``split_black_short``, ``split_black_vshort``
     - an output beat of a split frame to which the capture contributes (w1 below 256, w1 above 0
       with w2 below 256, w2 above 0) while its own black level for the pixel's channel is not 0,
       from the testbench's terms of the beat
     - ``top_*_split_clip``
   * - ``split_fallback_linear``, ``split_fallback_dual``
     - the LINEAR event in a split frame, and the DUAL event in a split triple frame (at the ports
       of ``msa_ctrl``, with the frame set's SPLIT and TRIPLE)
     - ``top_*_split_cover``, ``top_*_split_fallback``, ``top_*_split_drop_triple``
   * - ``split_lost_long``, ``split_lost_short``, ``split_lost_vshort``
     - an order error in a split frame that has not fallen back, on the line that follows a lost
       long, short or very-short line. The exposure of that line is taken from the input port
     - ``top_*_split_cover``, ``top_*_split_drop_triple``
   * - ``status_split_dual``, ``status_split_triple``, ``status_split_clear``
     - the core status that STATUS reads with HEAD_ACTIVE set: SPLIT 1 and TRIPLE 0, SPLIT 1 and
       TRIPLE 1, and SPLIT 0 (at the ports of ``msa_ctrl``)
     - ``top_*_split_cover``

The short half of the line buffers has no point for a double error, because it cannot take one
by injection. The line buffers write the long and the short word of a column in one clock, and an
armed double error always goes to the long word. The very-short words of the stagger buffer have no
point of their own, because no port of the contract tells which exposure a corrected stagger word
belongs to. ``top_*_triple_ecc_stagger`` checks those errors through the counters and the ERROR
flags of the output instead. The points left unhit by the coverage set are listed in
``dv/coverage/known_failures.txt`` with their reasons. A table entry whose length or raw start is
out of range has no point, because only the design writes the table. The design has no reset of the statistics of
their own, so the statistics reset is covered as a core reset while a window read waits. Note that
a short weight of 256 comes only from a clipped pixel, because the lean adds
``((256 - c) x m) >> 6`` with m at most 63.
