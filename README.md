# Meissa-ISP

Meissa-ISP is a staggered-HDR merge and temporal noise-reduction subsystem for an 8.3-megapixel
automotive front camera (3840 x 2160 at 60 frames per second). It pairs the long and short lines
of a staggered sensor, and in triple frames a third, very short exposure, or the two or three
captures of each row of a split-pixel sensor with dual conversion gain, decodes the
piecewise-linear companding of each, and merges each pixel by saturation, motion and LED flicker
into 24-bit linear, one pixel per clock at 575 MHz. The design is written in
SystemVerilog for the ASAP7 reference flow. In the front variant each merged pixel is then filtered
recursively against a 16-bit reference frame in DRAM, which an AXI4 master reads ahead and writes
back in place, or, with motion compensation, reads at a global vector's displacement from one of
two buffers and writes to the other.

```
                     +--------------------------------- msa_core ---------------------------------+
 s_axis (48b) ------>| msa_rx --> msa_stagger ---------> msa_lbuf ------> msa_merge:              |
 4 codes/beat,       |            (SRAM ring, 44 lines,  (line SRAMs of  msa_sat -----+           |
 L, S, VS lines      |             order check, rows of   three planes,  (clip maps,  v           |
 (staggered or split)|             2 or 3 lines, head,    PWL decode,    Sn, VSn)  msa_motion    |
                     |             credits)               3x3 taps)      msa_blend (stage 1)      |--+
                     |                                                   msa_motion2, msa_blend2  |  |
                     |                                                   (stage 2, triple frames) |  |
                     |                              msa_stats <-- msa_sat (histograms, zones)     |  |
 APB4 <------------->| msa_ctrl (registers, pending/frame/pipeline sets, events, Q-channel)      |  |
 Q-channel, irq <----|                                                                           |  |
                     +---------------------------------------------------------------------------+  |
                                                                                                    |
   front:      -> msa_tnr (reference decode, gain, blend, reference encode) -> output FIFO -> m_axis
                     ^ reference codes        | codes to write                      (32b: side byte,
                     |                        v                                      24-bit value)
                  msa_refdma (16-entry tracker, read buffer of two rows, write buffer,  <-> AXI4 (128b)
                              MC window and reference position, two length-table banks)
   companion:  -> msa_pwl_enc (12-bit PWL) -> output FIFO -> m_axis (16b: 4 flags, 12-bit code)
```

## Features

- AXI4-Stream input of four 12-bit companded pixels per beat, with start of frame, exposure id and
  line end, never stalled.
- Stagger buffer of 44 line slots in SRAM with SECDED, holding up to 32 lines of stagger in
  companded form, and an exact line-order check that catches a lost line of any exposure.
- Triple frames: a third, very short exposure trailing the short one by 1 to 8 lines (at most 32
  lines behind the long), merged in a second stage of the same form with its own clip weight from
  the short exposure, ratio and noise model.
- LED-flicker mitigation: a pixel whose shorter exposure is darker with enough confidence leans to
  the longer exposure, and where the longer exposure's own value is clipped, the shorter one is
  raised to its clip floor, in each stage.
- Split-pixel frames: the high-gain, low-gain and small-photodiode captures of each row, taken over
  one exposure window, arrive row by row in the three exposure slots and are merged by the clip
  ramps of the same cascade, with a black level per capture and CFA channel and clip thresholds of
  their own for the low-gain capture. Both motion detectors stop in these frames.
- Automatic and forced linear mode for single-exposure frames, and automatic dual mode for triple
  and split triple frames that arrive without the very short exposure or small photodiode.
- Piecewise-linear decode of up to 16 segments, exact to 16-bit linear, with black level per CFA
  channel and a programmable 2x2 phase (RGGB, RCCB).
- Line buffers that hold the 12-bit codes, with SECDED, mirrored borders and SRAM sleep.
- Clip weight from the 3x3 same-colour maximum of the long exposure with a soft ramp, short
  normalization by a 9.7 ratio from 1 to 256, noise-model motion confidence, and a merge that
  returns the long value exactly where the short weight is zero.
- APB4 registers with a pending set committed at start of frame, a pipeline set that travels with
  its frame, saturating error counters, ECC error injection and a level interrupt.
- Per-exposure 256-bin log histograms (three in triple frames) and clipped-pixel counts in an
  8 x 8 zone grid, double buffered and read through an APB window.
- Front variant: recursive temporal filter `((256 - k) prev + k cur) / 256` with the gain k
  from the difference against a noise model, a 16-bit companded reference with four fraction bits,
  and a reference DMA with a 16-entry tracker, look-ahead reads two rows ahead, per-register caps
  on look-ahead reads and writes, one entry kept for the read the pipeline needs now, and a waiting
  write granted ahead of a look-ahead read. An AXI
  error bypasses the filter for the rest of the frame.
- Lossless reference compression in the front variant (`CTRL.REF_COMP`): each reference row is
  coded alone in blocks of 8 with a 5-bit width and prediction from two columns left, never takes
  more than its uncompressed length thanks to a raw start kept with its length in an on-chip table
  of 4,094 rows, and is decoded back at one code per clock, so the output is the same as with the
  uncompressed reference. A corrupt row raises a reference format error and stops filtering for
  the rest of the frame.
- Motion compensation in the front variant (`CTRL.MC`, release 1.4): each frame filters every pixel
  against the reference pixel that a global vector from software points to (`MC_VEC`, steps of two
  pixels, DX -128 to 128 and DY -32 to 32), reading one of two reference buffers (`REF_BASE` and
  `REF_BASE_B`) and writing the other, with the buffer that holds the reference shown in
  `STATUS.BUF`. Only the needed rows are read, uncompressed frames skip bursts that hold no needed
  column, compressed frames read needed rows whole and drop the codes outside the window, and
  pixels without a reference position pass unfiltered with BYPASS. Turning MC on or off costs no
  frame, and frames with `CTRL.MC` clear behave as in release 1.3.
- AMBA Q-channel for quiescence between frames.
- A clock gate per unit, and enables on every pipeline register. The very-short plane, stage 2
  and the very-short histogram's update path stop outside triple and split triple frames, both
  motion detectors stop in split frames, and the reference encoder, decoder and length table stop
  in frames without `REF_COMP` (the decoder also in frames that do not filter). The vector logic
  stops in frames without MC, and each length-table bank sleeps unless the frame reads or writes
  its buffer.

The specification of the ports, registers and arithmetic is [doc/interface.rst](doc/interface.rst),
and the review of the architecture with the test of each finding is
[doc/design_review.rst](doc/design_review.rst). The register header is [sw/msa_regs.h](sw/msa_regs.h).

## Release

This tree is release 1.4: release 1.3 with the fixes that follow it, and motion compensation of the
temporal filter from one global vector per frame (specification section "Motion compensation
(front)"), with the fixes that its first two sign-offs (RTL of commits `09c84b9` and `a3d8d46`) left
to make. It was signed off again on the RTL of commit `8e19631` with the layout settings of commit
`5940dbb`, unchanged since release 1.3: `make synth`, `make pnr`, `make lec` and `make gates` on the
synthesized and the routed netlists of both tops, and `make fullframe`, each passing on its first
run, with the figures below that name that commit. The layouts are new runs of the whole flow, so
no change-order script or patch belongs to them. The later commits change `rtl/` only in an
assertion, which synthesis does not read, and in one comment: `make synth` on commit `694190a`
gave netlists byte-identical to those of `8e19631`, and was not run after the comment changed.

The fixes since the first sign-off: a frame committed with `ENABLE` 0 raises no `CFG_ERR` and adds
no clamped value to counter 14, and two assertions of the reference DMA that fired on legal input
once a frame had stopped filtering check filtering frames only. Since the second sign-off, in both
variants:

- The stagger unit runs from the first enabled commit after a core reset. The first frame after a
  core reset, cut by a start of frame committed with `ENABLE` 0 one or two clocks later, now raises
  `FRAME_BAD`, `SOF_ERR` and `OVERFLOW`, and leaves `STATUS` at `BLANKING` and the block able to
  quiesce. The reference DMA runs from the pipeline set alone, because it starts only at the
  pipeline start.
- A Q-channel request denied while `aresetn` alone is asserted raises `Q_DENY` and the interrupt.
- A statistics window read cut short by blanking in a frame with `STATS_EN` 0 keeps the statistics
  clock until the read has retired, so a Q-channel request in the blanking after it is accepted.

The specification states what the design already did in four places: the statistics `VALID` bit
marks a bank whose frame was sent whole without fill pixels, a split triple frame falls back to
split dual on a long line in the place of very-short row 0, that place is given by the line counts
once a line has broken the order, and a bad frame sends no row after the one in which it stops.
Earlier it corrected one sentence on reads after an error response and stated ten rules that a
reader had to guess.

Since release 1.3, a bad frame of every cause ends its input activity when `FRAME_BAD` is raised,
so the block can be quiesced in the blanking after it. A length-table entry is checked at its
look-up. The reference tracker grants a waiting write ahead of a look-ahead read, which changes only
the order of AXI address requests. The reference decoder and encoder stop their clocks while they
wait, and the DMA's hand-written queues now use `msa_fifo`, which gained a synchronous flush. A
frame that filters or writes its reference now ends in the clock of its last output beat when the
DMA has drained by then, so `STATUS.HEAD_ACTIVE` clears in the clock after it and rises for a
waiting frame one clock later, as the specification's "Status" gives. Up to release 1.3 both came
one clock late after such frames. Output, DRAM contents and byte counts of every test of release
1.3 are unchanged.

Motion compensation adds `CTRL.MC`, `MC_VEC` with its clamp, `REF_BASE_B` and `STATUS.BUF`, a
descriptor that each frame fixes at its entry (vector, read and write buffer, table banks), the
window read sequence with skipped bursts and the row limit, the head's reference position with
unfiltered pixels outside the frame, the decoder's drop of codes outside the window, and a second
bank of the length table (two more SRAM macros in the front). The temporal filter itself needed no
change, because the filter bit that travels with each pixel already gives k = 256 and BYPASS. The
head's reference flags stop in an empty window, and the row counts of compressed frames without MC
stand still in frames with MC. Every test of release 1.3 passes unchanged.

## Repository

| folder | contents |
| --- | --- |
| rtl/ | the design, one module per file, and the file lists `msa_front.f` and `msa_companion.f` (synthesis) and `msa_sim_front.f` and `msa_sim_companion.f` (with the SRAM macro models) |
| dv/ | testbenches: `unit/` per unit, `tb/` and `top/` for both tops, `model/` the bit-exact reference model, `scripts/` the scene generator and the double-precision model, `macros/` simulation models of the ASAP7 SRAM macros, `mutants/` the planted-fault table, `coverage/` the coverage set and its exclusions, `gate/` the netlist runs, `formal/` the proofs |
| doc/ | specification, design review and test plan |
| syn/ | timing constraints, and the layout configuration of each top in `syn/pnr/` |
| sw/ | register header |
| tools/ | the commands of the synthesis, layout, simulation and equivalence tools, with their versions ([tools/README.rst](tools/README.rst)) |

## Running

The test command is `make ci`, which runs `make lint`, `make test`, `make elab`, `make mutants`,
`make formal` and `make coverage` side by side, each with as many jobs as the machine has cores,
and ends with the wall-clock and processor time of each stage and a line `N passed, N failed`.
Known failures are listed in `dv/known_failures.txt` (simulation) and
`dv/coverage/known_failures.txt` (coverage runs) with their reasons. They run, are named on the
line before the totals, and do not fail the run. `.ci/run` installs what is missing and calls
`make ci`. The simulation tests keep the simulator's built models in `build/test/.cache` and start
the longest tests of the last run first.

The proofs run at a lower priority than the other stages, because they have no time-out and the
coverage runs have a wall-clock one. On this 8-core machine, `.ci/run` took 69.3 minutes and 437.8
processor minutes in a clean clone of commit `aae1705` with an empty HOME: 1,066 checks passed and 0
failed, with `order_count_wrap` run as a known failure. The stages took, in wall-clock and
processor minutes: proofs 68.9 and 73.8, coverage 66.6 and 179.2, planted faults 31.0 and 42.2,
simulation tests 26.5 and 155.4, lint 4.3 and 0.3, elaboration 0.4 and under 0.1. On commit
`694190a` the same machine had taken 42 minutes and 272.2 processor minutes for 1,064 checks; the
processor time of every stage rose by half or more while the checks grew by two, so the machine
was slower during this run, which was not measured apart. This misses the aim of 30 minutes (see
the known issues). Pinned to two cores
(`taskset -c 0,1`, clean clone, empty HOME, nothing else running), `.ci/run` took 145.7 minutes
and 284.1 processor minutes on commit `bb52898`, with the same 1,064 checks passing: proofs 145.6
and 39.5, coverage 133.2 and 147.9, simulation tests 65.3 and 77.9, planted faults 32.6 and 18.6,
lint 1.3 and 0.1. This is beyond the two hours of CI on such a machine (see the known issues).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each top |
| `make test` | every test line of `dv/**/*.tests` in the simulator, in parallel; `make test TESTS=NAME` runs one |
| `make elab` | synthesis elaboration of each top, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make coverage` | line and branch coverage of `rtl/*.sv` in Verilator over the coverage set (`dv/coverage/tests.txt`, `TESTS=` to choose), with the exclusions of `dv/coverage/exclusions.txt`; fails below 90% or on a cover point of the test plan that no test hits |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv` against their unit tests, one check each ([dv/mutants/README.rst](dv/mutants/README.rst)) |
| `make formal` | SymbiYosys proofs of the line order, slot ownership, pair release, the reference tracker, the demand read and the reference codec's round trip at small sizes ([dv/formal/README.rst](dv/formal/README.rst)), side by side |
| `make synth` | synthesis of each top at the ASAP7 slow corner against `syn/msa.sdc` (not in CI) |
| `make pnr` | synthesis, then place and route of each top under OpenROAD-flow-scripts from `syn/pnr/TOP/config.mk`, failing on an unrouted net, a router DRC violation or negative setup or hold slack at the WC or BC corner (not in CI) |
| `make gate-synth`, `make lec`, `make gates` | synthesis that keeps the stages for the equivalence check, the equivalence of each netlist to its RTL, and each netlist from unknown values through reset and through the basic, triple LFM and split basic tests of its variant and, in the front, the compressed-reference equality test; `NETLIST=routed` takes the netlists of `make pnr` (not in CI) |
| `make fullframe` | the targets on whole 3840 x 2160 frames, dual with 32-line stagger, triple with STAGGER 24 and STAGGER_VS 8, and split triple, and in the front dual frames with `REF_COMP` set on a scene and on random reference codes, from `dv/top/full_frame.list` (not in CI) |

Python 3 with NumPy generates the scenes. The tools used are listed in tools/README.rst.

## Measured results

Unless a row names another revision, the rows of `make fullframe`, `make synth`, `make pnr`,
`make lec` and `make gates` were measured on the RTL of release 1.4 after its fixes (commit
`8e19631`), and every other row on the RTL of release 1.3 (commit `b0526f7`). The rows of earlier RTL are kept where a later
row refers to them.

| figure | target | result | measured by |
| --- | --- | --- | --- |
| throughput, full 3840 x 2160 dual frames, STAGGER 32 (blanking cut to 8 line times), read latency uniform in 50 to 1,000 clocks, sink ready 95% | one pixel per clock on every active line, no input loss | 1.0000 pixel per ready clock on every one of 4,320 front rows (two frames, the filter on in the second) and 2,160 companion rows, 0 of 8,294,400 and 4,147,200 beats lost | `make fullframe` |
| throughput, full 3840 x 2160 triple frames, STAGGER 24, STAGGER_VS 8, LFM on, otherwise as above | as above | 1.0000 pixel per ready clock on every row, 0 of 12,441,600 and 6,220,800 beats lost | `make fullframe` |
| throughput, full 3840 x 2160 split triple frames, CTRL.MOTION and LFM set, split black levels and CLIP2 thresholds set, otherwise as above | as above | 1.0000 pixel per ready clock on every row, 0 of 12,441,600 and 6,220,800 beats lost | `make fullframe` |
| throughput, full 3840 x 2160 dual frames with `REF_COMP` set, on the scene of the dual run and on random reference codes, otherwise as the dual run | as above | 1.0000 pixel per ready clock on every one of 4,320 rows in each run, 0 of 8,294,400 beats lost | `make fullframe` |
| bit exactness, full frames | every output beat equal to the bit-exact model | dual, triple, split triple and both compressed runs: 16,588,800 front beats and 16,588,800 reference codes, 8,294,400 companion beats, 0 differ in each | `make fullframe` |
| reference traffic, full frames | 2 bytes read and 2 written per pixel of a filtering frame | 2.0000 read and 2.0000 written (16,588,800 bytes each) in dual, triple and split triple frames; the first frame, which has no valid reference, 0 read and 2.0000 written | `make fullframe` |
| compressed reference, full frames: DRAM contents and traffic | every stored row equal to the model's encoding, padding included, and its codes decoded back; 16 x sum of row lengths read and written | scene: 13,288,256 and 13,290,528 stored bytes, 0 differ, every row coded to its end; 1.6021 bytes per pixel written in the first frame, 1.6021 read and 1.6023 written in the filtering frame. Random codes: every one of 2,160 rows at W/8 beats (2,109 with raw start 0), 0 of 16,588,800 bytes differ, 2.0000 read and 2.0000 written. The scene's noise comes from the test's own random stream since the fixes after release 1.3, so the stored bytes differ from that release's run (13,288,128 and 13,290,496, 2,104 rows with raw start 0) | `make fullframe` |
| motion compensation, full 3840 x 2160 dual frames: three frames with `CTRL.MC` set, at DX +128 and DY -32 uncompressed and at DX -128 and DY +32 with `REF_COMP` set, on a scene that moves by the vector from frame to frame, buffer 1 32 MiB above buffer 0, otherwise as the dual run | one pixel per clock on every active line, no input loss | 1.0000 pixel per ready clock on every one of 6,480 rows in each run, 0 of 12,441,600 beats lost | `make fullframe` |
| motion compensation, full frames: bit exactness, both buffers and traffic | every output beat and reference code equal to the model; both buffers equal to the model's; the traffic of the specification's read window | 24,883,200 output beats and as many reference codes in each run, 0 differ; both buffers equal to the model at the end (8,294,400 codes each uncompressed, 816,640 and 830,341 stored beats compressed), `STATUS.BUF` 1 as in the model. Uncompressed: 2,096 needed rows of 28 bursts (64 of 2,160 rows and 2 of 30 bursts a row skipped), 15,024,128 bytes read (1.8114 per pixel) and 16,588,800 written (2.0000) in each filtering frame, each equal to the figure worked out from the vector. Compressed: 1.5087 and 1.5291 bytes per pixel read and 1.5753 and 1.6017 written in the two filtering frames, equal to 16 x the stored lengths of the needed rows 64 to 2,159 | `make fullframe` |
| power, blanking and stopped detectors, full frames | zero enables and SRAM accesses | zero enables, SRAM accesses and SRAM awake clocks in blanking in both variants and every mode, also with MC, and zero enables of both motion detectors in the split runs | `make fullframe` |
| throughput, 3840-wide rows cut to 40 | as above | 1.0000 pixel per ready clock, 0 beats lost, both variants; with the filter on, no bubble in 120 rows | `make test TESTS='top_*_throughput'` |
| throughput, triple frames, 3840-wide rows cut to 40, STAGGER 24, STAGGER_VS 8 | as above | 1.0000 pixel per ready clock, 0 beats lost, both variants; with the filter on, no bubble in 72 rows | `make test TESTS='top_*_triple_throughput top_front_triple_tnr_throughput'` |
| throughput, split dual and split triple frames, 3840-wide rows cut to 24 | as above | 1.0000 pixel per ready clock, no bubble in 48 rows, 0 beats lost, both variants; with the filter on, no bubble in 72 rows | `make test TESTS='top_*_split_targets top_front_split_tnr_targets'` |
| merge accuracy, noise-free static scenes | within 1 LSB or 2^-12 relative for 99.9% of pixels | dual: 100% of 121,856 pixels. Triple: 100% of 44,544 pixels. Split dual and split triple: 100% of 47,104 pixels | `make test TESTS='top_front_accuracy top_front_triple_accuracy top_front_split_accuracy'` |
| LED flicker, PWM LED scene over 8 frames | with LFM on, no interior LED pixel that the long exposure saw lit darker than its radiance or CLIP_HI | LFM on: 0 of 856 interior LED pixels dark. LFM off: 598 of 856 dark | `make test TESTS=top_front_triple_lfm_led` |
| monotone ramp through both transitions, RATIO 1, 16 and 256, RATIO_VS at RATIO and 256 | the drop bounds of the specification | largest drops 0, 2, 0, 0 and 0 LSB against bounds of 2, 66, 1, 5 and 128 | `make test TESTS=top_front_triple_ramp` |
| monotone ramp through both transitions in split triple frames, RATIO 1, 4, 16 and 256, RATIO_VS at RATIO and 256 | the drop bounds of the specification | largest drops 0, 2, 0, 0, 0, 0 and 0 LSB against bounds of 2, 66, 1, 17, 1, 5 and 128 (RATIO 1, 1/256, 4, 4/256, 16, 16/256, 256) | `make test TESTS=top_front_split_ramp` |
| frame drain after the last input line of a split triple frame, sink ready 95% | within blanking (about four line times) | last output beat 2.93 line times (front) and 2.98 (companion) after the last input beat, quiescence accepted after 2.95 and 2.98 | `make test TESTS='top_*_split_drain'` |
| head rate at a constant 1,000-clock latency on both channels, 3840 wide, with a waiting write granted ahead of a look-ahead read (RTL of commit 8b64e0a) | measured and stated (the architecture estimates about 0.94) | 1.0000 pixel per clock with the sink always ready (0.9887 on the RTL of release 1.3), 0.9491 with the sink ready 95% (the sink's own limit), 0 beats lost | `make test TESTS='top_front_tnr_rate_1000*'` |
| denoising, static noisy scene, k = 1/4 (K_MIN = K_MAX = 64), 16 frames, 3840 x 40 | residual within 10% of sqrt(k / (2 - k)) = 0.378 of the input noise | 0.381 (ratio 1.008) | `make test TESTS=top_front_tnr_denoise` |
| compressed reference, throughput, 3840 wide, STAGGER 32, rows cut to 40, read latency uniform in 50 to 1,000 clocks, sink ready 95%, noisy scene | one pixel per clock on every active line, no input loss | 1.0000 pixel per ready clock, no bubble in 120 rows, 0 beats lost | `make test TESTS=top_front_comp_throughput` |
| compressed reference, random reference codes, as above | as above, and every row stored at W/8 beats | no bubble inside a row, 0 beats lost, every row 480 beats | `make test TESTS=top_front_comp_raw_rows` |
| compressed reference, random codes at a constant 1,000-clock latency on both channels, sink and memory always ready (RTL of commit 8b64e0a) | the head rate of uncompressed frames (design review row 32) | 1.0000 pixel per clock compressed and 1.0000 uncompressed on the same frames (0.9864 against 0.9904 on the RTL of release 1.3, a known failure then) | `make test TESTS=top_front_comp_raw_rows_1000` |
| compressed reference, denoising, static noisy scene, k = 1/4, 16 frames, 3840 x 40 | residual within 10% of 0.378 of the input noise | 0.381 (ratio 1.008), as uncompressed | `make test TESTS=top_front_comp_denoise` |
| compressed reference traffic, bytes per pixel read and written in a filtering frame (reported, no target) | at most 2 each, the uncompressed figure | flat 0.079 and 0.079, ramp 0.685 and 0.685, noisy static scene after 16 frames 0.609 and 0.609, natural moving scene 1.608 and 1.608, random codes 2.000 and 2.000 | `make test TESTS='top_front_comp_traffic_flat top_front_comp_traffic_ramp top_front_comp_denoise top_front_comp_throughput top_front_comp_traffic_random'` |
| compressed reference, DRAM contents and traffic | every stored row bit for bit equal to the model's encoding, padding included; 16 x sum of row lengths read and written | equal in every compressed frame of every test, checked by the memory model | `make test TESTS='top_front_comp_* top_front_refcomp_*'` |
| output with REF_COMP set and clear | the same output stream | identical over eight frames at widths 384, 8 and 1,000 | `make test TESTS='top_front_comp_equal*'` |
| motion compensation, throughput, 3840 wide, STAGGER 32, three frames of 40 rows with a reference position plus 2 abs(DY), read and write latency uniform in 50 to 1,000 clocks, sink ready 95% (RTL of commit 125b0f7) | one pixel per clock on every active line, no input loss | 1.0000 pixel per ready clock, no bubble inside a row, 0 beats lost: uncompressed at (DX, DY) = (128, 32), (-128, -32), (128, -32), (-128, 32), (3, -1) and (0, 0); compressed at (128, 32), (-128, -32) and (0, 0) on the noisy scene and on random reference codes | `make test TESTS='top_front_mc_throughput_* top_front_mc_comp_throughput_* top_front_mc_comp_random_*'` |
| motion compensation, bytes per pixel read in a filtering frame of the throughput runs (reported, no target) | per needed row at most its uncompressed length | uncompressed 0.718 at the corners (28 of 30 bursts of each of the 40 needed rows of 104), 1.905 at (3, -1), 2.000 at (0, 0); compressed noisy 0.616 at the corners and 1.602 at (0, 0); compressed random codes 0.769 at the corners (30 bursts a needed row) and 1.925 at (0, 0) | as above |
| motion compensation, denoising, noisy scene moved by DX 3, DY -1 every frame, k = 1/4, 16 frames, 1920 x 64, over rows 30 to 63 and columns 0 to 1829 (RTL of commit 125b0f7) | residual within 10% of sqrt(k / (2 - k)) = 0.378 of the input noise, as the static scene | 0.3823 (ratio 1.012) with the matching vector; 8.209 (21.7 times the target) with `CTRL.MC` clear | `make test TESTS='top_front_mc_denoise top_front_mc_denoise_off'` |
| motion compensation, output, both buffers and traffic against the model, and frames with MC set at a zero vector against the same frames with MC clear (RTL of release 1.4) | equal, bit for bit | equal in every checked frame of the 64 top-level MC tests, including vectors of each sign, zero, the limits and no overlap at widths 256, 384, 1,000 and 3,840, compressed and uncompressed; zero-vector frames give the output, bytes and bursts of the same frames without MC | `make test TESTS='top_front_mc_*'` |
| power, decoder of the compressed reference waiting for read beats at a constant 1,000-clock latency (RTL of commit 8b64e0a) | zero enables in a clock with nothing to move | 0 of 1,014 waiting clocks with the decoder's clock gate enabled (1,014 of 1,014 on the RTL of release 1.3) | `make test TESTS=top_front_comp_power` |
| power, stopped units in linear, dual and split frames, and the filter and DMA in frames without TNR_EN and in the companion | zero enables and SRAM accesses | zero, including the very-short plane, stage 2 and the very-short histogram in dual, split dual and linear frames fed three exposures, and both motion detectors in split frames | `make test TESTS='top_*_power top_*_tnr_power top_*_triple_scene_power top_*_triple_vs_in_dual top_*_split_power top_*_split_targets'` |
| planted faults (`make ci` on commit aae1705) | every fault killed or proved equivalent, at most two waived | 68 rows (51 before motion compensation, M65 to M72 over its lines, M73 to M76 over the later changes of the row counts, M77 to M80 over the stagger unit's run flag, the capture of the Q-channel's denial and the statistics clock of a dropped window read, M81 over the dual fallback of a bad frame): 62 killed, 4 proved equivalent (M01, M02, M24, M74), 2 waived (M03, M22) | `make mutants` |
| RTL line and branch coverage in Verilator, both variants, 95 top-level tests (`make ci` on commit 694190a) | 90% each | line 97.5% (944 of 968 points), branch 97.3% (1,770 of 1,820), with the exclusions of `dv/coverage/exclusions.txt` | `make coverage` |
| cover points of the test plan (`make ci` on commit 694190a) | every point hit | 222 of 222 hit | `make coverage` |
| proofs (`make ci` on commit 694190a) | every task passes | 25 of 25, among them the five tasks of frames with MC: no frame writes the buffer it reads, and the reserved entry serves the demand read on the MC read sequence, bounded at small sizes | `make formal` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock, with buffer trees of signals that reach 16 or more data pins, one run (commit 8e19631) | no negative slack | front +276.1 ps (196,151 cells, 79 SRAM macros), worst path from WREADY (bit 144 of the AXI response port) into the write-data skid buffer; companion +330.4 ps (147,567 cells, 69 macros), worst path from `m_axis_tready` into the statistics unit; the netlists byte-identical to those of `make gate-synth`, of the layouts, and of a second run on commit `694190a` | `make synth` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock, with buffer trees of signals that reach 16 or more data pins, one run (commit a3d8d46) | no negative slack | front +335.1 ps (198,258 cells, 79 SRAM macros), worst path from WREADY (bit 144 of the AXI response port) into the write-data skid buffer; companion +334.6 ps (148,641 cells, 69 macros), worst path from `m_axis_tready` into the statistics unit; the netlists byte-identical to those of `make gate-synth`, of the layouts, and of a second run on commit `bcb4f37` | `make synth` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock, with buffer trees of signals that reach 16 or more data pins, three runs (release 1.4 before its fixes, commit 09c84b9) | no negative slack | front +308.4 ps in each run (194,975 cells, 79 SRAM macros), worst path from RRESP bit 1 of the AXI response port into the statistics unit; companion +312.1 ps in each run (146,938 cells, 69 macros), worst path from `m_axis_tready` into the statistics unit; the three netlists of each top byte-identical | `make synth` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock, one run of each top (RTL of commit 125b0f7, with motion compensation) | no negative slack | front +331.4 ps (195,105 cells), worst path from the reference decoder's state into the DMA's clock gate; companion +312.1 ps (146,938 cells), worst path from the Q-channel state to `s_axis_tready` | `make synth` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock, front only, one run (RTL of commit 8b64e0a) | no negative slack | front +353.9 ps (189,738 cells), worst path from `m_axis_tready` into the statistics unit | `make synth TOPS=msa_front_top` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock, with buffer trees of signals that reach 16 or more data pins, three runs (release 1.3, commit b0526f7) | no negative slack | front +332.8 ps in each run (194,716 cells, 77 SRAM macros), worst path from WREADY (bit 144 of the AXI response port) into the write-data skid buffer; companion +361.5 ps in each run (148,286 cells, 69 macros), worst path from `m_axis_tready` into the statistics unit; the three netlists of each top byte-identical | `make synth` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock, release 1.2 RTL, three runs | no negative slack | front +350.0 ps in each run (174,444 cells, 75 SRAM macros), worst path the stagger RAM's write enable; companion +305.8 ps in each run (145,853 cells, 69 macros), worst path from `m_axis_tready` into the statistics unit | `make synth` |
| synthesis after the shared arithmetic package, release 1.1 RTL with only that change, three runs | slack unchanged by a change that changes no logic | front +313.9 ps and companion +155.1 ps in each run, netlists identical to those before the change | `make synth` |
| layout at 575 MHz, WC and BC corners, layout settings of commit `5940dbb` (commit 8e19631) | every net routed, no router DRC violation, no negative setup or hold slack, a minimum and a maximum delay on every port | front: 215,817 cells without macros (3,332 hold buffers) and 79 macros, 200,513 um² in a 358,763 um² core, setup +204.5 ps WC and +481.5 ps BC, hold +44.5 ps WC and +5.6 ps BC, 0 DRC, 0 of 224,157 nets unrouted, 604 port bits with both delays. Companion: 163,764 cells (3,015 hold buffers) and 69 macros, 173,197 um² in a 310,020 um² core, setup +338.4 ps and +521.0 ps, hold +22.2 ps and +8.5 ps, 0 DRC, 0 of 170,502 nets unrouted, 170 port bits with both delays. Both on their first run | `make pnr` |
| layout at 575 MHz, WC and BC corners, layout settings of commit `5940dbb` (commit a3d8d46) | every net routed, no router DRC violation, no negative setup or hold slack, a minimum and a maximum delay on every port | front: 216,063 cells without macros (3,564 hold buffers) and 79 macros, 200,164 um² in a 359,054 um² core, setup +223.0 ps WC and +458.0 ps BC, hold +36.5 ps WC and +12.0 ps BC, 0 DRC, 0 of 224,389 nets unrouted, 604 port bits with both delays. Companion: 165,422 cells (2,208 hold buffers) and 69 macros, 173,069 um² in a 310,320 um² core, setup +285.3 ps and +504.4 ps, hold +48.8 ps and +12.9 ps, 0 DRC, 0 of 171,736 nets unrouted, 170 port bits with both delays. Both on their first run | `make pnr` |
| layout at 575 MHz, WC and BC corners, layout settings of commit `5940dbb` (release 1.4 before its fixes, commit 09c84b9) | every net routed, no router DRC violation, no negative setup or hold slack, a minimum and a maximum delay on every port | front: 221,726 cells without macros (3,085 hold buffers) and 79 macros, 201,283 um² in a 358,439 um² core, setup +192.6 ps WC and +523.0 ps BC, hold +33.2 ps WC and +3.7 ps BC, 0 DRC, 0 of 230,339 nets unrouted, 604 port bits with both delays. Companion: 162,435 cells (1,769 hold buffers) and 69 macros, 172,498 um² in a 310,020 um² core, setup +123.5 ps and +548.7 ps, hold +28.3 ps and +13.0 ps, 0 DRC, 0 of 169,248 nets unrouted, 170 port bits with both delays. Both on their first run | `make pnr` |
| layout at 575 MHz, WC and BC corners, layout settings of commit `5940dbb` (release 1.3, commit b0526f7) | as above | front: 214,413 cells without macros (2,985 hold buffers) and 77 macros, 193,383 um² in a 345,910 um² core, setup +312.9 ps WC and +504.8 ps BC, hold +29.5 ps WC and +10.3 ps BC, 0 DRC, 0 of 222,284 nets unrouted, 604 port bits with both delays (second run; the first left 2 DRC violations). Companion: 162,991 cells (2,168 hold buffers) and 69 macros, 172,739 um² in a 310,110 um² core, setup +263.8 ps and +484.1 ps, hold +48.5 ps and +12.9 ps, 0 DRC, 0 of 169,447 nets unrouted, 170 port bits with both delays | `make pnr` |
| the combinational qactive path after layout, companion, release 1.1 RTL before its last two changes | within the 40% of the period that the port budgets leave | +369.8 ps from `s_axis_tvalid` and +420.5 ps from PSEL at WC setup, +70.6 ps at BC hold | `make pnr` |
| hold buffers from the port timing model, release 1.0 RTL | ports timed as the flops behind them see the clock | front 34,981 with the ports on the ideal clock, 807 with the ports timed from the block's own tree (146,870 cells); companion 34,659 and 1,454 (113,951 cells) | `make pnr` |
| equivalence of each netlist to its RTL, whole tops | proved | synthesized and routed netlists of both tops proved equivalent (exit 0), with RTL x values held free and the clock and reset glitch rule off (tools/README.rst) | `make lec`, `make lec NETLIST=routed` |
| netlists from unknown values through reset | every control output known | pass for the synthesized and routed netlists of both tops | `make gates`, `make gates NETLIST=routed` |
| basic, triple LFM and split basic tests on the netlists, and on the front's a compressed filtering test and a compressed MC test | pass | `top_*_basic`, `top_*_triple_lfm`, `top_*_split_basic`, and in the front `top_front_comp_equal` and `top_front_mc_signs_comp` (every sign of DX and DY back to back, `REF_COMP` set), pass on the synthesized and routed netlists of both tops, with the ASAP7 cell models and no timing | `make gates`, `make gates NETLIST=routed` |

## Known issues

- A start of frame committed with `ENABLE` 0 in the clock in which the line-gap limit of the frame
  before it expires raises `GAP_ERR` for that frame, while an enabled start of frame in the same
  clock does not, because only the enabled one starts a line. The specification's rule names a
  line that starts, so both meet it.
- The tests `top_front_bad_read_*`, in which a filtering frame turns bad while the output waits for
  a later row's reference, take the pixel where `BYPASS` starts from the output and check only
  that it follows `FRAME_BAD`, because the clock in which a pixel is issued cannot be seen at the
  ports. Their sweep must cross
  the return of the frame's last read, but they do not see whether that return meets the head's
  pass of its slot. The unit tests `refdma_bad_at_return*`, `refdma_stop_at_return` and
  `refdma_mc_stop_at_return` fail unless it does.
- A Q-channel request decided in the clock between the second and third edge of an `aresetn`
  assertion, while a frame is in flight, is denied and its `Q_DENY` event is captured, as for any
  denial through the rest of the core reset. The specification's Reset section stops event
  captures in that clock and its Q-channel section raises `Q_DENY` for every denial, so it does not
  settle this clock. The unit test of the control unit requires the capture there, and
  `top_*_reset_events_sweep` and `_edge` print the outcome of that clock without checking it.
- The order check adds `STAGGER` to its 12-bit short-line count, and the sum wraps once at least
  4,096 minus `STAGGER` short lines of a frame have been counted. While fewer than `HEIGHT` long
  lines are counted, which happens then only in a bad frame, a short line can be taken as in the
  place of very-short row 0 and raise `DUAL` where the specification's "Automatic fallback" places
  none. `order_count_wrap` (HEIGHT 40, STAGGER 8, STAGGER_VS 1: long row 0, then 4,090 short lines)
  fails on it with `DUAL` at the 4,090th short line, and is listed in `dv/known_failures.txt`. After
  such a `DUAL` the frame can complete without its very-short lines, so later lines raise `SOF_ERR`
  as extra rows and the next start of frame raises none. That was seen in a probe of the order
  check, not in a test. The sum of the very-short count and `STAGGER_VS` wraps the same way at a
  `HEIGHT` of 4,089 or more. It changes the exposure that the order check expects only after an
  earlier order error, when the stagger unit already masks the order check's order errors and
  stores, so it has no effect outside the order check. This was found by reading the stagger unit,
  not by a test. The frame is bad in every such case. The design was not changed, because a change
  would need a new sign-off.
- Counter 4 also counts the `SOF_ERR` of the first beat lost or discarded after a core reset in
  mid-frame, while the specification's Counters table names only early starts of frame and extra
  rows for it. `top_*_reset_events_mid_frame` accepts 0 or 1 there.
- A statistics window read cut short by blanking keeps the statistics clock running for up to two
  clocks of blanking while the read retires, also in frames with `STATS_EN` 0, and makes no SRAM
  access. The specification's Power section names only the APB path, the Q-channel and the input
  watch as clocked in blanking. No planted fault lies on that gate term in `msa_core`, because the
  planted faults run against unit tests. Without the term `top_*_stats_quiesce_off` fails, in both
  variants.
- `make synth` was sensitive to changes of the RTL that change no logic, because synthesis left the
  buffer trees of wide nets to layout and timed some of them unbuffered. After the split-frame
  predicate moved into the package, the front missed by 14.0 ps on an address register of the
  stagger buffer that drove its 33 macros through one inverter (also before compression). The
  synthesis script now builds the buffer trees of signals that reach 16 or more data pins
  (tools/README.rst). With it the front passed with +157.5 ps on the compression RTL before the
  predicate change (worst path from `s_axis_tvalid` into the commit of the frame set) and with
  +332.8 ps in three runs on the RTL of release 1.3 (worst path from WREADY into the write-data
  skid buffer), +308.4 ps at the first sign-off of release 1.4, +335.1 ps on commit `a3d8d46` and
  +276.1 ps on commit `8e19631`, on the same path in the last two, so the figure still moves by some 175 ps between builds of RTL that differ little. It does not
  compare with the figures of earlier releases.
- On eight cores, `.ci/run` misses its aim of 30 minutes: 42 minutes on commit `694190a` and 69.3 on commit `aae1705` (see
  "Running"), against 23.7 minutes on commit `0a22224` and 72.0 minutes on commit `a84e520` on the
  same kind of machine, which ran several times slower at the time of the second. The coverage
  stage is the critical path. Verilator took 12 to 13 minutes to build its two models while the
  other stages held the cores (3.5 processor minutes between them), and their compilation 16 more,
  before its 95 runs. The processor time of the whole run, 272.2 minutes, is itself above what
  eight cores give in 30 minutes.
- Pinned to two cores, `.ci/run` took 145.7 minutes on commit `bb52898` (see "Running"), beyond
  both its aim of 75 minutes and the two hours that CI allows a two-core machine. Its processor
  time alone, 284.1 minutes, needs 142 minutes of two cores. The last two-core run inside the
  limit took 77.1 minutes and 151.5 processor minutes on commit `3b5e550`, with fewer tests, of
  which coverage took 69.5 and simulation tests 46.4 processor minutes against 147.9 and 77.9 now.
  The cause of that growth was not looked into.
  The coverage stage is the largest: Verilator compiles the two testbenches at -O0 (41 processor
  minutes) and runs the coverage tests several times slower than the simulator. Compiling at -O1
  cost 4.3 times the compile time, and the coverage runs do not repeat all the checks of the
  simulator's runs (two-state values, fewer assertion operators), so both sets are kept. No test,
  check, planted fault, proof or cover point was removed, and no test that measures a target was
  shortened. The proofs, which run at a lower priority, finished last, after 145.6 minutes for
  39.5 processor minutes.
- The full-frame runs of motion compensation cover two vectors, DX +128 and DY -32 uncompressed
  and DX -128 and DY +32 compressed, on three frames each. The compressed scene keeps every row
  coded to its end, so rows stored at W/8 beats meet MC only in the cut-height tests. The
  denoising figure with motion comes from 16 frames of 1920 x 64.
- A reading of the MC RTL before the sign-off left these points unchanged. The decoder's clock-gate
  enable depends in the same clock on the error bit of the AXI read response, and the front's worst
  path in synthesis now starts at that bit (+308.4 ps, into the statistics unit). The descriptor
  forms the row offset with a one-cycle 7 x 16 multiply, because its five steps leave no spare
  clock to spread it. `msa_refdma_mc` registers again the width, height, stride and compression bit
  that `msa_refdma` holds (41 flops), and its reference-column walker repeats the structure of
  `msa_refdma_walk`. The head's reference flags still step in frames with MC that do not filter
  (the first after a reset, `REF_VALID` 0, a key change), because the frame's filtering state does
  not reach `msa_refdma_mc`. In compressed frames with MC `a_lead_bound` checks nothing, because
  the row counts stand still there. The reading raised, and did not settle, whether the head of a
  compressed frame at DX < 0 can leave an output row before the last bursts of its reference row
  are granted, which two bound checks would report. Its probes did not reach that case, and the
  compressed full-frame run at DX -128 passed with those checks bound.
- The frame end of a filtering frame now follows the `m_axis_tready` handshake in the same clock,
  as that of a frame without `TNR_EN` always did, so the head's exit from a frame is combinational
  from that port.
- No planted fault lies in `msa_refdma_mc`, because the draws over the lines of MC fell in other
  files. No unit test checks how far ahead compressed frames read, and the DMA's unit testbench,
  whose head takes pixels without row gaps, shows the head waiting after row 0 in compressed frames
  at width 640 on 2 of 6 seeds (the test that kills M73 runs at 768). At the top level the line
  gaps of the sensor cover this.
- The bound buffer checks of the reference DMA tell the two buffers apart by address, so they are
  weaker where software makes the buffers overlap, and a frame after one that wrote nothing, such as
  the first after a reset, has no check of its read buffer.
- The proofs of motion compensation are bounded (depth 24 to 32) on frames of one to three rows of
  8 or 16 pixels, so a frame with a vertical vector is proved only to its third row and a
  compressed frame with MC does not reach its writes. At these sizes every row is one burst, so a
  burst skipped at either end of a row, a burst cut by the window and a demand read in the last free
  tracker entry are reached only in simulation. The bound on the wait for a demand read is checked
  in the proofs only, because in simulation a read-buffer place can wait for the filter's latency.
  The proofs of frames with MC build their model without the `-sat` option of the optimizer, with
  which the prover's front end crashed in 5 of 10 builds (dv/formal/README.rst).
- A compressed frame with MC that filters and whose window is empty keeps the bank of its read
  buffer awake for the frame although it makes no access to it (about 20,000 clocks at 256 x 12).
  The specification only rules out accesses, so the power test does not decide this frame.
- The rule that the first pixel of a frame with MC enters no earlier than five clocks after the
  frame enters the pipeline is not checked. It cannot be seen at the ports: the specification
  gives no latency from the head to `m_axis`, a pixel with a reference position waits far longer
  for its read, and one without carries BYPASS whenever it enters. The proofs of the reference DMA
  assume the wait rather than prove it.
- The register image that the top-level tests write holds `MC_VEC` and `REF_BASE_B`, like the
  registers of releases 1.1 and 1.2, only once a test uses them, so every MC test writes
  `REF_BASE_B` in every frame because it is part of the reference key. A test that left it out
  would fail on a frame that the model and the design filter differently.
- The register test's commit model (`regs_commit` in `dv/tb/tb_top_regs.svh`) clamps as the front
  does, so a companion register test that set `CTRL.MC`, `TNR_EN` and an out-of-range `MC_VEC`
  would be predicted wrongly; none does.
- The unit bench of the read side alone (`tb_refdma_rd_mc`, tests `refdma_mc_seed*` and others) does not bind the DMA's bound
  checks, which run in the bench of the whole DMA and at the top level.
- The hold-buffer counts of release 1.0 (34,981 and 34,659) were read from that release's layout
  as timing-repair buffers, and the later counts are the instances named `hold*` in the routed
  netlist, so the comparison is not strictly like for like.
- The ports are timed from the clock's arrival at one register of the block's own tree (the
  sampling stage of the APB reset synchronizer). That register sits near the early end of the
  tree, and the 80 to 100 ps of spread across the tree is covered only by the clock uncertainty.
  Synthesis reads the reference pin as the clock port itself, and a reference that it cannot find
  would only be a warning there (the layout stops on it).
- The gate-level runs use no timing (no SDF), and only the basic, triple LFM and split basic tests
  of each variant, and in the front the compressed-reference equality test and
  `top_front_mc_signs_comp`, run on the netlists. At 256 x 16 the limit and no-overlap vectors of
  that MC test leave empty windows, so six of its frames read the reference through a shifted
  window.
- The front's layout closes with a signal-net blockage on M5 over a strip behind the pins of every
  register file (tools/README.rst, "Layout"). The position of the column alone, with the nearest M5
  track 21 nm outside the pins, still left 1,071 router DRC violations on the RTL of release 1.1,
  so the 9 to 26 nm rule of the earlier layouts did not explain them. Only the layout with the strip
  has closed, so whether the strip alone suffices was not tested. On the RTL of release 1.3 the
  front's first layout still left 2 violations on the M5 track just outside the pins of one
  statistics register file, where two tie nets reached neighbouring write-data pins through vias
  0.144 um apart. The strip now takes in that track, and both tops routed clean with it; other
  netlists may still find such spots. The BC hold slack of the layouts of commit `8e19631` is
  +5.6 ps in the front and +8.5 ps in the companion (+12.0 ps and +12.9 ps on commit `a3d8d46`,
  +3.7 ps and +13.0 ps at the first sign-off of release 1.4, +10.3 ps and +12.9 ps in release 1.3),
  below the 15 ps that the hold repair aims for. The companion's WC setup slack moved from
  +263.8 ps (release 1.3) to +123.5 ps (first sign-off of release 1.4), +285.3 ps (commit
  `a3d8d46`) and +338.4 ps (commit `8e19631`) on RTL that changed little between them; the cause was not looked into, and the figure is taken to move from build to build like
  the synthesis slack.
- Planted faults M03 and M22 survive and are waived with reasons (dv/mutants/waived.tsv); no proof
  of their equivalence was run.
- The tracker's safety and progress are proved unbounded at 8 entries and bounded to depth 10 at
  16 entries, and the demand read of the whole DMA is proved bounded to depth 30 on frames of up to
  3 rows of 8 or 16 pixels with its SRAMs replaced by models. The progress of row release is
  proved only to depth 40 with 8-pixel lines, and slot ownership with three line queues only at
  3 slots (at 4 slots the prover gave no answer in 21 minutes). The line-gap watchdog is outside
  the proofs. The bounds at full width and the real pipeline latency are covered by simulation
  only.
- Verilator checks `disable iff` only at the assertion's own clock, so a multi-clock assertion in a
  unit whose clock can stop across a core reset can fail in the coverage build on an attempt from
  before the reset. Every assertion with `|=>` in such a unit, and the forward latency check of
  `msa_tnr` (`|-> ##24`), now starts from registered antecedents that the reset clears. Those of
  the control unit and of `msa_refdma_valid`, which run on the ungated clock, keep their form with a
  comment. The coverage build passed all 23 tests that reset a domain in mid-traffic, and
  `top_front_stress_tnr_s3` once the filter's check was rewritten. The assertions with `$past` or
  `$stable` on gated clocks (`msa_lbuf_plane`, `msa_tnr`, `msa_blend2`, `msa_motion`, `msa_motion2`)
  were examined too: each samples a history that begins after a valid or busy flag that the reset
  clears, so none can reach back across a reset, and each keeps its form with a comment. The 31
  tests that reset a domain in mid-traffic passed in the simulator and in the coverage build with
  assertions on.
- Lines carry no row number, so a lost long line in forced linear mode, a lost short line in the
  short-only tail of a dual frame and a lost very-short line in the very-short-only tail of a
  triple frame are found only at the next start of frame or by the line-gap watchdog. Rows built
  from the shifted lines leave the block before the frame is marked bad, so a consumer must drop a
  frame that ends without FRAME_DONE.
- No cover point sees an ECC error in a very-short stagger slot, because no signal at a unit port
  tells which exposure a corrected stagger word belongs to. `top_*_triple_ecc_stagger` checks such
  errors through the counters and the ERROR flags of the affected pixels.
- The bit-exact model's line order does not cover line lengths or gaps. In the ECC tests only one
  flagged pixel per case has a value that depends on the inverted bits (the pixel whose centre tap
  reads the code), so the other flagged pixels are checked for their ERROR flag and exact value
  only.
- At a constant 1,000-clock latency on both channels the head keeps 1.0000 pixel per clock with an
  always-ready sink, now that a waiting write is granted ahead of a look-ahead read. The unit
  testbench of the DMA, whose head takes pixels with no row gaps, measures 0.9448 pixel per clock
  in the same condition (`refdma_rate_1000`, 0.91 before the change of order). That is above the
  sensor's line rate, so no input is lost, but it shows that the tracker then runs nearly full.
- The full-frame runs do not compare the histograms and zone counts with the model, and the
  memory model keeps every reference frame, so a run of more than two full frames grows by about
  0.4 GB a frame.
- Every register access takes one wait state, because the APB response is registered. `qactive`
  stays combinational from `s_axis_tvalid` and `PSEL`, for the reason given in the specification's
  Q-channel section.
- The unit tests of `msa_ctrl`, `msa_rx` and `msa_stagger`, and those added for three exposures
  and for split-pixel frames to `msa_lbuf`, `msa_stats`, the order checker and the merge units,
  were written by their designers. The split register map of the top-level register tests was also
  updated by the designer of the control unit. The top-level tests, written from the specification alone, are the independent
  check of these units.
- Counter saturation at 0xFFFF and a counter access in the clock of an increment are checked only
  in the control unit test, not at the top level.
- The reset synchronizers have no reset of their own, so the synchronized resets are unknown for
  the first three clocks after power-up. The testbenches switch assertions on only after that.
- The filter's latency (`TNR_LATENCY`, 24 clocks) is stated both in `msa_tnr` and in the front top,
  which sizes the output FIFO from it. The filter refuses to elaborate when the two differ.
- The top-level testbench draws every value from named generators seeded from `+test`, `+seed` and
  the stream's name (the test's stimulus, the sensor model, the sink, the AXI memory model and the
  stress tests' stall process), so the order in which the simulator starts processes no longer
  changes any stimulus. A test line that differs from another only by its seed carries `+seed`. The
  seed of a line without `+seed` is only the simulator's own seed, which no longer reaches the
  stimulus, so a `*_random_init` line (seeds 5 to 21) draws the stimulus of the same test at seed 1
  and differs from it only in its random start state. The unit testbenches still draw from the
  simulator's own streams.
- In a split triple frame the stage-2 clip floor and F2 still use `CLIP_HI`, not `CLIP2_HI`. This
  has no effect because f2 is 0 in split frames, as the specification states.
- After a fallback from triple to dual, or from split triple to split dual, the run enables of the
  very-short plane, stage 2 and the stage-2 detector stay set from the pipeline set, as in
  release 1.1. Their clock gates stay closed because no pixel of the frame enters them, and the
  power tests count zero enables there.
- The scenes of `top_*_split_basic` and `top_*_split_power` come from a random scene filler; under
  Verilator one such scene left c2 outside its ramp, so the clip test now uses a fixed scene.
- The split-pixel statistics are checked at top level in split triple and split dual frames of one
  size, and the full-frame split runs cover split triple frames only (split dual at full size was
  not run).
- The specification now gives a line's start as two clocks after its first beat at the input
  port, where the intake presents it to the order check, which is where the design had always
  counted it. `top_*_fallback_clock` and `top_*_split_fallback_clock` check the LINEAR and DUAL
  events, the interrupt and the STATUS mode bits in exactly those clocks.
- A presetn pulse at long line 8 of a dual frame at STAGGER 1 was once seen to leave the
  frames-done counter at 0. `top_*_reset_apb_frame_end` pulses presetn at 16 points around a frame
  end, with a counter read in the first clock after the release, and passes in both variants and
  both simulators. The earlier reading was not reproduced.
- Reference format errors from a table entry (length 0 or above W/8, raw start above W/8) cannot
  be made from DRAM contents, because the table is written only by the encoder. The top-level
  tests `top_front_comp_table_zero` and `top_front_comp_table_raw` make them by forcing the
  table's read data in the clock of one look-up. The force reaches into the design, so they do not
  run on netlists. Because the read side now checks every entry at its look-up and passes no bad
  entry on, the decoder's own check of the entry can no longer be reached from the read side, and
  only the decoder's unit tests exercise it.
- The assertions of the reference DMA that restated the logic they guard were replaced by checks
  of independent properties (the demand read and its ID from the AR and R ports, a compressed row
  filtered only after all its reads have returned at R, the order of the decoder's blocks, one
  format error a frame, every AW address from the frame's start, stride and row, the encoder's
  width from the residuals) or removed (`a_demand_oldest`, `a_demand_waits`, `a_block_width`,
  `a_charge_at_block`). Some weaker ones remain: the decoder's `a_head_distance` recomputes a distance from the same registers, and
  `a_aw_address` accepts
  in compressed frames either the next burst of a row or the start of the next row after any full
  burst, so it does not count a row's bursts against its length (the memory model does).
- The assertions bound into the reference DMA in simulation (`dv/tb/msa_refdma_checks.sv` and
  `dv/tb/msa_refdma_rd_checks.sv`) report through the simulator's error count, not the
  testbench's, so a top-level run in which one fires still prints the testbench's pass line. The
  run fails on the simulator's exit status.
- The AXI memory model holds AW and W together or every ready together, never W or AR alone,
  returns each read burst whole (beats of different IDs are never interleaved), reorders only
  through its random latency, and gives an error response to every beat of at most one read and
  one write burst a frame.
- `top_front_comp_equal_w8` cannot see a decoder that drops the sign of a residual, because none
  of its filtering frames decodes a negative residual. The same fault is caught at width 384.
- A frame that stops filtering for another reason in the clock of a format error raises no
  `REF_FMT`, as the specification states. At most one format error is counted per frame.
- The reference decoder and encoder stop their clocks in every clock with nothing to move, also
  while they wait for a read beat or a code inside a row. `top_front_comp_power` counts 0 enabled
  clocks among 1,014 clocks in which the decoder waits for a beat at a constant 1,000-clock
  latency, against 1,014 of 1,014 on the RTL of release 1.3. It counts a clock as a wait only
  after eight clocks without a beat, entry or code at the decoder's ports, so the first clocks of a
  wait are not judged. The decoder's queue of read beats stays its own and does not use
  `msa_fifo`, because a field can pass two beats in one clock. The decoder's check that no register
  changes in a clock that its gate closes runs only in its unit testbench, where its clock is free.
- The proofs of compressed frames are bounded: the demand read and the row-start wait to 26 clocks
  on filtering frames of rows of 8 and 16 pixels, and the write after the row's first pixel to 36
  clocks on frames that do not filter, so no proof reaches a write of a filtering compressed frame
  (dv/formal/README.rst). The in-place order of rows of several bursts is checked in simulation by
  the memory model. Harnesses that joined a filtering frame's reads to its writes, with the real
  decoder, reached 19 to 27 clocks in about three minutes, short of the 40 or more that such a
  write needs, and were not kept. The round trip of the encoder and the decoder is proved on one
  row of 8 pixels fed one code a clock (43 clocks); rows of 16 pixels and free stream timing were
  out of reach.
- A frame made bad by any cause now ends its input activity in the clock in which `FRAME_BAD` is
  raised, so a Q-channel request in the blanking after its drain is accepted
  (`top_*_qch_bad_*`, one test a cause and variant). To keep the rule that a beat taken two clocks
  before the decision denies a request, the intake now stays busy in the second clock after every
  beat it takes, so a request two clocks after a beat outside a frame or of an extra row is denied,
  and `qactive` stays high one clock longer than in release 1.3 after such a beat. How often
  `SOF_ERR` is counted at the start of frame after a bad frame is printed by the Q-channel tests
  but not checked. `STATUS.STOPPED` always reads 0, as the Q-channel section states, because no APB
  transfer completes in the stopped state.
- The split-frame predicate now comes from one package function, and the stagger buffer and the
  order checker take the intake's split bit without masking it again. An equivalence run of the
  whole tops against the netlists of the RTL before the change gave no answer (exit 2, budget
  spent), and a proof per module passed for `msa_sat`, `msa_blend`, `msa_blend2`, `msa_rx`,
  `msa_stats`, `msa_lbuf` and `msa_merge` but ran out of time on `msa_ctrl`; the order checker was
  proved equal under the intake's contract that split and linear are never set together. The unit
  and top tests and the planted faults pass. The triple bit is still masked twice in the same way.
- Once in a run of `make ci` the prover's front end died with a segmentation fault while it read
  the sources of one proof that passes when run alone. `make formal` now runs a proof whose model
  build crashed once more and says so on its line (dv/formal/README.rst).
