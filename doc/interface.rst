=========================
Meissa-ISP interface
=========================

Meissa-ISP pairs the long and short lines of a staggered HDR sensor, and in triple frames the very
short lines as well, or takes the two or three captures of each row of a split-pixel sensor, decodes
them to linear, merges each pixel into 24-bit linear and, in the front
variant, filters the result recursively against a reference frame in DRAM. This document specifies everything that can be seen at the ports and
registers. It is the reference for the reference model and for every test.

One clock (``aclk``, 575 MHz) runs the whole block, including the APB4 slave. The pixel pipeline
carries one pixel per clock.

Variants
========

.. list-table::
   :header-rows: 1

   * - variant
     - top
     - output stream
     - AXI4 master
     - ID register
   * - front
     - ``msa_front_top``
     - 32 bits: 24-bit linear value and side byte
     - yes
     - ``0x4D53_4101``
   * - companion
     - ``msa_companion_top``
     - 16 bits: 12-bit PWL code and four flags
     - no
     - ``0x4D53_4102``

Ports
=====

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``aclk``
     - in
     - 1
     - clock of every port
   * - ``aresetn``
     - in
     - 1
     - core reset, active low
   * - ``presetn``
     - in
     - 1
     - register reset, active low
   * - ``s_axis_tdata``
     - in
     - 48
     - four 12-bit codes, pixel ``4k + i`` in bits ``[12i + 11 : 12i]``
   * - ``s_axis_tuser``
     - in
     - 3
     - bit 0 start of frame, bits 2:1 exposure id (0 long, 1 short, 2 very short, 3 illegal)
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a line
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - input handshake
   * - ``m_axis_tdata``
     - out
     - 32 (front), 16 (companion)
     - one pixel per beat, see `Output stream`_
   * - ``m_axis_tuser``
     - out
     - 1
     - start of frame, on the first pixel of a frame
   * - ``m_axis_tlast``
     - out
     - 1
     - last pixel of an output row
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - output handshake
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - struct
     - APB4 slave, types ``apb_req_t`` and ``apb_rsp_t`` (default ``msa_apb_req_t``, ``msa_apb_rsp_t``)
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - struct
     - AXI4 master, front only, types ``axi_req_t`` and ``axi_rsp_t`` (default ``msa_axi_req_t``, ``msa_axi_rsp_t``)
   * - ``qreqn``
     - in
     - 1
     - Q-channel quiescence request, active low
   * - ``qacceptn``, ``qdeny``, ``qactive``
     - out
     - 1
     - Q-channel responses
   * - ``irq``
     - out
     - 1
     - level interrupt

The default bus structs are defined in ``msa_pkg``. The APB address is 13 bits wide and the data 32
bits. The AXI4 master has 4-bit IDs, 32-bit addresses and 128-bit data, and drives ``lock``,
``cache``, ``prot`` and ``qos`` as zero.

Input stream
============

Lines arrive on ``s_axis`` as ``WIDTH / 4`` beats. The exposure of a line is taken from
``TUSER[2:1]`` of its first beat. ``TUSER[0]`` on a beat starts a new frame at that beat, which is
then the first beat of long line 0. A line starts two clocks after the clock in which its first
beat is taken (``TVALID`` and ``TREADY`` high), when the intake presents that beat to the order
check, and every clock that this document gives relative to a line start counts from that clock. ``TREADY`` is high whenever the core is out of reset and not
stopped by the Q-channel. The block never stalls the sensor. A frame whose ``ENABLE`` bit is 0
when it is committed is accepted and dropped without any SRAM access.

Beats that arrive outside a frame are discarded up to the next start of frame. This happens after a
core reset in the middle of a sensor frame, and to a frame whose start of frame was lost while the
block was stopped (a beat offered while ``TREADY`` is low is lost). The first lost or discarded beat
raises ``SOF_ERR`` and ``FRAME_BAD`` once, also for a frame that is already bad, and a frame that
loses a beat is bad. The beats of a
frame committed with ``ENABLE`` 0 are dropped in any case, so losing one raises nothing unless it
carries a start of frame.

Frame modes
-----------

A frame runs in one of five modes, set by its committed ``CTRL`` bits.

.. list-table::
   :header-rows: 1

   * - mode
     - committed with
     - exposures kept
   * - linear
     - ``LINEAR`` 1 (whatever ``TRIPLE`` and ``SPLIT`` say)
     - long
   * - dual
     - ``LINEAR`` 0, ``TRIPLE`` 0
     - long, short
   * - triple
     - ``LINEAR`` 0, ``TRIPLE`` 1
     - long, short, very short
   * - split dual
     - ``LINEAR`` 0, ``SPLIT`` 1, ``TRIPLE`` 0
     - long, short
   * - split triple
     - ``LINEAR`` 0, ``SPLIT`` 1, ``TRIPLE`` 1
     - long, short, very short

Dual and triple frames are staggered: the exposures of a row are taken at different times and arrive
several line times apart. A split frame comes from a split-pixel sensor, whose captures of a row are
taken over the same exposure window and arrive one after the other. The long, short and very-short
exposures of a split frame are the large photodiode at high conversion gain, the large photodiode at
low conversion gain and the small photodiode, and every rule below for an exposure applies to its
capture unless a split frame is named. ``STAGGER`` and ``STAGGER_VS`` are not used by split frames.

A frame discards every line of an exposure that its committed mode does not keep, without error and
without any SRAM access. A line with exposure id 3 is never legal: it is dropped and is an order
error, in every mode. The line that starts with the start-of-frame beat is the exception, because it
is long row 0 whatever ``TUSER[2:1]`` says, id 3 included. A discarded line that is truncated or
long still raises TRUNC_LINE or LONG_LINE and makes the frame bad. A frame can fall back from its
committed mode for itself alone (see `Automatic fallback`_), and the lines of an exposure that a
fallback gave up are order errors.

Line order
----------

Lines carry no row number. The k-th long line of a frame is long row k, the k-th short line is
short row k and the k-th very-short line is very-short row k. Every line of an exposure that the
committed mode keeps counts, for the exposure its id names, when it starts, also one that breaks the
order or turns out truncated or long. An id-3 line counts for none. ``STAGGER`` (S, 1 to 32) is the number
of long lines that precede short row 0. The only legal order of a dual frame of ``HEIGHT`` (H) rows
is::

    L0, L1, ..., L(S-1),
    S0, L(S), S1, L(S+1), ..., S(H-S-1), L(H-1),
    S(H-S), ..., S(H-1)

``HEIGHT`` must exceed ``STAGGER``. A triple frame adds ``STAGGER_VS`` (V, 1 to 8), the number of
short lines that precede very-short row 0, so very-short row r trails long row r by D = S + V line
times, with D at most 32. In line time t, for t from 0 to H - 1 + D, the sensor sends::

    VS(t - D)   if 0 <= t - D < H
    S(t - S)    if 0 <= t - S < H
    L(t)        if t < H

in this order, and this sequence is the only legal order of a triple frame. ``HEIGHT`` must exceed
D. Any other order is an order error and marks the frame bad, except for the automatic fallbacks
below. A line lost in a tail that holds the lines of fewer exposures (the short-only tail of a dual
frame, the very-short-only tail of a triple frame) can leave a legal prefix, so it is caught by the
line-gap watchdog.

The only legal order of a split frame is row by row, each row's lines in exposure order::

    L0, S0, L1, S1, ..., L(H-1), S(H-1)                              (split dual)
    L0, S0, VS0, L1, S1, VS1, ..., L(H-1), S(H-1), VS(H-1)           (split triple)

Note that the split dual order is the dual order at ``STAGGER`` 1. Because every row holds the line
of every kept exposure, a lost line of a split frame is found as an order error at the next line of
the frame, with two exceptions. A lost S0 of a split dual frame, and a lost VS0 of a split triple
frame, leads to a fallback at L1 (see `Automatic fallback`_), so the frame is found bad one row
later, at S1 or VS1. A lost S0 of a split triple frame is an order error at VS0. A lost last line of
the frame leaves a legal prefix and is found by frame completion at the next start of frame or by
the line-gap watchdog.

Line-gap watchdog
-----------------

A kept line is a line of an exposure that the frame's committed mode keeps. When ``LINE_GAP_MAX`` is
not zero, the time from the first beat of one kept line of a frame to the first beat of the next
kept line of the same frame must not exceed ``LINE_GAP_MAX + 1`` clocks. Discarded lines do not restart
the count, so a line lost among them is still caught. The watchdog runs from the first beat of the
frame until the frame's last line has started. If the count reaches ``LINE_GAP_MAX + 1`` without a
new kept line start, a gap error is raised in that clock and the frame is bad.

Linear mode
-----------

Linear mode takes the long exposure alone. It is forced by ``CTRL.LINEAR``, in which case short
and very-short lines are discarded. A linear frame expects exactly H long lines in order.

Automatic fallback
------------------

A dual or triple frame enters linear mode for itself when long row S arrives before any short line
of the frame. This takes precedence over the order error and raises the ``LINEAR`` event. In an
automatically entered linear frame, any short or very-short line that arrives marks the frame bad
(order error).

A triple frame runs as a dual frame when a short line arrives in the place of very-short row 0
before any very-short line of the frame (in a legal prefix, short row V). This takes precedence
over the order error and raises the ``DUAL`` event. The frame then expects the dual order, which
the lines received so far already follow, and any very-short line that arrives marks it bad (order
error). Automatic linear mode wins when its condition comes first, so a triple frame fed the long
exposure alone runs linear and raises ``LINEAR`` only.

A split frame has no stagger, so its fallbacks are decided at long row 1. A split dual or split
triple frame enters linear mode when L1 arrives before any short line of the frame, and raises
``LINEAR``. A split triple frame runs as a split dual frame when a long line arrives in the place of
very-short row 0 before any very-short line of the frame (in a legal prefix, L1 after S0), and
raises ``DUAL``. Once a line has broken the order, a line is in the place of very-short row 0 when
no very-short line has been counted, the short lines counted number V (one in a split frame) or at
least H, and, in a staggered frame, the long lines counted number S more than the short lines or at
least H. As in staggered frames, a line of an exposure that a fallback gave up marks the frame bad
(order error), because a sensor that really sends fewer captures never sends one.

A line of an exposure that a fallback gave up is an extra row, not an order error, when it arrives
after the frame is complete.

Line length
-----------

A line ends at its ``TLAST`` beat. A ``TLAST`` before beat ``WIDTH / 4`` is a truncated line: the
line is dropped and the frame is bad. Beat ``WIDTH / 4`` without ``TLAST`` is a long line: the
frame is bad and the beats that follow are discarded up to ``TLAST`` or the next start of frame. A
start of frame always ends a discard and starts a frame.

Frame completion
----------------

An input frame is complete when its last legal line has arrived, which is H lines of each exposure
that its mode keeps after any fallback. A kept line that arrives after completion and before the
next start of frame is an extra row: a ``SOF_ERR`` event, and the frame is bad if the row starts in
or before the clock in which the frame ends (see `Status`_). A
start of frame that arrives before completion also raises ``SOF_ERR`` and marks the unfinished frame
bad.

Output stream
=============

Output row r holds the pixels of row r, from column 0 to ``WIDTH - 1``, one pixel per beat. It is
merged from long row r and short row r, and in a triple frame very-short row r, each used exactly
once.
``TUSER`` is set on pixel (0, 0) and ``TLAST`` on the last pixel of every row. The output is held
while ``TREADY`` is low. Front ``TDATA`` is ``{side[7:0], value[23:0]}``. Companion ``TDATA`` is
``{side[7:4], code[11:0]}``, where the code is the 12-bit PWL encode of the value.

.. list-table:: Side byte
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - 3:0
     - WEIGHT
     - ``min(15, wc >> 4)``, the combined weight of the shorter exposures in sixteenths (see
       `Side byte weight`_), which is w in dual frames
   * - 4
     - CLIPPED
     - the clip weight c is 256
   * - 5
     - MOTION
     - m is not zero, or in a triple frame m2 is not zero. A pixel flagged as flicker at either
       stage always has MOTION set. Always 0 in split frames
   * - 6
     - BYPASS
     - front: the pixel was not temporally filtered. Companion: always 0
   * - 7
     - ERROR
     - fill pixel of a bad frame, or an uncorrectable SRAM word among the pixel's taps

Bad frames
----------

When a frame becomes bad, the output row in progress is completed with fill pixels and no further
rows of that frame are sent. A fill pixel has a zero value (zero code) with ERROR set, in the
front variant BYPASS set as well, and every other side bit 0. If the frame becomes bad before one of
its output rows has started, that row is not sent, or is sent as fill pixels alone, and no later row
is sent. A bad frame that stops between rows, or before its first row, sends no fill
and ends inside the block once its last pixel has left: such a frame raises no FRAME_DONE and is
not counted as done, and the stream shows no end-of-frame marker for it. A bad frame whose last
row is completed with fill pixels ends with that row and raises FRAME_DONE. A frame that becomes
bad after its last output beat, while it waits for write responses, has already sent its
end-of-frame marker: it raises FRAME_DONE when it ends and is counted as done, and its FRAME_BAD
event clears ``REF_VALID``. Because the pipeline runs up to ``STAGGER + 2`` lines behind the input (three lines in a split frame), the
row at which a bad frame stops depends on timing. Every complete row sent before the fill is exact.

Data path arithmetic
====================

All arithmetic is on unsigned integers unless stated. ``>>`` truncates toward minus infinity.
``sat(x, n)`` limits x to ``2^n - 1``.

CFA channel
-----------

The channel of pixel (row, col) is ``ch = 2 x (row[0] XOR CFA.PHASE[1]) + (col[0] XOR
CFA.PHASE[0])``. Channel 0 is red, 1 and 2 are green (clear for RCCB) and 3 is blue. Black level
and the motion noise model are set per channel. ``CFA.PATTERN`` names the pattern for software and
statistics and does not change the arithmetic.

Decode
------

A 12-bit code x is decoded with the ``DEC`` table of ``N = min(max(DEC_NSEG, 1), 16)`` segments.
The segment i is the largest index below N whose ``START_CODE`` is at or below x, and segment 0
when there is none. Then::

    diff  = max(x - START_CODE[i], 0)
    value = sat(START_VALUE[i] + (diff << SHIFT[i]), 16)
    lin   = max(value - BLACK_LEVEL[ch], 0)

``lin`` is the 16-bit linear value used everywhere below.

All three exposures use the same table. Dual, triple and linear frames use ``BLACK_LEVEL`` for every
exposure. A split frame subtracts the black level of each capture: ``BLACK_LEVEL`` from the long
(high-gain) capture, ``BLACK_S`` from the short (low-gain) capture and ``BLACK_VS`` from the very
short (small-photodiode) capture, each per CFA channel.

Window and borders
------------------

Every pixel is computed from the same-colour 3x3 taps of each exposure, which are the pixels at row
offsets -2, 0 and +2 and column offsets -2, 0 and +2. Rows and columns outside the frame are
mirrored without repeating the edge: row -1 reads row 1, row -2 reads row 2, row H reads row H - 2
and row H + 1 reads row H - 3, and likewise for columns with ``WIDTH``. A mirrored tap keeps the
channel of the pixel it stands for.

Clip weight
-----------

M is the largest of the nine long taps. With ``T_lo = CLIP_LO``, ``T_hi = CLIP_HI``, ``G =
CLIP_GAIN.GAIN`` and ``Sh = CLIP_GAIN.SHIFT``::

    c = 256                                  if M >= T_hi
    c = 0                                    else if M <= T_lo
    c = min(256, ((M - T_lo) x G) >> Sh)     otherwise

The pixel is clipped when c is 256. The clip weight is computed in linear mode too, so CLIPPED
can be set there while WEIGHT and MOTION are 0. c uses ``CLIP_LO``, ``CLIP_HI`` and ``CLIP_GAIN`` in
every mode.

Normalized short
----------------

With R the committed ``RATIO`` (unsigned 9.7, 0x0080 to 0x8000) and S the centre short tap::

    Sn = (S x R + 64) >> 7

Sn is 24 bits wide.

Motion confidence
-----------------

The kernel K is ``[[1, 2, 1], [2, 4, 2], [1, 2, 1]]``. From the long taps L_ij and short taps
S_ij::

    xL   = (sum K_ij x L_ij + 8) >> 4
    xS   = (sum K_ij x S_ij + 8) >> 4
    xSn  = (xS x R + 64) >> 7
    d    = abs(xSn - xL)
    v    = ((MOT_A[ch] x xL) >> 8) + MOT_B[ch]

``MOT_A`` is unsigned 16.8 and ``MOT_B`` an unsigned 32-bit integer, and v is kept to its full 33
bits. The variance of the difference
of the two means is ``(36/256) x ((1 + R') a x + (1 + R'^2) b)`` for a sensor noise model
``sigma^2 = a x + b`` in long units and a real ratio R', so software programs ``MOT_A = (1 + R') a``
and ``MOT_B = (1 + R'^2) b`` and absorbs the factor 36/256 in ``MOT_OFFSET``. Both registers are
wide enough for R' = 256, and software rewrites them with every ratio change.

``LOG2Q4(x)`` is ``16 p + f``, where p is the position of the leading one of x and f the four bits
below it (zero-filled when p is below 4). ``LOG2Q4(0)`` is 0. Then::

    z = 2 x LOG2Q4(d) - LOG2Q4(v)                    (signed)
    t = (z - MOT_OFFSET) x MOT_GAIN                  (signed)
    m = clamp(t >>> MOT_SHIFT, 0, 63)

m is 0 when d is 0, when ``CTRL.MOTION`` is 0, in linear mode, in split frames and for fill
pixels. The captures of a split frame see the same scene, so there is no motion to detect.

LED flicker
-----------

With ``CTRL.LFM`` set, outside linear mode, the motion detector also keeps the sign of the mean
difference. A pixel is flagged as flicker in stage 1 when the normalized short mean is the darker
one and the confidence reaches ``LFM.MIN``::

    f1 = LFM and (xSn < xL) and (m >= max(LFM_MIN, 1))

f1 is 0 with ``CTRL.LFM`` 0, in linear mode, in split frames and for fill pixels. ``CTRL.LFM``
therefore has no effect on a split frame. The stage-2 flag f2 is defined in
`Stage 2 (triple frames)`_.

Short weight and lean
---------------------

::

    w = 256                               if c = 256
    w = c + (((256 - c) x m) >> 6)        else if xL >= LEAN_LEVEL and f1 = 0
    w = c - ((c x m) >> 6)                otherwise

A flagged pixel therefore leans to the long exposure at every level. In linear mode w is 0. Below,
w is also called w1.

Merge
-----

L is the centre long tap. A flagged pixel whose own long value is clipped takes the short value
raised to the long exposure's clip floor::

    Sn' = max(Sn, CLIP_HI)     if f1 = 1 and L >= CLIP_HI
    Sn' = Sn                   otherwise
    V1  = ((256 - w) x L + w x Sn' + 128) >> 8

The value is V1 in dual frames and the input of stage 2 in triple frames. In linear mode the value
is L. V1 equals L exactly when w is 0 and Sn' exactly when w is 256, so a clipped long pixel never
contributes. The floor is taken from a register, never from a pixel. It applies only where the
centre long value is itself at or above ``CLIP_HI``, so a pixel whose clip weight comes from a
clipped neighbour alone keeps its own short value.

Stage 2 (triple frames)
-----------------------

Stage 2 runs in triple and split triple frames. It merges V1 with the very-short exposure in the
same form. With R2 the committed
``RATIO_VS`` (unsigned 9.7, from ``RATIO`` to 0x8000), S_ij the short taps, S the centre short tap,
VS_ij the very-short taps and VS their centre::

    VSn  = (VS x R2 + 64) >> 7
    M2   = max of the nine short taps
    c2   = c computed from M2 instead of M, with CLIP_LO, CLIP_HI and CLIP_GAIN in a triple
           frame, and with CLIP2_LO, CLIP2_HI and CLIP2_GAIN in a split triple frame
    xVS  = (sum K_ij x VS_ij + 8) >> 4
    xVSn = (xVS x R2 + 64) >> 7
    d2   = abs(xVSn - xSn)
    v2   = ((MOT2_A[ch] x xSn) >> 8) + MOT2_B[ch]
    z2   = 2 x LOG2Q4(d2) - LOG2Q4(v2)                  (signed)
    t2   = (z2 - MOT_OFFSET) x MOT_GAIN                 (signed)
    m2   = clamp(t2 >>> MOT_SHIFT, 0, 63)
    f2   = LFM and (xVSn < xSn) and (m2 >= max(LFM_MIN, 1))

xSn is the normalized short mean of `Motion confidence`_. VSn and xVSn fit 24 bits, and v2 is kept
to its full 41 bits. ``MOT2_A`` (unsigned 16.8) and ``MOT2_B`` are the second noise model, per
channel, in long units, and ``MOT_PARAM`` is shared by both stages. m2 and f2 are 0 when d2 is 0
(m2), when ``CTRL.MOTION`` is 0 (m2 and so f2), outside triple frames, in split triple frames and
for fill pixels. The low-gain capture of a split frame clips at the large photodiode's full well,
below its largest code, so c2 has thresholds of its own there. Then::

    w2   = 0                                 if w1 = 0
    w2   = 256                               else if c2 = 256
    w2   = c2 + (((256 - c2) x m2) >> 6)     else if xSn >= LEAN_LEVEL2 and f2 = 0
    w2   = c2 - ((c2 x m2) >> 6)             otherwise
    F2   = (CLIP_HI x RATIO + 64) >> 7
    VSn' = max(VSn, F2)                      if f2 = 1 and S >= CLIP_HI
    VSn' = VSn                               otherwise
    value = ((256 - w2) x V1 + w2 x VSn' + 128) >> 8

The value equals V1 exactly when w2 is 0, so a pixel with w1 = 0, among them every static
unclipped pixel with no motion, equals L exactly in a triple frame too, with ``CTRL.LFM`` set or
not. A clipped short pixel never contributes (w2 = 256 where w1 is not 0), and neither does a
clipped long pixel. The stage-2 floor raises only the very-short input and only where the centre
short value is itself clipped, so a stage whose weight is 0 passes V1 unchanged.

In a split frame m, m2, f1 and f2 are 0, so the formulas above reduce to w1 = c and, in split
triple, w2 = 0 where w1 is 0 and c2 elsewhere. Sn' = Sn and VSn' = VSn. RATIO is the ratio of the
high gain to the low gain and ``RATIO_VS`` the ratio of the high gain to the small photodiode, both
in long units as in staggered frames.

Side byte weight
----------------

In a triple or split triple frame the side byte reports the combined weight of the short and
very-short exposures::

    wc = 256 - (((256 - w1) x (256 - w2)) >> 8)

In dual and split dual frames wc is w, and in linear mode 0.

Temporal filter (front)
-----------------------

``prev`` is the reference code of the pixel decoded with the ``REF`` table (24.4 fixed point,
28 bits). ``cur4 = value << 4``::

    d    = abs(cur4 - prev) >> 4
    v    = ((TNR_A x (prev >> 4)) >> 8) + TNR_B
    z    = 2 x LOG2Q4(d) - LOG2Q4(v)
    g    = (z - TNR_OFFSET) x TNR_GAIN >>> TNR_SHIFT       (g = minus infinity when d = 0)
    k    = min(max(g, K_MIN), K_MAX, 256)
    P    = (256 - k) x prev + k x cur4
    out4 = (P + 128) >> 8                                  (to the reference encoder)
    out  = P / 4096 rounded half to even, sat 24 bits      (to the stream)

v is kept to its full 41 bits. When ``K_MIN`` exceeds ``K_MAX``, ``K_MAX`` wins. A pixel that is
not filtered (filter disabled, no valid reference, after an AXI error, a fill pixel, or a pixel
without a reference position in a frame with ``CTRL.MC``, see `Reference position`_) has
``out = value`` and ``out4 = cur4``, and carries BYPASS. k = 256 gives ``out = value``
exactly.

Encoders
--------

Each encoder uses ``N = min(max(NSEG, 1), 16)`` segments of its own table. The companion output
encodes the 24-bit value with the ``ENC`` table to 12 bits, and the reference
encodes ``out4`` with the ``REF`` table to 16 bits. Both round to nearest. For an input y, the
segment i is the largest index below N whose ``START_VALUE`` is at or below y, or segment 0, and::

    diff = max(y - START_VALUE[i], 0)
    half = (SHIFT[i] = 0) ? 0 : 2^(SHIFT[i] - 1)
    code = sat(START_CODE[i] + ((diff + half) >> SHIFT[i]), 12 or 16)

The reference decode is ``sat(START_VALUE[i] + (max(code - START_CODE[i], 0) << SHIFT[i]), 28)``
with the segment chosen by ``START_CODE`` as in `Decode`_, without black level.

Monotone ramp
-------------

On a static, noise-free ramp the long-driven weight rises while the normalized short stands still
within one of its steps. Let E be the size of that step in long LSB at the clip level (E = R' x
q_s, with q_s the decode step of the short at that level) and ``W_c = T_hi - T_lo`` the clip-ramp
width, with ``G / 2^Sh = 256 / W_c``. Within one short step Sn = s and L = s + u with u from 0 to
E, so the exact merged value is ``s + u (256 - w) / 256``. It never falls below s, never reaches
s + E, and falls inside the step by at most ``E^2 / W_c`` from the continuous ramp and ``E / 256``
from the truncation of c. The invariant is:

    For any two same-colour pixels p and q of one row of a static, noise-free ramp, with q at or
    beyond p in the rising direction, ``value(q) >= value(p) - ceil(E^2 / W_c + E / 256)``.

Software keeps ``W_c >= E^2`` wherever the ratio allows it, so the output falls by at most 2 LSB.
At R' = 256 with q_s = 1, E^2 is 65,536 and cannot be met within 16-bit long values, so the bound
is the formula above.

In a triple frame the second transition follows the same argument with the very-short exposure in
place of the short one and V1 in place of L. Let E2 = R2' x q_vs be the step of VSn in long LSB at
the short clip level (R2' the real long to very-short ratio, q_vs the decode step of the very short
there). c2 ramps over short values from T_lo to T_hi, which is ``W2 = R' x W_c`` in long units. The
two transitions are disjoint when ``R' x T_lo >= T_hi``. Then stage 1 gives w1 = 256 and V1 = Sn in
the whole second transition, and the invariant there is::

    value(q) >= value(p) - ceil(E2^2 / W2 + E2 / 256)

The first transition keeps its own bound, because w2 is 0 there. Where the transitions overlap
(R' below T_hi / T_lo, for example R' = 1), the output can fall by both bounds at once, so the
invariant is ``value(q) >= value(p) - ceil(E^2 / W_c + E / 256) - ceil(E2^2 / W2 + E2 / 256)``.
Software keeps ``W2 >= E2^2`` wherever the ratios allow it. At R' = 16 and R2' = 256 with q_vs = 1
the default clip registers give W2 = 65,536 = E2^2, so the second transition falls by at most
2 LSB.

A split frame follows the same two bounds with the split thresholds. E is the step of Sn in long
LSB at the high-gain clip level (E = R' x q_s, with R' the real high to low gain ratio and q_s the
decode step of the low-gain capture there), and ``W_c = CLIP_HI - CLIP_LO`` as before. c2 ramps over
low-gain values from ``CLIP2_LO`` to ``CLIP2_HI``, so ``W2 = R' x (CLIP2_HI - CLIP2_LO)`` in long
units, and E2 = R2' x q_vs with R2' the real high-gain to small-photodiode ratio and q_vs the decode
step of the small photodiode at the low-gain clip level. The transitions are disjoint when ``R' x
CLIP2_LO >= CLIP_HI``, which a low-gain full well above the high-gain clip level in long units gives,
and then each transition keeps its own bound. Otherwise the output can fall by both bounds at once.
Because the captures are simultaneous, the bounds hold for a moving scene too.

Statistics
----------

Each exposure has a 256-bin histogram of ``LOG2Q4(lin)`` of the centre pixel of every output pixel.
The short exposure is counted in every mode but linear and the very-short exposure in triple and
split triple frames only (after any fallback). The frame is divided into an 8 x 8 grid of zones of
``STATS_ZONE.WIDTH`` by ``STATS_ZONE.HEIGHT`` pixels, and pixels beyond the grid count in the last
zone of their row or column (with a zone size of 0, every pixel is in the last zone). Each zone counts clipped long pixels (c = 256) and short centre pixels whose
linear value is at or above ``CLIP_HI``, or in split frames at or above ``CLIP2_HI``, the threshold
at which the low-gain capture's clip weight is full. Counts are 24 bits and saturate, which no legal frame size reaches. Fill pixels are not
counted, and neither are short pixels in linear mode. With ``STATS_EN`` 0 nothing is counted and
the banks do not swap. The very-short histogram of a bank is valid only when the bank's frame was
sent whole, without fill pixels, and ran as a triple or split triple frame (``VS_VALID`` in the statistics window). Outside
those frames its update path is stopped and makes no SRAM access, so its bins are not cleared, and a read of a
very-short bin of a bank whose ``VS_VALID`` is 0 returns zero without reading the SRAM. The finished
bank of a triple or split triple frame stays readable through the next frame whatever that frame's
mode.

Reference frame
---------------

The reference holds one 16-bit code per pixel, little-endian, at ``REF_BASE + row x REF_STRIDE +
2 x col``. ``REF_BASE`` and ``REF_STRIDE`` are multiples of 256 and ``REF_STRIDE`` must be at least
``2 x WIDTH``. Each row is split into bursts of 128 pixels from its first pixel, and the last burst
of a row holds the remaining ``WIDTH mod 128`` pixels when that is not zero. A burst is an INCR
burst of 16-byte beats (``AxSIZE`` 4, ``AxLEN`` one less than its beats, every ``WSTRB`` bit set),
so it is 256-byte aligned and never crosses a 4 KB boundary. Beat j of a burst holds the codes of
its pixels ``8j`` to ``8j + 7``, the first in bits 15:0.

Every output pixel of a frame whose ``TNR_EN`` is set is written to the reference, fill pixels
included: the code is the reference encode of ``out4`` (see `Temporal filter (front)`_). A frame
that filters reads every burst of its rows exactly once before it writes it, so such a frame reads
and writes exactly 2 bytes per output pixel, and a frame with ``TNR_EN`` set that does not filter
writes 2 bytes per output pixel and reads nothing. A frame with ``TNR_EN`` 0 makes no access. A frame
with ``CTRL.REF_COMP`` set stores its rows compressed instead (see `Reference compression (front)`_),
and a frame with ``CTRL.MC`` set reads one buffer and writes the other (see
`Motion compensation (front)`_).

Reference DMA (front)
=====================

Transfers
---------

The AXI4 master keeps a tracker of 16 entries. Each outstanding burst holds one entry from its
address request until its last read beat or its write response, and the entry index is its ID, so
no ID is used by two outstanding bursts. Read data may return in any order between IDs. Write data
follows the order of the write address requests. Write bursts of a row are issued in column order
and rows in row order. ``RREADY`` and ``BREADY`` may be low in some clocks.

A frame's reads start when the frame enters the pipeline, which is never before its start of frame
and never before the previous frame has ended, and they run in raster order of bursts. Reads run
ahead of the output by at most two rows of bursts: the read buffer holds two rows of bursts, and a
burst is requested only when its place in the buffer is free. A place is freed when the filter has
taken the burst's last pixel.

The burst that holds the reference of the next pixel that the output needs, while that burst is
not yet requested, is the demand read. Every other read is a look-ahead read. Look-ahead reads are
limited to ``DMA_LIMIT.LA_MAX`` outstanding and writes to ``DMA_LIMIT.WR_MAX`` outstanding, where a
value of 0 acts as 1, and neither a look-ahead read nor a write is issued when it would take the
last free entry. That entry is kept for the demand read. A write burst is issued when its 128
pixels are buffered or its row ends, and the write buffer holds four bursts.

Requests are granted in a fixed order: the demand read first, then a waiting write, then a
look-ahead read. Each counts the entries taken by those before it in the same clock, so a write
granted with the demand read needs three free entries, and a look-ahead read granted with a write
needs three as well. A look-ahead read is never granted while a write that is within its limit
waits for an entry. Earlier releases granted a look-ahead read ahead of a write. In an
uncompressed frame the order changes only the order in which read and write address requests are
issued, never the data, the output stream or the bytes read and written.

.. _DMA flow control:

Flow control
------------

While a frame filters, an output pixel enters the pipeline only when its reference burst has
returned, and while a frame writes its reference, only when the write buffer has room for it. Slow
memory therefore pauses the output stream inside a row. The stagger buffer absorbs such pauses, so
no input beat is lost while the output keeps up with the sensor's line rate on average. With read latency uniform in 50 to 1,000 clocks
the output keeps one pixel per clock. At a constant latency of 1,000 clocks on both channels it
slows to the rate given in the README.

A frame ends when its last output beat has been accepted and the tracker is empty, which means that
every read has returned and every write response has arrived. The tracker frees an entry two clocks
after the handshake of its last read beat or its write response, so a frame that writes its
reference ends two clocks after its last write response, or with its last output beat if that comes
later. Only then is ``FRAME_DONE`` raised and the next frame may enter the pipeline, so a frame
never reads a row before the previous frame's write of that row has its response. Blanking starts
when the frame ends, and no request is made in blanking.

Filtering and reference validity
--------------------------------

``STATUS.REF_VALID`` is set at the end of a frame that ran with ``TNR_EN`` set and ended with
``FRAME_DONE``, when no write error response arrived during the frame and no ``FRAME_BAD`` event was
raised and no frame was committed with ``ENABLE`` 0 between the frame's entry into the pipeline and
its end. The end of any other frame clears it, and so do a ``FRAME_BAD`` event, a commit with
``ENABLE`` 0, a write error response and a core reset. Such an event in the clock in which a frame
enters the pipeline counts against the entering frame, and one in the clock of a frame's end counts
against the ending frame.

A frame filters when it enters the pipeline with ``ENABLE`` and ``TNR_EN`` set and ``REF_VALID``
set, when it is not already bad, and when its ``WIDTH``, ``HEIGHT``, ``REF_BASE``, ``REF_BASE_B``
(release 1.4), ``REF_STRIDE``, ``PWL_NSEG.REF``, ``REF`` table and ``CTRL.REF_COMP`` equal those of
the frame before it in the pipeline. A frame that
filters stops filtering for the rest of the frame when a read or write error response arrives or
the frame becomes bad. Pixels that enter the pipeline from the clock after the one in which the
error response is taken carry BYPASS, and no read is requested after that clock. Every pixel
that enters after the frame has become bad carries BYPASS too. Reads already outstanding complete, and read data that returns after a bad
frame has stopped filtering is taken with ``RREADY`` high and dropped. Writes continue in every
case, so a frame that stops filtering still writes 2 bytes per output pixel and reads at most 2.

AXI errors
----------

A read burst with ``SLVERR`` or ``DECERR`` on any beat counts one read error, and a write response
with either counts one write error. Each raises ``AXI_ERR`` and increments its counter. A read error
stops filtering. A write error stops filtering and clears ``REF_VALID``.

Core reset and the master
-------------------------

All ``VALID`` and ``READY`` outputs of the master are low while ``aresetn`` is asserted. A core
reset abandons the bursts that are outstanding, and the master never completes them after the
release, so the system must either reset the AXI slave side together with ``aresetn`` or assert
``aresetn`` only while the block is quiescent (for example after an accepted Q-channel request).
No response for a burst issued before the reset may reach the master after the release. The
reference is invalid after a core reset.

Reference compression (front)
=============================

With ``CTRL.REF_COMP`` set, a frame stores its reference rows in a lossless compressed format and
reads the stored frame's rows in the same format. The codes that the filter reads and writes, and
so the output stream, are the same as in an uncompressed frame. Only the layout of each row in DRAM,
the lengths of the bursts and the flow control of the head change. A frame with ``REF_COMP`` 0
behaves as described in `Reference frame`_ and `Reference DMA (front)`_. ``REF_COMP`` has no effect
on the companion variant or on a frame with ``TNR_EN`` 0.

Row format
----------

Each row of ``WIDTH`` reference codes c(0) to c(W - 1) is coded alone, so any row can be decoded
without the others. The row is cut into B = W / 8 blocks, block k holding columns 8k to 8k + 7.
Every code from column 2 on is predicted by the code two columns to its left, which has the same
CFA colour::

    e(i) = (c(i) - c(i - 2)) mod 2^16, read as a signed 16-bit value    for i >= 2
    u(i) = 2 e(i)          when e(i) >= 0
    u(i) = -2 e(i) - 1     when e(i) < 0

so u(i) is a 16-bit unsigned value. ``bitlen(0)`` is 0 and ``bitlen(x)`` is the position of the
leading one of x plus one, so it is 0 to 16.

A coded block starts with a 5-bit width n, the largest ``bitlen(u)`` of the block's predicted
pixels. Block 0 then holds c(0) and c(1) as plain 16-bit codes, followed by u(2) to u(7) in n bits
each. Every other coded block holds its eight u values in n bits each. A block of width 0 therefore
takes 5 bits, and every pixel of it equals its prediction. The sizes are::

    size of coded block 0      = 5 + 32 + 6 n
    size of coded block k > 0  = 5 + 8 n

A plain block holds its eight codes as 16-bit fields, with no width. The fields of a row follow one
another in column order, with no gap, from bit position 0 of the row. A field of m bits with value
v placed at position p occupies positions p to p + m - 1, bit j of v at position p + j. Position p
lies in beat ``p / 128`` of the row (integer division), at bit ``p mod 128`` of that beat's data,
where data bit b of a beat is bit ``b mod 8`` of byte ``b / 8``, so the row is stored LSB first and
little-endian, as an uncompressed row is.

The encoder keeps P, the row's length in bits so far, starting at 0. Block k (from 0) is coded when
P plus its coded size is at most 128 (k + 1). Otherwise block k and every later block of the row
are plain, and k is the row's raw start R. R is B when every block is coded. A row therefore never
exceeds W / 8 beats, its uncompressed length, and a row whose raw start is 0 is stored exactly as
an uncompressed row. After the last block the row is padded with zero bits up to a whole beat. Its
length L in beats is ``ceil(P / 128)``, from 1 to B.

The length and raw start of each row of the last frame written with ``REF_COMP`` set are kept on
chip in a length table of 4,094 entries, one per row, which no register shows. The entry of row r
holds L(r) and R(r) in 9 bits each. It is written when the row's last beat has been packed, and it
keeps its value through blanking, the stopped state of the Q-channel and a core reset, until a
later compressed frame writes row r again.

Transfers
---------

Row r stays at ``REF_BASE + r x REF_STRIDE`` and is updated in place. It is moved in
``ceil(L(r) / 16)`` INCR bursts. Burst j of the row starts at the row's address plus 256 j and holds
16 beats, except the last, which holds the remaining ``L(r) - 16 j`` beats. Every burst is therefore
256-byte aligned and within one 4 KB page. ``AxLEN`` is one less than the burst's beats and every
``WSTRB`` bit is set, as in uncompressed frames.

A compressed frame that filters reads the rows of the stored frame with the lengths in the table,
each burst exactly once, and a compressed frame with ``TNR_EN`` set writes each of its own rows.
The traffic of such a frame is therefore::

    bytes read    = 16 x sum of L(r) over the rows of the stored frame (when it filters)
    bytes written = 16 x sum of L(r) over the rows of the frame itself

The reads of row r start with a look-up of its table entry, before any write of the same frame to
that entry, so a frame always reads the lengths of the frame it filters against. Reads run in raster
order of bursts, into the places of the read buffer (two rows of uncompressed bursts at the frame's
width), and only into a free place. A burst of row r is requested only when r is at most two rows
after the row of the next pixel that the head issues. A place is freed when the decoder has taken
the burst's last beat.

The decoder takes the beats of each row in order and rebuilds one code per clock, through block,
beat, raw-start and row boundaries, into a queue of decoded codes that runs ahead of the head. The
codes are the ones that the encoder was given, so a compressed frame filters exactly as an
uncompressed frame does.

Flow control
------------

A compressed frame that filters adds two conditions to the head, of which a frame with
``CTRL.MC`` set applies only the second (see `Compressed frames`_). The first pixel of an output row
enters the pipeline only when every read burst of that row has returned, and every pixel enters
only when its decoded code is in the queue. Every write burst of row r is therefore issued after
every read burst of row r has returned, whatever the lengths of the old and new row. Neither
condition applies once the frame has stopped filtering.

The output waits for reference data while the frame filters and the next pixel that the head issues
is held by either condition. While it waits and no demand read is outstanding, the oldest read not
yet requested is the demand read, and it may take the entry of the tracker that no look-ahead read
or write takes. It is a burst of the row that the output is in or waits to start, or, when every
burst of that row has been requested, a burst of a later row. Every other read is a look-ahead read, limited by
``DMA_LIMIT.LA_MAX`` as in uncompressed frames.

A compressed frame with ``TNR_EN`` set counts the room of the write buffer in beats, 64 in all. The
head charges one beat at the first pixel of every block of 8 pixels, and that pixel enters the
pipeline only when a beat of room is free. After the encoder has packed block k of a row, it keeps
``H(k) = min(k + 1, ceil((P + 5 (B - 1 - k)) / 128))`` beats of the row's charge, with P the row's
length in bits after block k, and gives back the rest of what the row holds. H never falls from one
block to the next, so the encoder gives back at most one beat per block, and after the last block
it keeps exactly L. The term 5 (B - 1 - k) covers the largest growth of the rest of the row beyond
its own charge, because a coded block exceeds its beat by at most 5 bits, so the packed beats of a
row never exceed what it holds. Each beat sent on W gives its place back. A write burst is issued
when 16 beats of it are packed or its row ends.

Format errors
-------------

The decoder checks each row of the stored frame against its framing. Each of the following is a
reference format error:

* a table entry whose length is 0 or above B, or whose raw start is above B
* a width field above 16 in a coded block
* a row whose codes need more than L(r) beats
* a row whose codes leave a whole beat of its L(r) beats unused

The padding bits after a row's last field are not checked.

A format error raises ``REF_FMT`` and increments its counter, and acts as a read error response
does: the frame stops filtering, no new read is requested, the reads outstanding complete and their
data is dropped, and the head no longer waits for reference data. It does not raise ``AXI_ERR``, and
at most one format error is counted per frame. A table entry is checked when it is looked up, and
the other checks when the faulty row's data has returned. Either way the error is found before the
head issues the first pixel whose code the decoder could not rebuild (the row's first pixel for a
table entry, the first pixel of the faulty block for a width field or a row that needs more beats,
and the row's last pixel for an unused beat). A frame that has stopped filtering for another reason
checks no further rows, so it raises no format error. Pixels that enter the
pipeline from the clock after it is found carry BYPASS. The output of such a frame is therefore
filtered up to a pixel at or before that one and bypassed from there on, and which pixel that is
depends on memory timing. Writes go on, so the next frame's reference is complete and valid.

A read error in a compressed frame makes the decoder drop the rest of the frame's data.

Validity, resets and power
--------------------------

A frame filters only if its ``REF_COMP`` equals that of the frame before it in the pipeline (see
`Filtering and reference validity`_), so a change of format costs one frame without filtering. A
core reset invalidates the reference as in uncompressed frames. This matters more here, because a
row cut by the reset would decode to wrong codes, not stale ones. The table keeps its contents, and
no frame reads them before a complete compressed frame has written them again. ``presetn`` alone
leaves the running frame compressed or not as it was committed, and the next commit takes
``REF_COMP`` 0 with the other reset values. A Q-channel request between frames is accepted as in
uncompressed frames, because the tracker is empty at frame end, and the table keeps its contents
while the block is stopped.

The encoder and the table run only in compressed frames with ``TNR_EN`` set, and the decoder only in
compressed frames that filter, up to the clock in which the frame stops filtering. Each has its own
clock gate, and the table, which sits behind the SRAM wrapper, is accessed only in such frames and
sleeps in blanking like every SRAM.

Motion compensation (front)
===========================

A camera that moves shifts the whole scene between frames, and a filter that compares each pixel
with the same position of the reference then blurs moving edges or stops filtering where the noise
model sees the difference. With ``CTRL.MC`` set, a frame takes one global vector from software (for
example from a gyro or an external motion estimator) and filters each pixel against the reference
pixel that the vector points to. The vector is an integer number of steps of two pixels, and
sub-pixel vectors are not supported. ``CTRL.MC`` and ``MC_VEC`` have no effect on the companion
variant, where ``STATUS.BUF`` reads 0, or on a frame with ``TNR_EN`` 0. A frame with ``MC`` clear
follows the sections above with the buffer named by ``BUF`` in place of ``REF_BASE`` (see
`Buffers`_). As long as ``BUF`` is 0, which it is from a core reset until the first frame with
``MC`` and ``TNR_EN`` set, and ``REF_BASE_B`` keeps its value, such a frame behaves bit for bit as
in release 1.3.

Reference position
------------------

``MC_VEC`` holds DX and DY, signed, in steps of two pixels, so the reference pixel always has the
CFA colour of the output pixel. DX lies in -128 to 128 (256 pixels) and DY in -32 to 32 (64 rows),
and the commit clamps each of them to its range (see `Configuration sets`_). The vector travels
with its frame in the configuration sets. Output pixel (x, y) of a frame with ``MC`` is filtered as
in `Temporal filter (front)`_ with ``prev`` taken from the reference code at column x + 2 DX and
row y + 2 DY of the buffer that the frame reads. The pixel has a reference position when::

    0 <= x + 2 DX <= W - 1    and    0 <= y + 2 DY <= H - 1

A pixel without a reference position has no history. It takes k = 256, so ``out = value`` and
``out4 = cur4`` exactly, it carries BYPASS, and the head never waits for reference data for it. Its
code is written to the reference like that of every other pixel.

The reference positions of a frame form a window of rows r0 to r1 and columns c0 to c1 of the
reference, which are its needed rows and needed columns::

    r0 = max(0, 2 DY)        r1 = min(H - 1, H - 1 + 2 DY)
    c0 = max(0, 2 DX)        c1 = min(W - 1, W - 1 + 2 DX)

The window holds H - 2 abs(DY) rows of W - 2 abs(DX) columns, and it is empty when 2 abs(DX) is
at least W or 2 abs(DY) is at least H. A frame whose window is empty has no overlap with the
reference. It reads nothing, every pixel passes unfiltered with BYPASS, and the head never waits
for reference data, whether or not the frame filters.

Buffers
-------

A vertical vector breaks the in-place update. With DY < 0, output row y reads reference row
y + 2 DY, which the same frame has already overwritten at output row y + 2 DY. The reference
therefore has two buffers, buffer 0 at ``REF_BASE`` and buffer 1 at ``REF_BASE_B``. Both have
``REF_STRIDE`` and the layout of `Reference frame`_, or of `Reference compression (front)`_ in
compressed frames, with the buffer's base in place of ``REF_BASE``. ``REF_BASE_B`` is a multiple of
256 like ``REF_BASE``. Each buffer spans H x ``REF_STRIDE`` bytes from its base, and the two buffers
must not overlap. Frames with ``MC`` clear use one buffer only, so software that never sets ``MC``
may leave ``REF_BASE_B`` at any value. The block does not check the buffers. If software makes them
overlap, the block does not hang and every frame ends, but the contents of the reference are
unspecified, and so are the values of the pixels filtered against it and any format error that a
compressed frame finds in it.

The state bit ``BUF`` names the buffer that holds the reference. It is cleared by a core reset and
read in ``STATUS``. When a frame enters the pipeline, it fixes its vector from the pipeline set,
its read buffer and its write buffer, and the banks of the length table that go with them (see
`Compressed frames`_). No access of the frame looks at ``BUF`` after that.

.. list-table::
   :header-rows: 1

   * - frame entering the pipeline
     - read buffer (when it filters)
     - write buffer
     - ``BUF`` after entry
   * - ``TNR_EN`` set, ``MC`` clear
     - ``BUF``
     - ``BUF``, in place
     - unchanged
   * - ``TNR_EN`` set, ``MC`` set
     - ``BUF``
     - 1 - ``BUF``
     - 1 - ``BUF``
   * - ``TNR_EN`` clear
     - none
     - none
     - unchanged

``BUF`` toggles for every frame that enters the pipeline with ``MC`` and ``TNR_EN`` set, also when
the frame does not filter, when its window is empty and when it later meets an error or becomes
bad. A frame committed with ``ENABLE`` 0 never enters the pipeline and leaves ``BUF`` as it is.
``STATUS.BUF`` reads the new value from the clock in which the frame enters the pipeline, which is
the clock from which ``HEAD_ACTIVE`` is set for the frame (see `Status`_), and while ``BUF`` is 1 it
adds 0x100 to every ``STATUS`` value given there. Every frame therefore reads the buffer that the
frame before it wrote, so turning ``MC`` on or off costs no frame.

The reads and the writes of a frame with ``MC`` go to different buffers, and its reads meet no write
of an earlier frame, because a frame enters the pipeline only after the frame before it has ended
(see `DMA flow control`_). Its reads and writes therefore never meet on one address, and their order
is free. A write burst of any row may be issued before, between or after the reads of any row,
within the limits of the tracker, ``LA_MAX`` and ``WR_MAX``. The rule of `Reference frame`_ that a
frame reads each burst before it writes it applies to in-place frames only.

Reads
-----

A frame with ``MC`` that filters reads only its needed rows, in raster order of bursts, and each
burst at most once. An uncompressed frame reads of each needed row the bursts b0 = c0 / 128 to
b1 = c1 / 128 (integer division), which are the bursts that hold a needed column. A burst that lies
wholly left of column 2 DX or wholly right of column W - 1 + 2 DX is never requested. A burst that
holds some needed columns is read whole, with its own length as in `Reference frame`_. A compressed
frame reads every burst of each needed row, because a compressed row can only be decoded from its
start.

A read of reference row r is requested only when r - 2 DY is at most two rows after the output row
of the next pixel that the head issues, and only into a free place of the read buffer, which holds
two rows of uncompressed bursts at the frame's width. In an uncompressed frame the place of burst b
of row r is freed when the filter has taken the burst's last needed column q = min(128 b + 127, c1),
which it does for output pixel (q - 2 DX, r - 2 DY). The columns of a burst outside c0 to c1 are
never taken, so its place does not wait for them. In a compressed frame a place is freed when the
decoder has taken the burst's last beat, as in `Reference compression (front)`_.

Compressed frames
-----------------

A compressed frame with ``MC`` reads each needed row whole, with the length and raw start of that
row in the bank of its read buffer. The decoder rebuilds all W codes of the row at one code per
clock, as in an in-place frame, and passes on to the head only the codes of columns c0 to c1. It
drops the other 2 abs(DX) codes of each row, at the start of the row when DX > 0 and at its end when
DX < 0. These meet the 2 abs(DX) output pixels of the neighbouring output row that have no reference
position, so the decoder does not fall behind the head.

The length table has two banks of 4,094 entries, bank i for buffer i, because with DY < 0 a frame
still reads the entries of rows that an in-place frame would already have rewritten. A frame reads
the entries of the bank of its read buffer and writes those of the bank of its write buffer, so a
frame with ``MC`` clear reads and writes bank ``BUF``. Each bank keeps its entries as the single
table of `Reference compression (front)`_ does, through blanking, the stopped state and a core
reset, until a frame writes them again.

The head's wait for every read burst of a row before the row's first pixel exists for the in-place
update, so only compressed frames with ``MC`` clear apply it. In a frame with ``MC``, a pixel with a
reference position waits only for its decoded code. Write room is charged and given back as in any
compressed frame.

Each row that the frame reads is checked as in `Format errors`_, the dropped codes included. An
error is found before the head issues the first output pixel whose reference position lies at or
after the faulty point in raster order of the reference, or before the frame ends when no pixel of
the frame has its reference position there. The faulty point is column 0 of the faulty row for a
table entry, the first column of the faulty block for a width field or a row that needs more beats,
and column 0 of the next row for a row that leaves a beat unused. Because the codes after column c1
of the last needed row can still be in the decoder when the last output beat leaves, a compressed
frame with ``MC`` that filters ends only once the decoder has decoded and checked every code of
the last row that it reads, or has dropped the rest of the frame's data, in addition to the
conditions of `DMA flow control`_.

Traffic
-------

With Nr = r1 - r0 + 1 needed rows, a frame with ``MC`` moves the following bytes.

.. list-table::
   :header-rows: 1

   * - frame with ``MC``
     - bytes read
     - bytes written
   * - filters, uncompressed
     - Nr x 2 x (min(128 (b1 + 1), W) - 128 b0)
     - 2 x W x H
   * - filters, compressed
     - 16 x sum of L(r) for r from r0 to r1, with the lengths in the read bank
     - 16 x sum of L(r) over the frame's own rows
   * - ``TNR_EN`` set and does not filter, or an empty window
     - 0
     - as above for its format
   * - ``TNR_EN`` clear
     - 0
     - 0

A frame that stops filtering reads at most these figures and keeps writing as in `Filtering and
reference validity`_. A frame with a zero vector reads the same bytes as the same frame without
``MC``, and its output and stored codes are those of that frame too. An uncompressed frame skips
whole bursts outside the window while a compressed frame reads each needed row whole, so a
compressed frame can read up to two bursts per row more than the same frame uncompressed. At
W = 3840 and DX = 128, for example, the uncompressed frame reads 28 bursts of each needed row and
the compressed one up to 30. The bound therefore holds per row, and no needed row is read with
more than its uncompressed length of W / 8 beats.

Head and demand read
--------------------

While a frame with ``MC`` filters, an output pixel with a reference position enters the pipeline
only when its reference burst has returned (uncompressed) or its decoded code is in the queue
(compressed). A pixel without a reference position never waits for reference data. Every pixel
waits for write-buffer room as in a frame without ``MC`` of the same format. The first pixel of a
frame with ``MC`` enters no earlier than five clocks after the frame enters the pipeline, while the
block works out the frame's window and its first read address from the vector.

In an uncompressed frame the demand read is the burst that holds the reference of the next pixel
that the head issues, when that pixel has a reference position and the burst is not yet requested.
In a compressed frame, while the head waits for a decoded code and no demand read is outstanding,
the oldest read of the frame not yet requested is the demand read. Either may take the tracker
entry that no look-ahead read or write takes. Every other read is a look-ahead read limited by
``LA_MAX``, and writes are limited by ``WR_MAX``, as in `Reference DMA (front)`_. The demand read
obeys the conditions of `Reads`_ like every read.

The output rate of `DMA flow control`_, one pixel per clock at a read latency uniform in 50 to
1,000 clocks, holds with ``MC`` set at any vector in range, compressed or not.

Validity, errors and resets
---------------------------

Whether a frame filters is decided as in `Filtering and reference validity`_, whose key includes
``REF_BASE_B``. ``CTRL.MC`` and ``MC_VEC`` are not part of it and may change at any commit without
costing a frame. A read error, a write error, a format error and a bad frame act as in the sections
above. The frame's writes go on to its write buffer, and ``BUF``, which toggled at the frame's
entry, keeps its value, so the next frame reads the buffer that this frame wrote and ``REF_VALID``
decides whether it filters.

A core reset clears ``BUF``, also when the cut frame had toggled it, and invalidates the reference.
Both banks of the length table keep their entries. The first frame after the release does not filter
and reads nothing. With ``MC`` and ``TNR_EN`` set it writes buffer 1 and sets ``BUF``, and with
``TNR_EN`` set and ``MC`` clear it writes buffer 0. ``presetn`` alone leaves ``BUF`` as it is, and
the running frame keeps the vector and buffers that it fixed at its entry. The next commit takes the
reset values of ``CTRL.MC``, ``MC_VEC`` and ``REF_BASE_B`` (all 0) with the rest of the pending set.
The Q-channel is unchanged. A request between frames is accepted as in frames without ``MC``, and
``BUF`` and both banks keep their values while the block is stopped.

Clock gates and sleep
---------------------

The vector logic (the window, the position test and the head's reference column) runs only in
frames with ``MC`` and ``TNR_EN`` set. In every other frame none of its registers loads, and the
vector is held only by the configuration sets. The decoder of a compressed frame whose window is
empty is never enabled. A bank of the length table is accessed only when a compressed frame with
``TNR_EN`` set reads or writes its buffer, so a frame with ``MC`` clear leaves the other bank
asleep, and both banks sleep in blanking like every SRAM.

Registers
=========

Every register is 32 bits. Unlisted bits read as zero and ignore writes. ``PSTRB`` selects the
bytes written. Registers marked pending belong to the pending set, which software writes at any
time. Reset values apply on ``presetn``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ID
     - RO
     - variant ID, see `Variants`_
   * - 0x004
     - CTRL
     - pending
     - [0] ENABLE (0), [1] LINEAR (0), [2] TNR_EN (0), [3] STATS_EN (0), [4] MOTION (0),
       [5] TRIPLE (0), [6] LFM (0), [7] SPLIT (0), [8] REF_COMP (0), [9] MC (0, release 1.4)
   * - 0x008
     - SHADOW
     - RW live
     - [0] HOLD (0)
   * - 0x00C
     - STATUS
     - RO live, core
     - [0] INPUT_ACTIVE, [1] HEAD_ACTIVE, [2] BLANKING, [3] STOPPED, [4] REF_VALID, [5] LINEAR,
       [6] TRIPLE, [7] SPLIT, [8] BUF (release 1.4), see `Status`_ and `Buffers`_
   * - 0x010
     - EVENT
     - W1C
     - event bits, see `Events and interrupt`_ (0)
   * - 0x014
     - IRQ_ENABLE
     - RW
     - one enable per event bit (0)
   * - 0x018
     - IRQ_STATUS
     - RO
     - EVENT AND IRQ_ENABLE
   * - 0x01C
     - ECC_INJECT
     - W1S, self-clearing
     - [0] STG_SINGLE, [1] STG_DOUBLE, [2] LBUF_SINGLE, [3] LBUF_DOUBLE, [4] LBUF_VS_SINGLE,
       [5] LBUF_VS_DOUBLE (0)
   * - 0x020
     - WIDTH
     - pending
     - [11:0] pixels per line, a multiple of 8 from 8 to 3840 (3840)
   * - 0x024
     - HEIGHT
     - pending
     - [11:0] rows, 3 to 4094 (2160)
   * - 0x028
     - STAGGER
     - pending
     - [5:0] 1 to 32 (32)
   * - 0x02C
     - LINE_GAP_MAX
     - pending
     - [19:0] clocks, 0 disables (0)
   * - 0x030
     - CFA
     - pending
     - [0] PATTERN, 0 RGGB 1 RCCB (0), [2:1] PHASE (0)
   * - 0x034
     - RATIO
     - pending
     - [15:0] unsigned 9.7 (0x0800)
   * - 0x038
     - BLACK_LEVEL01
     - pending
     - [15:0] channel 0 (0), [31:16] channel 1 (0)
   * - 0x03C
     - BLACK_LEVEL23
     - pending
     - [15:0] channel 2 (0), [31:16] channel 3 (0)
   * - 0x040
     - CLIP_LO
     - pending
     - [15:0] T_lo (0xE000)
   * - 0x044
     - CLIP_HI
     - pending
     - [15:0] T_hi (0xF000)
   * - 0x048
     - CLIP_GAIN
     - pending
     - [15:0] GAIN (1), [20:16] SHIFT (4)
   * - 0x050 + 4ch
     - MOT_A0..3
     - pending
     - [23:0] unsigned 16.8 (0)
   * - 0x060 + 4ch
     - MOT_B0..3
     - pending
     - [31:0] (0)
   * - 0x070
     - MOT_PARAM
     - pending
     - [11:0] OFFSET signed (0), [23:16] GAIN (0), [27:24] SHIFT (0)
   * - 0x074
     - LEAN_LEVEL
     - pending
     - [15:0] (0x8000)
   * - 0x080
     - TNR_A
     - pending
     - [23:0] unsigned 16.8 (0)
   * - 0x084
     - TNR_B
     - pending
     - [31:0] (0)
   * - 0x088
     - TNR_PARAM
     - pending
     - [11:0] OFFSET signed (0), [23:16] GAIN (0), [27:24] SHIFT (0)
   * - 0x08C
     - TNR_K
     - pending
     - [8:0] K_MIN (64), [24:16] K_MAX (256)
   * - 0x090
     - REF_BASE
     - pending
     - [31:8] (0), [7:0] read as zero
   * - 0x094
     - REF_STRIDE
     - pending
     - [23:8] (0x1E), [7:0] read as zero
   * - 0x098
     - DMA_LIMIT
     - pending
     - [3:0] LA_MAX (8), [11:8] WR_MAX (8)
   * - 0x09C
     - REF_BASE_B
     - pending
     - [31:8] base of buffer 1 (0), [7:0] read as zero (release 1.4)
   * - 0x0A0
     - STATS_ZONE
     - pending
     - [11:0] WIDTH (480), [27:16] HEIGHT (270)
   * - 0x0A4
     - MC_VEC
     - pending
     - [8:0] DX signed (0), [22:16] DY signed (0), in steps of two pixels (release 1.4)
   * - 0x0B0
     - PWL_NSEG
     - pending
     - [4:0] DEC (1), [12:8] ENC (1), [20:16] REF (1)
   * - 0x0B4
     - CLIP2_LO
     - pending
     - [15:0] T_lo of c2 in split frames (0xE000)
   * - 0x0B8
     - CLIP2_HI
     - pending
     - [15:0] T_hi of c2 in split frames (0xF000)
   * - 0x0BC
     - CLIP2_GAIN
     - pending
     - [15:0] GAIN (1), [20:16] SHIFT (4), of c2 in split frames
   * - 0x0C0
     - STAGGER_VS
     - pending
     - [3:0] 1 to 8 (8)
   * - 0x0C4
     - RATIO_VS
     - pending
     - [15:0] unsigned 9.7, long to very short (0x8000)
   * - 0x0C8
     - LEAN_LEVEL2
     - pending
     - [23:0] (0x80_0000)
   * - 0x0CC
     - LFM
     - pending
     - [5:0] MIN (16)
   * - 0x0D0 + 4ch
     - MOT2_A0..3
     - pending
     - [23:0] unsigned 16.8 (0)
   * - 0x0E0 + 4ch
     - MOT2_B0..3
     - pending
     - [31:0] (0)
   * - 0x0F0
     - BLACK_S01
     - pending
     - low-gain capture in split frames: [15:0] channel 0 (0), [31:16] channel 1 (0)
   * - 0x0F4
     - BLACK_S23
     - pending
     - [15:0] channel 2 (0), [31:16] channel 3 (0)
   * - 0x0F8
     - BLACK_VS01
     - pending
     - small-photodiode capture in split frames: [15:0] channel 0 (0), [31:16] channel 1 (0)
   * - 0x0FC
     - BLACK_VS23
     - pending
     - [15:0] channel 2 (0), [31:16] channel 3 (0)
   * - 0x100 + 8i
     - DEC_SEG_i_A
     - pending
     - [11:0] START_CODE (0), [19:16] SHIFT (4)
   * - 0x104 + 8i
     - DEC_SEG_i_B
     - pending
     - [15:0] START_VALUE (0)
   * - 0x180 + 8i
     - ENC_SEG_i_A
     - pending
     - [11:0] START_CODE (0), [20:16] SHIFT (12)
   * - 0x184 + 8i
     - ENC_SEG_i_B
     - pending
     - [23:0] START_VALUE (0)
   * - 0x200 + 8i
     - REF_SEG_i_A
     - pending
     - [15:0] START_CODE (0), [20:16] SHIFT (12)
   * - 0x204 + 8i
     - REF_SEG_i_B
     - pending
     - [27:0] START_VALUE (0)
   * - 0x300 + 4n
     - counter n
     - RO, write clears
     - [15:0] saturating count (0), see `Counters`_
   * - 0x1000 to 0x1FFF
     - statistics window
     - RO, core
     - see `Statistics window`_

Any other address, and any address that is not a multiple of 4, ends with ``PSLVERR`` and zero
read data. Writes to RO registers are ignored
without an error.

Access timing
-------------

Every transfer has exactly one wait state, except a read of the statistics window. The block samples
a transfer in its first access clock, in which ``PREADY`` is low, and completes it in the next
clock. ``PREADY``, ``PRDATA`` and ``PSLVERR`` are driven from registers, and no path runs from an
APB input to an APB output.

A read returns the value that the register holds in its first access clock, so an event or an
increment in that clock or later is not seen. A write takes effect at the end of the clock in which
the transfer completes, and its value is held from the next clock.

Status
------

STATUS shows where the block stands in the frame sequence. ``INPUT_ACTIVE`` follows the frame at the
input, ``HEAD_ACTIVE`` the frame in the pipeline, and ``BLANKING`` the time between the end of one
frame and the start of the next. In the table, the start-of-frame beat of a frame is taken in clock
s, the beat that ends its last legal line (see `Frame completion`_) in clock i, and the frame ends in
clock e as defined under `Flow control <DMA flow control_>`_ (the clock of the last output beat, or
two clocks after the last write response if that is later). A bit listed as set from a clock reads 1 in a read whose
first access clock is that clock or later.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set
     - cleared
   * - 0
     - INPUT_ACTIVE
     - from clock s + 3, the clock after the frame's line start, for a frame committed with
       ``ENABLE`` 1
     - from clock i + 3, when the frame is complete, and from the clock in which ``FRAME_BAD`` is
       raised for the frame, because a bad frame accepts no more lines. A start of frame that cuts an
       unfinished frame keeps the bit set for the new frame
   * - 1
     - HEAD_ACTIVE
     - when the head takes the frame, in clock s + 4, or in clock e + 2 of the previous frame's end
       e when that is later
     - from clock e + 1. A bad frame that stops without ``FRAME_DONE`` ends when its last pixel has
       left the block (see `Bad frames`_), and the bit is cleared in the clock after that
   * - 2
     - BLANKING
     - from clock e + 1 when ``INPUT_ACTIVE`` is 0 by then, which includes a bad frame that ends
       without output
     - from clock s + 3 of the next frame committed with ``ENABLE`` 1
   * - 3
     - STOPPED
     - in the stopped state of the Q-channel
     - when the stopped state ends

For one frame with the block idle at its start of frame, STATUS therefore reads 0x04 before clock
s + 3, 0x01 in clock s + 3, 0x03 from clock s + 4, 0x02 from clock i + 3 while the output drains, and
0x04 again from clock e + 1, with the mode bits below added while ``HEAD_ACTIVE`` is set. In the
front variant, a frame that filters or writes its reference has not ended while write responses are
outstanding after its last output beat, so ``HEAD_ACTIVE`` stays 1 and ``BLANKING`` 0 until then.
A frame committed with ``ENABLE`` 0 sets none of the bits and leaves ``BLANKING`` set.

No APB transfer completes in the stopped state (see `Q-channel`_), so a read held through it is
sampled after the exit, in the clock before ``qacceptn`` rises, and ``STOPPED`` always reads 0.
Software learns of the stopped state from the Q-channel itself.

.. list-table:: Reset values
   :header-rows: 1

   * - reset
     - INPUT_ACTIVE
     - HEAD_ACTIVE
     - BLANKING
     - STOPPED
   * - ``aresetn``
     - 0
     - 0
     - 1
     - 0
   * - ``presetn`` alone
     - unchanged
     - unchanged
     - unchanged
     - unchanged

While ``aresetn`` is asserted, a STATUS read ends with ``PSLVERR`` and zero data (see `Reset`_).
After the release, STATUS reads 0x04 (REF_VALID and the mode bits are 0) and keeps that value while
the rest of a sensor frame cut by the reset is discarded. ``presetn`` resets none of the bits,
because they follow the core, and a read after its release shows the frame that ran through it.

``LINEAR``, ``TRIPLE`` and ``SPLIT`` give the mode in which the frame at the head of the pipeline
runs, after any fallback, and all three are 0 while ``HEAD_ACTIVE`` is 0.

.. list-table::
   :header-rows: 1

   * - mode
     - ``LINEAR``
     - ``TRIPLE``
     - ``SPLIT``
   * - linear
     - 1
     - 0
     - 0
   * - dual
     - 0
     - 0
     - 0
   * - triple
     - 0
     - 1
     - 0
   * - split dual
     - 0
     - 0
     - 1
   * - split triple
     - 0
     - 1
     - 1

The head takes a frame as soon as the frame before it has ended and its start of frame has been
committed, so a frame can reach the head before its fallback is decided. The three bits change in a
clock in which ``HEAD_ACTIVE`` changes or the head moves on to the next frame, and, when the frame at
the head falls back, in the clock after the line that caused the fallback starts, which is the clock
in which its ``LINEAR`` or ``DUAL`` event is raised. They change in no other clock. A read returns the
bits of its first access clock, as for every register.

Configuration sets
------------------

The pending set is committed at the first beat of every input frame (the beat with ``TUSER[0]``),
unless ``SHADOW.HOLD`` is set: the pending set is copied to the frame set, which the input side
uses for that frame. When the pipeline starts that frame, after the previous frame has ended, the
frame set is copied to the pipeline set, which every stage after the stagger buffer uses. Each
frame therefore runs on the configuration committed at its own start of frame. With HOLD set, the
frame set keeps its value and the frame reuses it.

The commit clamps values: ``RATIO`` below 0x0080 becomes 0x0080 and above 0x8000 becomes 0x8000,
``WIDTH`` is limited to 8 to 3840 with bits [2:0] cleared (clearing them is a clamp too), ``HEIGHT`` to 3 to 4094, ``STAGGER`` to
1 to 32 and then to the clamped ``HEIGHT - 1``. ``REF_BASE``, ``REF_BASE_B`` and ``REF_STRIDE``
enter the configuration set as byte values, with their low eight bits zero.

A frame committed as a triple frame (``TRIPLE`` 1, ``LINEAR`` 0) is clamped further, after the
values above. ``RATIO_VS`` below the clamped ``RATIO`` becomes ``RATIO``, and above 0x8000 becomes
0x8000. ``STAGGER_VS`` is limited to 1 to 8 and then to ``min(32, HEIGHT - 1) - STAGGER`` with the
clamped ``HEIGHT`` and ``STAGGER``. When that limit is below 1 (``STAGGER`` of 32, or of
``HEIGHT - 1``), no triple order fits, and the frame is committed as a dual frame: its ``TRIPLE``
bit in the frame set is 0, and ``STAGGER_VS`` counts as clamped, as does a ``RATIO_VS`` outside
its range. These clamps do not apply to dual
and linear frames, which ignore ``STAGGER_VS`` and ``RATIO_VS``.

A frame committed as a split frame (``SPLIT`` 1, ``LINEAR`` 0) uses neither ``STAGGER`` nor
``STAGGER_VS``, so neither is clamped for it and neither raises ``CFG_ERR``, whatever its value. A
split triple frame clamps ``RATIO_VS`` to the clamped ``RATIO`` to 0x8000 as a triple frame does,
and a split dual frame ignores it. ``CLIP2_LO``, ``CLIP2_HI``, ``CLIP2_GAIN``, ``BLACK_S`` and
``BLACK_VS`` take every value and are never clamped, like ``CLIP_LO``, ``CLIP_HI``, ``CLIP_GAIN`` and
``BLACK_LEVEL``. Each clamp raises ``CFG_ERR``. The pending registers read back
what software wrote.

A frame committed with ``CTRL.MC`` and ``TNR_EN`` set in the front variant (release 1.4) limits
the DX field of ``MC_VEC`` to -128 to 128 and the DY field to -32 to 32, both read as two's
complement. Each field is clamped on its own, raises ``CFG_ERR`` and counts as one clamped value,
so a commit can clamp up to eight values. Every other frame, and every frame of the companion
variant, ignores ``MC_VEC``, which is then never clamped.

An APB write is part of a commit when it completes in a clock before the commit. A write that
completes in the clock of the commit is not part of it. It lands in the pending set after the copy,
and the next commit takes it.

Events and interrupt
--------------------

.. list-table::
   :header-rows: 1

   * - bit
     - event
     - bit
     - event
   * - 0
     - FRAME_START: a frame was committed
     - 8
     - OVERFLOW: no free stagger slot at a line start
   * - 1
     - FRAME_DONE: a frame left the output
     - 9
     - ECC_SEC: a single-bit error was corrected
   * - 2
     - FRAME_BAD: a frame became bad
     - 10
     - ECC_DED: an uncorrectable word was read
   * - 3
     - TRUNC_LINE
     - 11
     - AXI_ERR: a read or write error response
   * - 4
     - LONG_LINE
     - 12
     - CFG_ERR: a value was clamped at commit
   * - 5
     - SOF_ERR: early start of frame or extra row
     - 13
     - Q_DENY: a quiescence request was denied
   * - 6
     - ORDER_ERR
     - 14
     - LINEAR: automatic linear mode was entered
   * - 7
     - GAP_ERR
     - 15
     - DUAL: a triple frame fell back to dual
   * -
     -
     - 16
     - REF_FMT: a reference format error (front)

Events are raised as follows. TRUNC_LINE and LONG_LINE are raised for every such line of an
enabled frame, also after the frame has become bad. The order check keeps counting the lines of a
bad frame until the next start of frame, so an extra row after the frame's last legal line still
raises SOF_ERR, and a fallback whose line arrives after the frame has become bad still raises
LINEAR or DUAL. ORDER_ERR and GAP_ERR are raised for a frame's
first fault only. SOF_ERR is raised for every extra row and every early start of frame. OVERFLOW is
raised when a frame that has not yet started in the pipeline is dropped. When a start of frame
makes the cut frame bad and the new frame turns bad in the same clock, one FRAME_BAD event and one
count stand for both. A frame committed with ``ENABLE`` 0 raises FRAME_START for its commit and no
other event and counts no clamped value, but its start of frame still applies the early-start and drop rules to
the frame before it. The line that starts with the start-of-frame beat is long row 0 whatever
``TUSER[2:1]`` says. LINEAR and DUAL are raised in the clock after the line that caused the
fallback starts, at most once a frame. A line that starts in the clock in which the line-gap limit expires raises no gap
error.

``EVENT`` bits are set by events and cleared by writing 1. FRAME_START is raised on every commit,
also under ``SHADOW.HOLD``. CFG_ERR is raised one clock after the commit that clamped. When a write of 1 completes in the
clock of a new event, the bit stays set. ``irq`` is a registered OR of ``IRQ_STATUS``, so it follows a
change one clock later.

Counters
--------

.. list-table::
   :header-rows: 1

   * - n
     - counts
     - n
     - counts
   * - 0
     - frames done
     - 8
     - stagger buffer words corrected
   * - 1
     - FRAME_BAD events
     - 9
     - stagger buffer words uncorrectable
   * - 2
     - truncated lines
     - 10
     - line buffer words corrected
   * - 3
     - long lines
     - 11
     - line buffer words uncorrectable
   * - 4
     - early starts of frame and extra rows
     - 12
     - AXI read error responses
   * - 5
     - order errors
     - 13
     - AXI write error responses
   * - 6
     - line-gap errors
     - 14
     - clamped values (up to six a commit, eight with ``CTRL.MC``)
   * - 7
     - overflows
     - 15
     - reference format errors (front)

Counters stop at 0xFFFF. A read returns the count held in its first access clock, before any
increment in that clock. A write of any value, with any ``PSTRB``, clears the counter, and an
increment in the clock in which the write completes leaves it at the size of that increment.

Error injection
---------------

Writing 1 to an ``ECC_INJECT`` bit arms it. The next word written to that memory has data bit 0
inverted (single) or data bits 0 and 1 inverted (double) after its check bits are computed, and the
bit then clears. A word holds eight codes of one line in column order, the code of the lowest column
in data bits 11:0, so the error lands in the two low bits of that code. The stagger buffer bits apply to the next word written of any exposure. For the
line buffers, ``LBUF_SINGLE`` and ``LBUF_DOUBLE`` apply to the next word written to any line of the
long or short exposure. When both are armed and a long and a short word are written in one clock,
the long word takes the double error and the short word the single one. Otherwise the long word is
served first and the other bit waits for the next write. ``LBUF_VS_SINGLE`` and ``LBUF_VS_DOUBLE``
apply to the next word written to a very-short line, and when both are armed the double error is
served first.

Statistics window
-----------------

.. list-table::
   :header-rows: 1

   * - offset
     - content
   * - 0x1000 + 4b
     - long histogram bin b
   * - 0x1400 + 4b
     - short histogram bin b
   * - 0x1800 + 4z
     - zone z clipped long count, z = 8 x zone row + zone column
   * - 0x1900 + 4z
     - zone z short count at or above ``CLIP_HI`` (``CLIP2_HI`` in split frames)
   * - 0x1A00
     - [0] VALID: the bank's frame was sent whole, without fill pixels. [1] VS_VALID: VALID, and the frame ran as a triple
       or split triple frame
   * - 0x1C00 + 4b
     - very-short histogram bin b, zero when VS_VALID is 0

The two banks swap at frame end. The finished bank can be read from the next start of frame until
the following frame end. A read waits for the statistics unit, takes its answer into the response
registers and completes in the next clock, so it has at least one wait state. A read that is
waiting when the banks swap returns the bank it started on. The running bank starts every frame from zero. A bad frame that ends without
FRAME_DONE (see `Bad frames`_) leaves the banks as they were, and its partial counts are dropped. Offsets from 0x1A04
to 0x1BFC end with ``PSLVERR``. A read ends with ``PSLVERR`` and zero data when blanking or the core
reset holds in its first access clock or in any clock in which it waits, and a read answered before
then completes normally. Writes end with ``PSLVERR``.

Errors and recovery
===================

.. list-table::
   :header-rows: 1

   * - event
     - action
   * - truncated line
     - line dropped, frame bad
   * - long line
     - beats discarded up to ``TLAST`` or the next start of frame, frame bad
   * - early start of frame, extra row that starts by the clock of the frame's end
     - frame bad; the start of frame starts the next frame
   * - order error, line-gap error
     - frame bad
   * - no free slot at a line start
     - line dropped, overflow, frame bad
   * - a start of frame while the previous frame has not yet started in the pipeline
     - the previous frame is bad and is dropped whole, overflow
   * - ECC single-bit error
     - corrected and counted
   * - ECC double-bit error
     - counted, ERROR on the pixels whose taps include the word (see below), event
   * - AXI read or write error response
     - BYPASS from the next pixel issued to the end of the frame, no new reads, event. A write
       error also invalidates the reference
   * - ratio, width, height or stagger out of range, in triple frames ``RATIO_VS`` or
       ``STAGGER_VS``, in split triple frames ``RATIO_VS`` (split frames never clamp
       ``STAGGER``), and in frames with ``CTRL.MC`` and ``TNR_EN`` either field of ``MC_VEC``
     - clamped at commit, ``CFG_ERR``
   * - exposure id 3, except on the start-of-frame line
     - line dropped, order error, frame bad

A bad frame accepts no more lines until the next start of frame and frees its slots. Its statistics
bank is marked invalid if it sent fill pixels, and the reference is invalid for the next frame. A bad frame no longer
filters, so its fill pixels never wait for reference data.

Every error applies to the lines of each exposure alike. An uncorrectable word read from the stagger
buffer is written into the line buffer with its check
bits poisoned, so it stays uncorrectable while it is in the window. ERROR is set on every output
pixel with a tap taken from a decoded code of an uncorrectable word, and the tap takes the
uncorrected data. Poisoned words are not counted again by the line buffer counters. The ECC counters count words
read with an error, so an error stored in a line buffer word is counted each time that word is read
(twice for a line buffer word, which two head rows read).

Reset
=====

Each reset pin is synchronized to ``aclk`` on both edges. Its assertion reaches the registers three
clock edges after the pin falls, and its release two clock edges after the pin rises. Between the
second and third edge of an assertion, the early copy of the reset stops every transfer from one
reset domain into the other (commits and event captures), so an asynchronous reset of one domain
never corrupts the other. A reset must therefore be held low for at least four clocks, with the
clock running.

.. list-table::
   :header-rows: 1

   * - reset
     - what it resets
     - behaviour while asserted and after release
   * - ``aresetn`` alone
     - stream ports, every buffer, frame and pipeline sets, AXI master, statistics
     - ``TREADY`` and ``TVALID`` low, AXI ``VALID`` and ``READY`` low. APB accesses to STATUS and
       the statistics window end with ``PSLVERR`` and zero data, including one already waiting.
       Other registers work. An output row in progress is cut short. The frame cut by the reset
       raises no event and is not counted. After release the core waits for a start of frame,
       which commits the pending set. The reference is invalid.
   * - ``presetn`` alone
     - pending set, SHADOW, EVENT, IRQ_ENABLE, ECC_INJECT, counters
     - ``PREADY`` low, so no APB transfer completes. The running frame continues on its frame and
       pipeline sets, and the next commit takes the reset values (so ``ENABLE`` is 0).

The Q-channel is reset only while both pins are low. A reset of one domain alone leaves its state
as it is, so a block that was stopped stays stopped, with ``qacceptn`` low, until ``qreqn`` rises.

``PREADY`` is held low from the early copy of ``presetn``, one clock before the reset reaches the
registers, so a transfer in progress then completes after the release. A STATUS or window access
whose first access clock sees the early copy of ``aresetn`` low ends with ``PSLVERR``. A commit is
blocked for as long as ``presetn`` is asserted, so a start of frame in that time keeps the previous
frame set. A reset is released when its synchronized copy rises, two clock edges after the pin. An
access whose first access clock is the first clock after the release is sampled normally and
completes one clock later. ``TREADY`` rises with the release of ``aresetn``, so a beat offered in
the first clock after the release is taken.

Q-channel
=========

The block is quiescent between frames when the output frame has ended (last beat accepted and, in
the front variant, every write response returned), the reference tracker is empty, no input frame
has started and no APB transfer is in progress. A frame committed with ``ENABLE`` 0 never counts as
started, so a request can be accepted between its lines.

``qreqn`` passes a two-stage synchronizer, so the block acts on a change of ``qreqn`` in the second
clock after the clock edge that samples it (the decision clock). A request that meets quiescence
with ``s_axis_tvalid`` low in the decision clock is accepted: ``qacceptn`` falls at the end of that
clock, and the block enters the stopped state. Quiescence also needs the intake empty, so a beat
taken in the clock before the decision clock denies the request, and so does a beat taken two
clocks before it, unless that beat belongs to a frame committed with ``ENABLE`` 0 and carries no
start of frame. The intake is not empty while the core is in reset either, so a request is denied
then, and ``qactive`` is high in the first clock after a core reset ends. Any other request is denied (``qdeny`` rises at the end of the decision clock and
a ``Q_DENY`` event is raised), and ``qdeny`` falls after ``qreqn`` rises. While stopped, ``TREADY``
and ``PREADY`` are low and no SRAM is accessed. A read held through the stopped state is sampled
after the exit, so ``STATUS.STOPPED`` always reads 0. A rising ``qreqn`` ends the stopped state at
the end of its decision clock, and ``qacceptn`` rises one clock later.

``qactive`` is high while ``s_axis_tvalid`` or ``PSEL`` is high or a frame is in flight. A frame is
in flight while any condition of quiescence other than the APB one is unmet, and this term reaches
``qactive`` one clock later, from a register. An APB access or a sensor beat therefore asks the
clock controller to wake the block, and an APB access in the stopped state completes after the exit.
``s_axis_tvalid`` and ``PSEL`` reach ``qactive`` through gates only, because the controller may stop
the clock once it has accepted a request, and a registered ``qactive`` could then never rise.

The sensor cannot be stalled, so the controller must end quiescence before the next start of frame.
A frame whose first beat arrives while stopped loses beats, is reported bad, and the next frame is
taken normally.

Power
=====

Every data register loads only when its stage holds valid data. Each unit has its own clock gate,
enabled only when the active mode uses the unit and the unit holds data. Dual frames stop the
very-short line buffer plane with its decoders, stage 2 (its motion detector and merge) and the
update path of the very-short histogram. Linear frames stop all of these and also the short line
buffer plane and the stage-1 motion detector. Split frames stop both motion detectors, and split
dual frames also stop the very-short plane with its decoders, stage 2 and the update path of the
very-short histogram. A frame that does not use the temporal filter stops
it and the reference DMA, and ``STATS_EN`` 0 stops the statistics. A frame that falls back
(`Automatic fallback`_) stops the units of the mode it runs in. A frame without ``REF_COMP``
stops the reference encoder, decoder and length table, and a compressed frame that does not filter
stops the decoder. Blanking runs from
frame end to the next start of frame. In blanking every SRAM sleeps and is not accessed, and only
the APB path, the Q-channel and the input watch are clocked.
