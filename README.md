# Bichir-LRP

Release 1.1, which holds Bichir-LRP and its first companion block, the SPAD
histogram processor. The repository also holds the second companion block,
the chirped ranging engine, which is built and tested but not yet part of a
release (its own section below).

Bichir-LRP is an eight-beam ranging processor for coded continuous-wave
laser-diode lidar. It drives eight emitter bits with a maximal-length code of
degree 7 to 12, takes eight 12-bit ADC streams on one clock (450 MHz in the
reference flow), accumulates every beam over many code periods and computes
the exact circular correlation with a fast M-sequence transform. It then
removes the background, applies range correction, lists up to four echoes per
beam and writes every frame into a descriptor ring over AXI4. Firmware drives
it over AXI4-Lite. The SPAD histogram processor is described in its own
section below.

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
- Timing on the sample clock while running. A frame whose receive window has
  a cycle without ADC valid is discarded before the chain and counted.
- Chips of 1, 2, 4 or 8 samples (integrate-and-dump), a per-beam distance
  offset of 0 to 63 cycles in delay lines behind the RAM wrapper, and clip
  counting.
- Two bank sets of eight beam banks, each in eight lanes of `2^M_MAX / 8` x 40
  behind one 1R1W RAM wrapper, switched by owner and never arbitrated, each
  bank by its own registered copy of its set's owner.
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
  correction), both linted, elaborated and tested. `M_MAX` below 12 shrinks
  the banks for layout.

The specification is `doc/interface.rst`, the design is described in
`doc/design.rst`, and `doc/design_review.rst` lists the faults found in the
plan and the tests that cover them. Software finds the register map and
record layout in `sw/blr_regs.h`. The testbench and its test plan are
described in `dv/tests/README.rst`.

## Using it

```
make lint           # Verilator -Wall and slang on every build
make elab           # synthesis lint: no latch, loop, undriven or multiply driven net
make -j8 test       # reference model self-tests, unit and top-level tests, then a summary
make -j8 coverage   # the tests under Verilator: line, branch and cover-point coverage of each block
make -j8 formal     # SymbiYosys proofs of ownership, ordering, the result port and the DMAs
make mutants        # planted one-line faults against the tests
make test-sweep-long  # top-level runs of a million cycles and more, outside CI
make synth          # full-size synthesis for ASAP7 at the slow corner, 450 MHz
make synth-m10      # synthesis of the reduced build that layout runs (M_MAX = 10)
make synth-spad     # full-size synthesis of the SPAD histogram processor, 16 channels
make synth-chirp    # full-size synthesis of the chirped ranging engine, 8 channels, N_MAX = 4,096
make test-chirp-long  # chirped ranging engine runs too long for CI: target rate, handler, 256 sweeps
make pnr            # layout of both blocks at reduced size, sign-off figures and equivalence check
make gate-test      # full-size netlists of both blocks: reset from unknown state and one top-level test
```

The tests use cocotb 2.1 with cocotbext-axi, galois and NumPy
(`dv/requirements.txt`). `.ci/run` installs them into a virtual environment
and runs `make lint elab test coverage formal mutants`. The proprietary tools
and the commands the project gives them are kept in `tools/`, whose README
names the tool and version for every step.

## Layout

`make pnr` synthesizes the block with `M_MAX = 10`, places and routes it on
ASAP7 with the stock OpenROAD flow from `syn/config.mk` and
`syn/blr_top.sdc`, prints the sign-off figures (`syn/pnr_report.py`) and
proves the routed netlist equal to its RTL. It then does the same for the SPAD
histogram processor with `NUM_CHANNELS = 4` from `syn/spad_config.mk` and
`syn/blr_spad_top.sdc` (its section below), and fails if either block fails.
The full Bichir-LRP block has about 163,000 cells, more than the 40,000 up to which a block is laid out whole, so the
layout runs at the reduced size. That build keeps every unit and the top-level
wiring, and only the bank lanes shrink with `M_MAX` (256 register files of 64
x 64 instead of 1,024). The full size is synthesized and timed by `make
synth`. The layout passes when every net is routed, the router reports no DRC
violation, and no path timed on the extracted wiring has negative setup or
hold slack at the slow (WC) or fast (BC) corner at 450 MHz. A missing report,
section or figure fails it.

The constraints give every port separate minimum and maximum delays. The
reset is left untimed until placement has buffered its net, and is timed
like any data input from the clock tree on. Hold carries a smaller clock
uncertainty than setup, for the reason given in the SDC.

`make gate-test` synthesizes each full block and runs its netlist on the
simulator from unknown state. One test holds the reset and checks that every
ready and valid, the emitter or shot outputs and `o_irq` are known and low in
reset and known after it, with the platform's cell models. A top-level test
then runs on the same netlist with the project's own flip-flop models
(`dv/gate`), because the kit's make it far too slow: `test_single_echo` for
Bichir-LRP, and `test_basic` and `test_bins_before_gate` at 16 channels for the
SPAD block.

## Measured results

Each figure was measured on this design by the make target named beside it.
The tests ran on the simulator with the design's assertions enabled.

| Result | Figure | Measured by |
| --- | --- | --- |
| Tests | 110 passed, 0 failed in 91 runs of Bichir-LRP, out of 272 passed with the runs of the other two blocks (model self-tests separately: 31 passed) | `make test` |
| Line and branch coverage of Bichir-LRP's RTL and the shared modules (33 files), merged over the shipped builds | 99.4 % of lines (2,613 of 2,629), 98.9 % of branches (949 of 960), 58 of 58 cover points hit, 113 tests of both blocks passed under Verilator | `make coverage` |
| Formal proofs | 8 runs of Bichir-LRP pass: 7 unbounded (PDR, k-induction of length 3, and of length 2 for the DMA packer FIFO with its burst and command queues), and the whole DMA from reset bounded at depth 20 | `make formal` |
| Planted faults | 30 rows, 28 killed, 2 proven equivalent, none waived. Rows whose lines are gone or that did not build are kept with their reasons in `dv/mutants/removed.tsv`, and their replacements were drawn by `dv/mutants/draw.sh`, three of them onto the shared modules and the retimed ingest | `make mutants` |
| Throughput target: m = 12, D = 1, 16 periods, AWREADY and WREADY low 30 %, responses up to 256 cycles late | 3 frames, no drop, no overrun, chain 59,910 to 60,047 cycles per 65,520-cycle frame (margin at least 8.4 %) | `make test` (`perf-target_rate`) |
| Window of all 4,095 lags at m = 12 | margin at least 3,764 cycles (5.7 %), no overrun | `make test` (`perf-full_window`) |
| Smallest accepted frame with the widest window, m = 7 to 11 | no overrun, margin 41.2 % (m = 7) down to 11.3 % (m = 10) | `make test` (`perf-min_frame_m7` to `_m11`) |
| Write channel with every response 256 cycles late | one beat per cycle through each profile stream, 0.83 beats per cycle over a whole entry | `make test` (`perf-bus_utilization`) |
| A gap in ADC valid at m = 12, target 3,000 cycles away | the frame is discarded and counted 72 cycles after its windows close, and the next frames land at lag 3,000 | `make test` (`time-dr11_target`) |
| Transform of one beam | `m x 2^m / 8 + 5` cycles (117 at m = 7, 6,149 at m = 12) | `make test` (`fmt-degrees`) |
| Profiles | bit-exact to the model, within 0.5 output LSB of float64 | every record of `make test` |
| Echo position | within 1/64 bin of the float64 parabola, 1-LSB echo listed beside a 2,000-LSB echo | `make test` (`corner-echo_cases`) |
| Synthesis, ASAP7 slow corner, 450 MHz, full size | 162,720 cells, 257,719 um2, 1,024 register-file macros, no latch | `make synth` |
| Worst setup slack, full size | +50.2 ps against the ideal clock before repair (range-correction half products of the full pass), no path among the 10 worst that misses; +38.7 ps by the synthesis estimate with clock tree and port buffers (reset to `o_irq`) | `make synth` |
| Synthesis of the layout build, `M_MAX` = 10 | 136,147 cells, 78,631 um2, 256 register-file macros, no latch; worst setup slack +124.2 ps against the ideal clock before repair (range-correction half products), +16.5 ps by the estimate (transform low-half sum) | `make synth-m10` |
| Layout, `M_MAX` = 10 | die 201,395 um2, 194,887 cells, 256 macros, 209,533 signal nets, every net routed, no router DRC violation, minimum and maximum delays on all 361 port bits | `make pnr` (`pnr-blr`) |
| Worst slack on extracted wiring, `M_MAX` = 10 | WC: setup +69.1 ps, hold +33.9 ps. BC: setup +562.1 ps, hold +11.3 ps | `make pnr` (`pnr-blr`) |
| Routed netlist against its RTL | equal | `make pnr` (`pnr-blr`) |
| Full-size netlist from unknown state | every ready, valid, `o_emit` and `o_irq` known after reset, `test_single_echo` passes | `make gate-test` (`gate-test-blr`) |

On 8 cores and a clean clone with an empty HOME, `.ci/run` (install, lint,
elab, test, coverage, formal and mutants) ran 46.6 minutes. Lint and elab
passed on every build of the three blocks, 272 tests passed and none failed,
both coverage lines were as above, all 16 proofs passed (the longest, the DMA
packer FIFO proof, in 277 seconds), and the mutant step killed 81 and found 9
equivalent or waived of 90 rows, with none surviving.

## SPAD histogram processor

The repository also holds the first companion block of Bichir-LRP, a SPAD
histogram processor for pulsed direct time-of-flight receivers whose SPAD
pixels are read by TDCs with the first-photon method. It schedules laser
shots with stepped gate delays, histograms the first-photon codes of up to 16
channels over a frame of shots, corrects them exactly for the gate schedule
and for pile-up, lists up to four echoes per channel and writes histograms,
rates and echo lists into a descriptor ring over AXI4. It has its own top
level, `blr_spad_top`, and shares the FIFO, the AXI4-Lite port, the run
control, the register package and the DMA's write-data beat sequencer with
Bichir-LRP. Its DMA's ring core (`blr_dma_ring`) and stream packer
(`blr_dma_stream`) are shared with the chirped ranging engine.

```
 result --> blr_spad_ingest --> blr_spad_hist <--> blr_spad_banks: 2 sets x (16 channels + exposure)
 shot   <-- blr_spad_sched ----------^                        |
                                                     blr_spad_rate --> blr_spad_detect
 AXI4-Lite --> blr_spad_csr (staging, check, IRQ)             \           /
                                                              blr_spad_dma --> AXI4 write master
```

- Shot scheduler with a shot period of 64 to 65,535 cycles, a step table of
  up to 64 gate delays and shot counts, frames back to back, and a 4-bit tag
  on every strobe. A frame that finds no free bank set waits, counted.
- Result port with one result window per shot. Late, extra, missing, stray
  and out-of-gate results are dropped and counted, so no front-end error
  corrupts a histogram.
- Two bank sets of one bank per channel and one exposure bank, each 4,096
  bins of 16 bits in one 2,048 x 32 single-port RAM behind a new wrapper
  (`blr_ram_1p`), cleared after reset and behind every output pass.
- Armed-shot counts from the prefix sums of the exposure and of each
  channel, and the corrected rate `h / A` as a Q1.15 fraction from a
  pipelined restoring divider, rounded half to even.
- Detection on the counts over 1 to 16 bins against the channel's background
  rate, one peak per stretch of significant positions, edge peaks beside bins
  that no armed shot observes, parabolic positions to 1/64 bin and the four
  largest amplitudes.
- Descriptor ring of 16 entries with raw histograms (optional), rates, a
  header per channel and per-frame counts of the result port, frame-atomic
  completion and whole-frame drop when the ring is full.
- `NUM_CHANNELS` (1 to 16) sizes the block, so that layout can run at a
  reduced size.

The specification is `doc/spad_interface.rst`, the unit contracts are in
`doc/spad_design.rst`, and `doc/spad_design_review.rst` lists the faults found
in the plan and the specification with the tests that cover them. Software
finds the registers and the record layout in `sw/blr_spad_regs.h`. Every
make target above covers both blocks, and `make synth-spad` synthesizes the
SPAD block at full size. Its full size (about 108,000 cells) is above the
40,000 cells up to which a block is laid out whole, so `make pnr` lays it out
with four channels. That build keeps every unit, and only the channel banks
and the per-channel counters shrink (10 RAM macros of 2,048 x 39 instead of
34). `make coverage` runs ten SPAD tests under Verilator on builds of 16, 4
and 1 channels, the fewest that reach every SPAD cover point
(`dv/spad/README.rst`), and reports the SPAD RTL (`rtl/blr_spad_*` and
`rtl/blr_ram_1p.sv`) on its own line. The files that both blocks share are
counted with Bichir-LRP.

| Result | Figure | Measured by |
| --- | --- | --- |
| Tests | 52 top-level runs and 3 runs of the rate unit's testbench (30 tests) passed, 0 failed; model self-tests 25 passed | `make test` (`spad-` runs) |
| Line and branch coverage of the SPAD RTL (28 files), merged over 16, 4 and 1 channels | 100.0 % of lines (2,068 of 2,068), 99.4 % of branches (707 of 711), 32 of 32 cover points hit, in 10 runs under Verilator | `make coverage` |
| Throughput target: 16 channels, 4,096 bins, every channel hit in every shot, RAW set, SHOT_PERIOD 600, S = 144, AWREADY and WREADY low 30 %, responses up to 256 cycles late | 4 frames, no lost result, no wait, no drop, chain 70,516 to 70,577 cycles per 86,400-cycle frame (margin at least 15,823 cycles, 18.3 %) | `make test` (`spad-throughput`) |
| Records | every descriptor, header, raw histogram and rate bit-exact to the model, rates within 0.5 LSB of float64, echo positions within 1/64 bin of the float64 parabola | every record of the `spad-` runs |
| Synthesis, ASAP7 slow corner, 450 MHz, 16 channels | 106,677 cells, 130,360 um2, 34 RAM macros of 2,048 x 39, no latch | `make synth-spad` |
| Worst setup slack, 16 channels | +67.3 ps against the ideal clock before repair (result-port counters), +56.0 ps by the synthesis estimate with clock tree and port buffers (reset to the register port's ready) | `make synth-spad` |
| Formal proofs | 8 runs pass: set ownership of the histogram unit and banks (PDR, 2 channels), scheduler windows, boundaries and claims (k-induction of length 4), result port (k-induction of length 6, 1 channel), DMA ring order and final after every response (k-induction of length 3), DMA entries of live frames and drops (1-induction), DMA bursts within 4 KiB (PDR), the DMA with its real packers bounded at depth 14, and the final descriptor after every record beat of its entry with the real packers bounded at depth 20, in which two frames complete | `make formal` |
| Synthesis of the layout build, 4 channels | 99,168 cells, 48,514 um2, 10 RAM macros, no latch; +192.2 ps against the ideal clock before repair, +1.2 ps by the estimate (reset to the register port's ready) | `make pnr` |
| Layout, 4 channels | die 123,516 um2, 106,456 cells, 10 macros, 109,140 signal nets, every net routed, no router DRC violation, minimum and maximum delays on all 343 port bits | `make pnr` |
| Worst slack on extracted wiring, 4 channels | WC: setup +346.6 ps, hold +39.9 ps. BC: setup +663.8 ps, hold +12.0 ps | `make pnr` |
| Routed netlist against its RTL, 4 channels | equal, with the 10 RAM macros compared at their pins | `make pnr` |
| Full-size netlist from unknown state, 16 channels | `o_shot`, every ready and valid and `o_irq` known and low in reset and known after it, `test_basic` (a target on every channel) and `test_bins_before_gate` pass with every channel bit-exact to the model | `make gate-test` |
| Planted faults | 30 rows (two redrawn because they did not build, one redrawn onto the shared run control, three redrawn onto the shared DMA ring core and stream packer after their lines moved there), 26 killed, 3 proven equivalent, 1 waived (m58, which only delays a beat while the memory bus is stalled) | `make mutants` |

## Chirped ranging engine

The repository also holds the second companion block, a chirped ranging
engine for continuous-wave lidar whose laser intensity is modulated by a
linear chirp. It drives the laser's modulation DAC with the chirp from an NCO,
mixes up to eight ADC channels with the complex chirp, decimates the products
through a CIC and a compensating FIR, adds the records of many sweeps
coherently and turns each channel's record into a power spectrum with a
windowed fixed-point FFT. It lists up to four echoes per channel with sub-bin
positions and writes spectra, headers and echo lists into a descriptor ring
over AXI4. Its top level is `blr_chirp_top`. It shares the FIFO, the RAM
wrappers, the AXI4-Lite port, the run control, the iterative divider, the
DMA's write-data beat sequencer and, with the SPAD histogram processor, the
DMA's ring core and stream packer.

```
 ADC xC -> blr_chirp_mix -> blr_chirp_cic -> blr_chirp_fir -> blr_chirp_accum <-> banks: 2 sets x C
               ^ reference, timeline                                    | handoff
 DAC  <- blr_chirp_nco (sweeps, frames, CORDIC)                          v
                                                 blr_chirp_fft (window, bit-reversed read, 12 stages)
 AXI4-Lite -> blr_chirp_csr (staging, check, IRQ)                        |
                                          blr_chirp_echo (power, binary32, four peaks)
                                                                         |
                                                  blr_chirp_dma -> AXI4 write manager
```

- Second-order phase accumulator restarted every sweep, a 16-step CORDIC, a
  14-bit offset-binary DAC code, transmit enable and a sweep strobe.
- A distance offset of 0 to 63 cycles per channel in delay lines behind the
  RAM wrapper, complex mixers with rounding to 16 bits, and clip counting.
- Order-5 CIC decimators by 8, 16 or 32 in 41-bit wrapping registers, and one
  time-shared symmetric 32-tap FIR with programmable coefficients that
  decimates every stream by two on 16 shared multipliers.
- A frame marker that carries each frame's settings down the filters, so
  changes of R, DELAY or the coefficients at a frame boundary never touch the
  previous frame.
- Coherent accumulation of 1 to 256 sweeps into two bank sets of 26-bit
  complex words, the record's headroom measured on the last sweep, overruns
  and frames with an ADC valid gap discarded and counted.
- A radix-2 decimation-in-time delay-feedback FFT of 256 to 4,096 points at one
  bin per cycle, with the headroom shift, an optional window table, six guard
  bits and 24-bit twiddles, and no overflow by construction.
- Exact power, a binary32 profile of the positive-frequency bins, the noise
  mean over a window, and the four largest local maxima above a threshold with
  parabolic positions to 1/64 bin.
- Descriptor ring of 16 entries with frame-atomic completion, whole-frame drop
  when the ring is full, and a staged, checked and shadowed configuration.
- `NUM_CHANNELS` (1 to 8) and `N_MAX` (256 to 4,096) size the block. The builds
  of 8 channels with `N_MAX` 4,096, 2 with 1,024 and 1 with 256 are linted and
  elaborated, and tested at the sizes each run names.

The specification is `doc/chirp_interface.rst`, the unit contracts and RAM
mapping are in `doc/chirp_design.rst`, and `doc/chirp_design_review.rst`
lists the faults found in the plan with the tests that cover them. Software
finds the registers and the record layout in `sw/blr_chirp_regs.h`, and the
testbench is described in `dv/chirp/README.rst`. Every make target in the list
above covers the block except coverage, formal, pnr and gate-test, which do
not include it yet. `make synth-chirp` synthesizes it at full size, and `make
test-chirp-long` runs its top-level runs that are too long for CI.

| Result | Figure | Measured by |
| --- | --- | --- |
| Tests | 9 unit runs and 27 top-level runs, 80 tests passed, 0 failed; model self-tests 40 passed | `make test` (`chirp-` runs) |
| Records | every descriptor, header and profile word bit-exact to the model in every run, every profile bin within the power target (worst 0.26 of the allowance in `chirp-unit-fft-1024x2`, 0.025 in `chirp-basic`) | every record of the `chirp-` runs |
| Throughput target: 8 channels, N = 4,096, D = 16, SWEEPS = 1, SKIP = 64, AWREADY and WREADY low 30 %, responses up to 256 cycles late | 4 frames, no lost sample, no overrun, no drop, every record bit-exact, each entry complete 37,270 to 37,394 cycles after its frame's last sample (margin at least 29,166 cycles of a 66,560-cycle frame, 43.8 %) | `make test-chirp-long` (`chirp-target_rate`) |
| Interrupt handler at the target rate | one interrupt and one entry per frame over 3 frames, RING_RD written by the handler | `make test-chirp-long` (`chirp-irq_rate`) |
| Single noise-free target, 4-term Blackman-Harris window, N = 1,024 | listed within 1/16 bin of its beat bin on each of 4 channels | `make test` (`chirp-single_target_bh`) |
| 1-LSB echo beside a 2,000-LSB echo, Blackman-Harris, N = 1,024, D = 16 | listed on both channels of both frames | `make test` (`chirp-dynamic_range`) |
| 256 sweeps of full-scale input, N = 256 | 2 frames bit-exact to the model, no overflow | `make test-chirp-long` (`chirp-sweeps_max`) |
| Zero-range target at DELAY 0, 17, 40 and 63 | largest bin at bin 0, parabola offset 0.0000 | `make test` (`chirp-zero_range`) |
| Synthesis, ASAP7 slow corner, 450 MHz, 8 channels, N_MAX = 4,096 | 350,020 cells, 304,581 um2, 71 one-port RAM macros of 2,048 x 39 and 62 register files of 64 x 64, no latch | `make synth-chirp` |
| Worst setup slack, full size | +26.8 ps by the synthesis estimate with clock tree and port buffers; -248.3 ps against the ideal clock before repair (FFT twiddle partial products) | `make synth-chirp` |
| Planted faults | 30 rows drawn across the units, 15 in control logic (five data rows redrawn: three that did not build, two whose lines the six-guard-bit change rewrote), 27 killed, 3 proven equivalent, none waived | `make mutants` |

The block is larger than the 40,000 cells up to which a block is laid out
whole, and its FFT alone has about 153,000 cells, so its layout has to run
at a reduced size or unit by unit.

## Known issues

Each item below is a known limit of this release.

- A diagnostic frame needs about `8 x min(4096, frame)` cycles to write, so
  shorter diagnostic frames are followed by overruns, as the specification
  states.
- The configuration check rejects a frame shorter than `8 x t_x(m) + W`
  samples, while the requirement rejects only frames shorter than eight
  transforms of `(m + 2) x 2^m / 8` cycles. At m = 7 to 11, and at m = 12
  with a window of more than 2,033 lags, it therefore rejects frames that the
  requirement accepts. The table gives the shortest accepted frame in periods
  at `D = 1`, for a one-lag window and for the widest window. The chain of a
  frame holds its eight transforms of `m x 2^m / 8 + 5` cycles and, after the
  last of them, that beam's window, full and output passes of at least
  `W + 2N` cycles. Even with no other delay it is therefore `W + 38` cycles
  longer than the requirement's eight transforms, and with two bank sets it
  must end within one frame. The rule was kept.

  | m | Requirement | Check, W = 1 | Check, W = N |
  | --- | --- | --- | --- |
  | 7 | 10 (1,270 samples) | 25 (3,175) | 26 (3,302) |
  | 8 | 11 (2,805) | 18 (4,590) | 19 (4,845) |
  | 9 | 12 (6,132) | 15 (7,665) | 16 (8,176) |
  | 10 | 13 (13,299) | 14 (14,322) | 15 (15,345) |
  | 11 | 14 (28,658) | 15 (30,705) | 16 (32,752) |
  | 12 | 15 (61,425) | 15 (61,425) | 16 (65,520) |

- Three top-level runs are too long for CI and run only in `make
  test-sweep-long`: the p1 shift above zero (1.04 million cycles, passed in 9
  minutes), the interrupt handler at the target rate past a full ring (18
  frames, passed in 12 minutes) and full-scale input with `PERIODS x D` =
  65,536 (8.3 million cycles). The full-scale run passed under Verilator with
  assertions on in 29 minutes (`make build/coverage/runs/sweep-full_scale/status`)
  and was not run to its end on the simulator, where it needs an estimated 50
  to 100 minutes. In CI the p1 shift is reached by the post-processing unit
  test, and the handler runs for 4 frames at the target rate. A p1 exponent above
  zero cannot occur, because `|p1|` stays below 2^28 amplitude units, so its
  mantissa always fits at an exponent of zero or below.
- The progress bounds (a frame released within `8 x t_x(m) + 64` cycles of its handoff
  while its streams are not held, GO cleared reaching idle) are checked in
  simulation only.

The chirped ranging engine has these known limits:

- Line and branch coverage, formal proofs, layout and the netlist tests do not
  include the block yet (`make coverage`, `make formal`, `make pnr` and `make
  gate-test` cover the other two blocks). Its set ownership, write-count,
  FFT frame-separation and hold properties are concurrent assertions checked
  in simulation only.
- Against the ideal clock before repair, the full-size synthesis misses 450
  MHz by 248.3 ps in the FFT's twiddle partial products (16 x 27 bits) and by
  220.8 ps from the stage-12 twiddle index to its table. By the estimate with
  clock tree and port buffers it meets by 26.8 ps. Two rounds of RTL changes
  (carry-select halves for every wide add, and banked delay lines with their
  own address registers) brought the ideal figure from -1,035.3 ps to this
  value. Pipelining those products is left.
- The power accuracy target is missed on records that lie entirely under
  window coefficients of a few LSB: a lone impulse of 2^24 under a
  coefficient of 1 (of 32,768) reaches 1.74 times the allowance at N = 4,096
  (1.24 at 1,024). Twiddles of 24 fraction bits and six guard bits, the two
  changes made for the target, bring every other record tested within it
  (`make test-model`, `chirp-unit-fft-1024x2`). The FFT unit test leaves such
  records out of its power check and says so in its log.
- The parabolic offset is computed after the common shift that keeps 48 bits
  of the peak's power. For a peak whose curvature `2 pc - pl - pr` falls below
  about 2^-32 of `pc` (an almost flat top), that shift loses the digits that
  place the vertex, so the offset can differ from the float64 parabola by more
  than 1/64 bin. The position is exact to the specification's rule. The unit
  test checks the float64 parabola only where the shifted curvature keeps 16
  bits or more.
- The DMA feeds one frame at a time, so a frame's set passes to the chain only
  once the previous frame's last header has been taken. Each frame then pays
  the chain's pipeline latency (about `N + 110` cycles), which at the
  throughput target leaves the margin above.
- The layout figures of the SPAD histogram processor were measured before
  its register port gained the write-error input (tied low there) and before
  its DMA's ring logic moved into the shared modules. Its layout (`make
  pnr-spad`) and netlist tests (`make gate-test-spad`) were not run again.
  `make synth-spad` gave the figures above.

The SPAD histogram processor has these known limits:

- Under background the listed peak of a return can lie anywhere on the
  return's plateau of equal sums, up to `(W - 1) / 2` bins from the return,
  and an edge peak is placed at the center of its run with the same bound.
  The position is exact to the parabola of the specification, not to the
  return. With the detection width set to the return's width in bins, as the
  specification advises, the sums have one peak and the first echo lies
  within one bin of the return (`spad-matched_width`).
- A run of equal sums longer than 32 positions (a flat return wider than
  about `32 + W` bins with no background) is not listed.
- The shot tag is four bits, so a front end exactly 16 shots late (or a
  multiple of 16) is not detected.
- Each frame's raw stream stalls for about 80 cycles at its start while the
  first descriptor's response is awaited with responses 256 cycles late. The
  chain keeps a margin of 15,823 cycles at the throughput target.
- The cycle in which a frame claims its ring entry is not visible at the
  ports, so the outcome of a RING_RD write in that cycle is specified but not
  tested.
- The unbounded DMA proofs run on a cut design: one channel, at most 4 bursts
  outstanding, ring addresses below 32 KiB, and the record packers and the
  write-data channel replaced by stand-ins that keep only their handshakes.
  That a final descriptor follows every beat of its records is proved with the
  real packers only to a bound: by burst address to 14 cycles (`spad_dma`), in
  which the first frame completes, and by the DMA's context labels to 20
  cycles (`spad_dma_records`), in which two frames complete, resting on the
  entry proof of the cut design for the labels. Unbounded attempts, by PDR and
  by k-induction with invariants over the response and burst queues, were not
  decided within 10 minutes. The packers' rule that a burst stays within one
  128-byte line, the write-data channel and error responses are checked in
  simulation only.
- The ownership proof treats the bank RAM contents as free values, so it
  proves which side reaches each RAM and when, not the counts, which the
  model checks in simulation. The scheduler proof covers windows, boundaries,
  waits and claims, not the gate delay of each shot from the step table.
