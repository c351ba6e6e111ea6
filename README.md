# Meissa-ISP

Meissa-ISP is a staggered-HDR merge and temporal noise-reduction subsystem for an 8.3-megapixel
automotive front camera (3840 x 2160 at 60 frames per second). It pairs the long and short lines
of a staggered sensor, decodes the piecewise-linear companding of both, and merges each pixel by
saturation and motion into 24-bit linear, one pixel per clock at 575 MHz. The design is written in
SystemVerilog for the ASAP7 reference flow. In the front variant each merged pixel is then filtered
recursively against a 16-bit reference frame in DRAM, which an AXI4 master reads ahead and writes
back in place.

```
                     +--------------------------------- msa_core ---------------------------------+
 s_axis (48b) ------>| msa_rx --> msa_stagger ---------> msa_lbuf ------> msa_sat -----+          |
 4 codes/beat        |            (SRAM ring, 35 lines,  (line SRAMs,    (clip map,    |          |
                     |             pairing, order check,  PWL decode,     Sn)          v          |
                     |             head, credits)         3x3 taps)  +--> msa_motion -> msa_blend |--+
                     |                                                  msa_stats <-- msa_sat    |  |
                     |                                                  (histograms, zones)      |  |
 APB4 <------------->| msa_ctrl (registers, pending/frame/pipeline sets, events, Q-channel)      |  |
 Q-channel, irq <----|                                                                           |  |
                     +---------------------------------------------------------------------------+  |
                                                                                                    |
   front:      -> msa_tnr (reference decode, gain, blend, reference encode) -> output FIFO -> m_axis
                     ^ reference codes        | codes to write                      (32b: side byte,
                     |                        v                                      24-bit value)
                  msa_refdma (16-entry tracker, read buffer of two rows, write buffer) <-> AXI4 (128b)
   companion:  -> msa_pwl_enc (12-bit PWL) -> output FIFO -> m_axis (16b: 4 flags, 12-bit code)
```

## Features

- AXI4-Stream input of four 12-bit companded pixels per beat, with start of frame, exposure id and
  line end, never stalled.
- Stagger buffer of 35 line slots in SRAM with SECDED, holding up to 32 lines of stagger in
  companded form, and an exact line-order check that catches a lost long or short line.
- Automatic and forced linear mode for single-exposure frames.
- Piecewise-linear decode of up to 16 segments, exact to 16-bit linear, with black level per CFA
  channel and a programmable 2x2 phase (RGGB, RCCB).
- Line buffers that hold the 12-bit codes, with SECDED, mirrored borders and SRAM sleep.
- Clip weight from the 3x3 same-colour maximum of the long exposure with a soft ramp, short
  normalization by a 9.7 ratio from 1 to 256, noise-model motion confidence, and a merge that
  returns the long value exactly where the short weight is zero.
- APB4 registers with a pending set committed at start of frame, a pipeline set that travels with
  its frame, saturating error counters, ECC error injection and a level interrupt.
- Per-exposure 256-bin log histograms and clipped-pixel counts in an 8 x 8 zone grid, double
  buffered and read through an APB window.
- Front variant: recursive temporal filter `((256 - k) prev + k cur) / 256` with the gain k
  from the difference against a noise model, a 16-bit companded reference with four fraction bits,
  and a reference DMA with a 16-entry tracker, look-ahead reads two rows ahead, per-register caps
  on look-ahead reads and writes, and one entry kept for the read the pipeline needs now. An AXI
  error bypasses the filter for the rest of the frame.
- AMBA Q-channel for quiescence between frames.
- A clock gate per unit, and enables on every pipeline register.

The specification of the ports, registers and arithmetic is [doc/interface.rst](doc/interface.rst),
and the review of the architecture with the test of each finding is
[doc/design_review.rst](doc/design_review.rst). The register header is [sw/msa_regs.h](sw/msa_regs.h).

## Repository

| folder | contents |
| --- | --- |
| rtl/ | the design, one module per file, and the file lists `msa_front.f` and `msa_companion.f` (synthesis) and `msa_sim_front.f` and `msa_sim_companion.f` (with the SRAM macro models) |
| dv/ | testbenches: `unit/` per unit, `tb/` and `top/` for both tops, `model/` the bit-exact reference model, `scripts/` the scene generator and the double-precision model, `macros/` simulation models of the ASAP7 SRAM macros, `mutants/` the planted-fault table |
| doc/ | specification and design review |
| syn/ | timing constraints |
| sw/ | register header |
| tools/ | the commands of the synthesis, layout, simulation and equivalence tools, with their versions ([tools/README.rst](tools/README.rst)) |

## Running

The test command is `make ci`, which runs `make lint`, `make test`, `make elab`, `make mutants` and
`make formal` and ends with a line `N passed, N failed`. Known failures are listed in `dv/known_failures.txt` with
their reasons; they run, are named on the line before the totals, and do not fail the run. `.ci/run` installs what is missing and calls it.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each top |
| `make test` | every test line of `dv/**/*.tests` in the simulator, in parallel; `make test TESTS=NAME` runs one |
| `make elab` | synthesis elaboration of each top, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make synth` | synthesis of each top at the ASAP7 slow corner against `syn/msa.sdc` (not in CI) |
| `make coverage` | line and branch coverage of the RTL in Verilator over a set of top-level tests (`TESTS=` to choose), not in CI |
| `make formal` | SymbiYosys proofs of the line order, slot ownership, pair release, the reference tracker and the demand read at small sizes ([dv/formal/README.rst](dv/formal/README.rst)), side by side |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv` against their unit tests, one check each ([dv/mutants/README.rst](dv/mutants/README.rst)) |

Python 3 with NumPy generates the scenes. The tools used are listed in tools/README.rst.

## Measured results

| figure | target | result | measured by |
| --- | --- | --- | --- |
| throughput, 3840-wide rows, STAGGER 32, sink ready 95% | one pixel per clock on every active line, no input loss | 1.0000 pixel per ready clock, 0 beats lost, both variants | `make test TESTS='top_*_throughput'` |
| merge accuracy, noise-free static scenes | within 1 LSB or 2^-12 relative for 99.9% of pixels | 100% of 121,856 pixels | `make test TESTS=top_front_accuracy` |
| throughput with the temporal filter on, 3840-wide rows, STAGGER 32, read latency uniform in 50 to 1,000 clocks, sink ready 95% (height cut to 40 rows for run time) | one pixel per clock on every active line, no input loss | 1.0000 pixel per ready clock, no bubble in 120 rows, 0 beats lost | `make test TESTS=top_front_tnr_throughput` |
| head rate at a constant 1,000-clock latency on both channels, 3840 wide | measured and stated (the architecture estimates about 0.94) | 0.9886 pixel per clock with the sink always ready, 0.9493 with the sink ready 95% (the sink's own limit), 0 beats lost | `make test TESTS='top_front_tnr_rate_1000*'` |
| denoising, static noisy scene, k = 1/4 (K_MIN = K_MAX = 64), 16 frames, 3840 x 40 | residual within 10% of sqrt(k / (2 - k)) = 0.378 of the input noise | 0.381 (ratio 1.008) | `make test TESTS=top_front_tnr_denoise` |
| reference traffic from the memory model's byte counts | 2 bytes read and 2 written per pixel of a filtering frame | 2.000 read and 2.000 written per pixel; a bypassed frame with TNR_EN writes 2.000 and reads 0 | `make test TESTS=top_front_tnr_throughput` |
| power, stopped units in linear frames | zero enables and SRAM accesses | zero | `make test TESTS='top_*_power'` |
| power, blanking | zero enables and SRAM accesses | zero | `make test TESTS='top_*_power'` |
| power, filter and DMA in frames without TNR_EN, in blanking and in the companion | zero enables and SRAM accesses | zero | `make test TESTS='top_*_tnr_power'` |
| planted faults | every fault killed or proved equivalent, at most two waived | 30 drawn: 25 killed, 3 proved equivalent, 2 waived | `make mutants` |
| RTL line and branch coverage in Verilator, 12 top-level tests (basic, pairing, ecc and power on both variants, and four filter tests) | 90% each | line 92.7%, branch 91.1% | `make coverage` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock | no negative slack | front +100.0 ps (130,011 cells, 57 SRAM macros), companion +193.0 ps (100,664 cells, 51 SRAM macros) | `make synth` |

## Known issues

- `top_front_tnr_limits_demand` fails and is listed in `dv/known_failures.txt`: it asks for a
  demand read that takes the sixteenth tracker entry while writes hold the other fifteen, and its
  stimulus (1,024-wide rows, LA_MAX 1, WR_MAX 15, reads at 1,000 clocks, writes at 20,000) never
  produced that state: at most 15 bursts were outstanding. With rows of eight beats the read buffer
  holds only two bursts, so look-ahead stops and the writes take fifteen entries, and
  `top_front_tnr_limits_demand_narrow` reaches the state (16 outstanding, 3 demand reads in the
  last entry per frame) and passes.
- Planted faults M03 and M22 survive and are waived with reasons (dv/mutants/waived.tsv); no proof
  of their equivalence was run.
- The tracker's safety and progress are
  proved unbounded at 8 entries and bounded to depth 10 at 16 entries, and the demand read of the
  whole DMA is proved bounded to depth 30 on frames of up to 3 rows of 8 or 16 pixels with its
  SRAMs replaced by models. The progress of pair release is proved only to depth 40 with 8-pixel
  lines. The bounds at full width and the real pipeline latency are covered by simulation only.
- Coverage is measured over twelve top-level tests, not the whole suite, and is not part of CI,
  because the Verilator build of each variant's testbench takes about 25 minutes. No layout
  (`make pnr`), no equivalence check and no gate-level simulation have been run. The synthesis
  figures are ideal-clock slacks of synthesis alone.
- At a constant 1,000-clock latency on both channels the head keeps 0.9886 pixel per clock with an
  always-ready sink. The unit testbench of the DMA, whose head takes pixels with no row gaps,
  measures 0.91 pixel per clock in the same condition. Both are above the sensor's line rate, so no
  input is lost, but they show that the tracker then runs nearly full.
- Every register access takes one wait state, because the APB response is registered. `qactive`
  stays combinational from `s_axis_tvalid` and `PSEL`, for the reason given in the specification's
  Q-channel section.
- The unit tests of `msa_ctrl`, `msa_rx` and `msa_stagger` were written by their designers. The
  top-level tests, written from the specification alone, are the independent check of these units.
- Counter saturation at 0xFFFF and a counter access in the clock of an increment are checked only
  in the control unit test, not at the top level.
- The reset synchronizers have no reset of their own, so the synchronized resets are unknown for
  the first three clocks after power-up. The testbenches switch assertions on only after that.
- The filter's latency (`TNR_LATENCY`, 24 clocks) is stated both in `msa_tnr` and in the front top,
  which sizes the output FIFO from it. The filter refuses to elaborate when the two differ.
