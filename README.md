# Bichir-LRP

Bichir-LRP is an eight-beam ranging processor for coded continuous-wave
laser-diode lidar. It drives eight emitter bits with a maximal-length code of
degree 7 to 12, takes eight 12-bit ADC streams on one clock (450 MHz in the
reference flow), accumulates every beam over many code periods and computes
the exact circular correlation with a fast M-sequence transform. It then
removes the background, applies range correction, lists up to four echoes per
beam and writes every frame into a descriptor ring over AXI4. Firmware drives
it over AXI4-Lite.

```
 ADC x8 --> blr_ingest --> blr_accum <--> banks: 2 sets x 8 beams x 8 lanes <--> blr_fmt
               ^               |                                                    |
 emitter <-- blr_seq           +------- frame handoff ------+        3 lag-order streams
               ^                                            v                       v
 AXI4-Lite --> blr_csr (staging, check, IRQ)           blr_dma <-- blr_post (+ blr_echo)
                                                            |
                                                            +--> AXI4 write master
```

## Features

- Code LFSR with programmable taps and start phase for m = 7 to 12, eight
  registered emitter bits, and the alignment pattern for diagnostics.
- Chips of 1, 2, 4 or 8 samples (integrate-and-dump), a per-beam distance
  offset of 0 to 63 samples, and clip counting.
- Two bank sets of eight beam banks, each in eight 512 x 40 lanes behind one
  1R1W RAM wrapper, switched by owner and never arbitrated.
- In-place Walsh-Hadamard transform at eight words per cycle, and three
  lag-order read-out streams that overlap the statistics of three beams.
- Background mean and noise over a window, background-subtracted and
  range-corrected profiles as signed 32-bit mantissas with one block exponent
  each, rounded half to even exactly.
- Echo list of the four largest circular local maxima above a threshold, with
  parabolic sub-bin offsets.
- Descriptor ring of 16 entries over a 64-bit AXI4 write master with bursts of
  up to 16 beats, 32 outstanding, frame-atomic completion and whole-frame drop
  when the ring is full.
- AXI4-Lite registers with a staged, checked and shadowed frame
  configuration, counters and one interrupt line.
- Build options `BLR_ECHO=0` (no echo detector) and `BLR_RCORR=0` (no range
  correction), both linted, elaborated and tested.

The specification is `doc/interface.rst`, the design is described in
`doc/design.rst`, and `doc/design_review.rst` lists the faults found in the
plan and the tests that cover them. Software finds the register map and
record layout in `sw/blr_regs.h`.

## Using it

```
make lint           # Verilator -Wall and slang on every build
make elab           # synthesis lint: no latch, loop, undriven or multiply driven net
make -j8 test       # reference model self-tests, unit and top-level tests, then a summary
make -j8 coverage   # the same tests under Verilator: line, branch and cover-point coverage
make mutants        # planted one-line faults against the tests
make synth          # full-size synthesis for ASAP7 at the slow corner, 450 MHz
make synth-m10      # synthesis of the reduced build that layout runs (M_MAX = 10)
make pnr            # layout at M_MAX = 10 with its sign-off figures and equivalence check
make gate-test      # full-size netlist: reset from unknown state and one top-level test
```

The tests use cocotb 2.1 with cocotbext-axi, galois and NumPy
(`dv/requirements.txt`). `.ci/run` installs them into a virtual environment
and runs `make lint elab test mutants`. The proprietary tools and the commands
the project gives them are kept in `tools/`, whose README names the tool and
version for every step.

## Layout

`make pnr` synthesizes the block with `M_MAX = 10`, places and routes it on
ASAP7 with the stock OpenROAD flow from `syn/config.mk` and
`syn/blr_top.sdc`, prints the sign-off figures (`syn/pnr_report.py`) and
proves the routed netlist equal to its RTL. The full block has about 139,000
cells, more than the 40,000 up to which a block is laid out whole, so the
layout runs at the reduced size. That build keeps every unit and the top-level
wiring, and only the bank lanes shrink with `M_MAX`. The full size is
synthesized and timed by `make synth`. The layout passes when every net is
routed, the router reports no DRC violation, and no path timed on the
extracted wiring has negative setup or hold slack at the slow (WC) or fast
(BC) corner at 450 MHz. The figures are written as soon as the router is done, so a layout
that the flow stops on is still reported and its netlist still checked before
the target fails. A missing report, section or figure fails it too.

The constraints give every port separate minimum and maximum delays. The
reset is left untimed until placement has buffered its net, and is timed
like any data input from the clock tree on. Hold carries a smaller clock
uncertainty than setup, for the reason given in the SDC.

`make gate-test` synthesizes the full block and runs its netlist on the
simulator from unknown state. One test holds the reset and checks that every
ready and valid, `o_emit` and `o_irq` are known and low in reset and known
after it, with the platform's cell models. The top-level test
`test_single_echo` then runs on the same netlist with the project's own
flip-flop models (`dv/gate`), because the kit's make it far too slow.
`tools/README.rst` names the tools that run each step.

## Measured results

Each figure was measured on this design by the make target named beside it.
The tests ran on the simulator with the design's assertions enabled.

| Result | Figure | Measured by |
| --- | --- | --- |
| Tests | 76 passed, 0 failed (model self-tests separately: 25 passed) | `make test` |
| Planted faults | 30 drawn, 28 killed, 2 proven equivalent, none waived | `make mutants` |
| Throughput target: m = 12, D = 1, 16 periods, AWREADY and WREADY low 30 %, responses up to 256 cycles late | 3 frames, no drop, no overrun, chain 59,790 to 60,068 cycles per 65,520-sample frame (margin at least 8.3 %) | `make test` (`perf-target_rate`) |
| Window of all 4,095 lags at m = 12 | margin at least 3,772 cycles (5.8 %), no overrun | `make test` (`perf-full_window`) |
| Smallest accepted frame with the widest window, m = 7 to 11 | no overrun, margin 41.5 % (m = 7) down to 11.3 % (m = 10) | `make test` (`perf-min_frame_m7` to `_m11`) |
| Write channel with every response 256 cycles late | one beat per cycle through each profile stream, 0.83 beats per cycle over a whole entry | `make test` (`perf-bus_utilization`) |
| Transform of one beam | ``m x 2^m / 8 + 5`` cycles (117 at m = 7, 6,149 at m = 12) | `make test` (`fmt-degrees`) |
| Profiles | bit-exact to the model, within 0.5 output LSB of float64 | every record of `make test` |
| Echo position | within 1/64 bin of the float64 parabola, 1-LSB echo listed beside a 2,000-LSB echo | `make test` (`corner-echo_cases`) |
| Synthesis, ASAP7 slow corner, 450 MHz, full size | 139,240 cells, 160,639 um2 (140,896 um2 of it in macros), 512 register-file macros, no latch | `make synth SYNTH_THREADS=2` |
| Worst setup slack, full size | +38.8 ps by the synthesis estimate with clock tree and port buffers, -202.2 ps against the ideal clock before repair (register-unit counters) | `make synth SYNTH_THREADS=2` |
| Synthesis of the layout build, `M_MAX` = 10 | 118,412 cells, 52,910 um2, 128 register-file macros, no latch | `make synth-m10 SYNTH_THREADS=2` |
| Butterfly adder of the transform (`u_fmt.u_xform`, `op_upper_r` to `low_sum_r`) | +471.9 ps against the ideal clock before repair | `make synth-unit-fmt SYNTH_THREADS=2` |

On 8 cores `.ci/run` (install, lint, elab, test and mutants) takes about 10.5 minutes.

## Known issues

Each item below is a known limit of this release.

- A gap in ADC valid pauses the code but not the light in flight, so returns
  that arrive after a gap land one lag early (design review DR11). The block
  counts valid samples and has no valid-cadence monitor yet.
- The event counters of the register unit (`u_csr`, from `aw_full_r` and
  `w_full_r` to `overruns_r`, `drops_r`, `bus_errors_r` and `frames_r`) miss
  the ideal clock by up to 202.2 ps in `make synth` before repair. They meet
  by the synthesis estimate (+38.8 ps).
- The layout of the reduced build does not pass sign-off. The router leaves
  spacing violations and shorts at the pins of the 128 x 64 register-file
  macros, whose abstract places 79 of its 210 signal pins within 0.05 um of
  its own M4 power stripes. The 64 x 64 and 32 x 46
  register files have no such pins. Extraction refuses the faulty wiring, so
  the layout is timed on the global route, where every corner meets setup
  and hold.
- A build with `M_MAX` below 12 stores at most `2^M_MAX` samples of a
  diagnostic frame, and `m10-registers` fails because the test expects the ID
  and the accepted degrees of the full build.
- Line and branch coverage and the formal proofs are not set up yet.
- A diagnostic frame needs about `8 x min(4096, frame)` cycles to write, so
  shorter diagnostic frames are followed by overruns, as the specification
  states.
- Not tested: a RING_RD write in the cycle of a claim, and back-pressure on
  the register port's B and R channels. The p1 exponent above zero is
  reached only in the post-processing unit test, because the top level needs
  about a million cycles for it.
