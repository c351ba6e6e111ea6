# Meissa-ISP

Meissa-ISP is a staggered-HDR merge and temporal noise-reduction subsystem for an 8.3-megapixel
automotive front camera (3840 x 2160 at 60 frames per second). It pairs the long and short lines
of a staggered sensor, decodes the piecewise-linear companding of both, and merges each pixel by
saturation and motion into 24-bit linear, one pixel per clock at 575 MHz. The design is written in
SystemVerilog for the ASAP7 reference flow.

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
   front:      -> output FIFO -> m_axis (32b: side byte, 24-bit value)  <---------------------------+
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

The test command is `make ci`, which runs `make lint`, `make test`, `make elab` and `make mutants`
and ends with a line `N passed, N failed`. Known failures are listed in `dv/known_failures.txt` with
their reasons; they run, are named on the line before the totals, and do not fail the run. `.ci/run` installs what is missing and calls it.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each top |
| `make test` | every test line of `dv/**/*.tests` in the simulator, in parallel; `make test TESTS=NAME` runs one |
| `make elab` | synthesis elaboration of each top, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make synth` | synthesis of each top at the ASAP7 slow corner against `syn/msa.sdc` (not in CI) |
| `make coverage` | line and branch coverage of the RTL in Verilator over a set of top-level tests (`TESTS=` to choose), not in CI |
| `make formal` | SymbiYosys proofs of the line order, slot ownership and pair release at small sizes ([dv/formal/README.rst](dv/formal/README.rst)), not in CI |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv` against their unit tests, one check each ([dv/mutants/README.rst](dv/mutants/README.rst)) |

Python 3 with NumPy generates the scenes. The tools used are listed in tools/README.rst.

## Measured results

| figure | target | result | measured by |
| --- | --- | --- | --- |
| throughput, 3840-wide rows, STAGGER 32, sink ready 95% | one pixel per clock on every active line, no input loss | 1.0000 pixel per ready clock, 0 beats lost, both variants | `make test TESTS='top_*_throughput'` |
| merge accuracy, noise-free static scenes | within 1 LSB or 2^-12 relative for 99.9% of pixels | 100% of 121,856 pixels | `make test TESTS=top_front_accuracy` |
| power, stopped units in linear frames | zero enables and SRAM accesses | zero | `make test TESTS='top_*_power'` |
| power, blanking | zero enables and SRAM accesses | zero | `make test TESTS='top_*_power'` |
| planted faults | every fault killed or proved equivalent, at most two waived | 25 drawn: 20 killed, 3 proved equivalent, 2 waived | `make mutants` |
| RTL line and branch coverage in Verilator, 8 top-level tests (basic, pairing, ecc, power on both variants) | 90% each | line 90.8%, branch 87.6% | `make coverage` |
| synthesis at 575 MHz, ASAP7 slow corner, ideal clock | no negative slack | front +5.6 ps (99,572 cells, 51 SRAM macros), companion +60.4 ps (102,255 cells) | `make synth` |

## Known issues

- The temporal filter (`msa_tnr`) and the reference DMA (`msa_refdma`) are not built. The front
  variant marks every pixel BYPASS and its AXI4 master drives no valid. Review findings 2, 3, 6, 7,
  12, 13 and 15 are therefore not yet covered by tests, and the denoising and reference-traffic
  targets are not measured. Their five planted faults are not drawn.
- Planted faults M03 and M22 survive and are waived with reasons (dv/mutants/waived.tsv); no proof
  of their equivalence was run.
- The formal proofs (`make formal`) are not yet part of CI, cover the pairing logic unit by unit
  with the neighbouring logic's rules as assumptions, and bound the progress of pair release only
  to depth 40 with 8-pixel lines. The reserved tracker entry waits for the reference DMA.
- Coverage is measured over eight top-level tests only, not the whole suite, and is not yet part
  of CI. Branch coverage (87.6%) is below the 90% aim. No layout (`make pnr`) and no equivalence
  check have been run.
- The synthesis figures are ideal-clock slacks of synthesis alone. The margins are thin (front
  +5.6 ps, on the APB read path to the port), and the layout will decide.
- The unit tests of `msa_ctrl`, `msa_rx` and `msa_stagger` were written by their designers. The
  top-level tests, written from the specification alone, are the independent check of these units.
- Counter saturation at 0xFFFF and a counter access in the clock of an increment are checked only
  in the control unit test, not at the top level.
- The reset synchronizers have no reset of their own, so the synchronized resets are unknown for
  the first three clocks after power-up. The testbenches switch assertions on only after that.
