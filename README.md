# Cotinga-RSP

Cotinga-RSP is the digital core of a 77 GHz TDM-MIMO imaging radar: 16 receivers, 12 transmitters and 192 virtual channels. It places every chirp of an FMCW frame on an exact ADC cycle, takes the 16 receive lanes, and turns each chirp into a compressed range cube. It is written in synthesizable SystemVerilog for a 384 MHz core clock and a 50 MHz ADC clock, with ASAP7 as the reference flow.

Two builds ship from one set of units:

- **head** streams the compressed range cube as Ethernet packets over 128-bit AXI4-Stream.
- **full** writes the compressed range cube to memory through a 256-bit AXI4 master. In this release the full build is range-cube acquisition only. The back end (corner turn, Doppler FFT, noncoherent integration, CFAR and angle estimation) is not built yet.

```
             adc_clk 50 MHz                 |                core_clk 384 MHz
                                            |
 time_ns, sync_in --> ctg_tmg ---- descriptors (async FIFO) ----+
 mmic_* <------------ (profiles, TX table,  |                   |
                       dither, cascade)     |                   v
 adc_lane_i/q ------> ctg_adc ----- beats (async FIFO) ----> ctg_ifm --> ctg_rfft --> ctg_bfp --+--> ctg_out  --> m_axis_* (head)
                      (DC, halfband x1/2/4) |               (blanking)  (FFT, range  (records)  |
                                            |                            select)                 +--> ctg_cube --> m_axi_*  (full)
                                            |
 s_axil_*, irq <----------------------------+------------- ctg_seq (registers, banks, commit, errors, interrupts)
```

## Features

- Chirp timing engine exact to the ADC cycle: four profiles, a 12-slot TX table with per-transmitter enables and 6-bit phase codes, loop-major chirp order, one LFSR dither value per frame, frame period with the overrun rule, cascade master and slave, gPTP timestamps at every ramp start.
- Shadowed configuration with two banks and configuration generations, so every frame runs with exactly one generation.
- Per-lane DC removal (programmed or estimated) and halfband decimation by 1, 2 or 4.
- Interference mitigation: envelope against a running threshold, tapered blanking, per-frame hit counts.
- Range FFT: one streaming radix-2^2 core at two samples per cycle for 16 to 1,024 points, 18-bit words with input normalization and convergent block floating point, bit reversal, range-bin selection and conversion to 16-bit cube samples.
- Block floating point: 8-bit mantissas with one exponent per 16-receiver group, 64-byte records.
- Head build: Ethernet packets with a radar header, 32 KB packet buffer.
- Full build: 3-D stride cube addressing, 32 KB write buffer, per-client outstanding-write counts, error handling.
- Each clock domain can be reset alone, and no port accepts a transfer while the logic behind it is in reset.

The specification is in `doc/`: `interface.rst` (ports, registers, event schedule, configuration protocol, packets and memory), `datapath.rst` and `fft.rst` (arithmetic), `units.rst` and `units/` (unit interfaces), `backend.rst` (rules fixed for the back end), `design_review.rst` and `verification.rst`. The register header is `include/ctg_rsp_regs.h`.

## Building and testing

The checks run with Verilator 5.052, slang, Yosys with `read_slang`, g++ and Python 3 with NumPy and SciPy. `.ci/run` installs the Python packages and runs the check command:

```
make lint elab test mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build, with and without the bound checkers. Waivers are in `rtl/lint_waivers.vlt` and in the sources, each with its reason. |
| `make elab` | Yosys elaborates each build and fails on a latch outside the clock gate, a combinational loop, an undriven or a multiply driven net. |
| `make test` | Unit tests, model tests and top-level tests on fixed seeds with assertions on and random initial state. Known issues are reported but do not fail. |
| `make target1`, `target2`, `target3` | The measured figures below. |
| `make long` | Default-frame top-level runs outside the CI set. |
| `make sweep` | SQNR sweep of the model over tone frequency and level. |
| `make mutants` | Applies each row of the mutant table `dv/mutants/table.tsv` to a copy of the tree and runs the one case or proof that the row names. |
| `make synth` | ASAP7 synthesis and timing of the head build through the OpenROAD flow scripts. |

On two cores `.ci/run` passed in 21 min of wall time and 27 min of CPU time. It was timed on a clean clone of commit e65cff0 with `env -i HOME=$(mktemp -d) PATH=$PATH taskset -c 0,1 .ci/run`, while other jobs kept the eight-core machine at a load average of about 24. Setup and lint took 1 min, elab 1 min, test 12 min and mutants 8 min.

## Measured results

All figures were measured on this tree with the make target named. Targets are the customer's figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MMIC event schedule over a default frame (12 slots x 64 chirps, dither on, profiles switching slot to slot) | zero deviations, frame timestamp equal to the time bus | 1,536 edges of each of ramp start, TX enable, phase code and ADC window over two default frames, 0 deviations, frame timestamp equal to `time_ns` at the first ramp | `make target1` |
| Stream stall: 20 us `m_axis_tready` stall once per chirp at default sizes | no sample lost or duplicated | 768 chirps with 768 stalls, every packet equal to the model, 768 of 768 per-chirp checksums | `make target2` |
| Cube write stall: 20 us write-channel stall once per chirp at default sizes, full build | no sample lost or duplicated | every cube byte of a default frame written exactly once and equal to the model | `make long` (`full_write_stall_default`) |
| Range-FFT SQNR, tone 6 dB below full scale, N = 1,024, window at unity, RTL core output against NumPy float64 | at least 72 dB | 1,200 tones: minimum 71.2 dB, median 78.8 dB; 50-tone CI set: minimum 73.4 dB | `make target3` |
| Same with a periodic Hann window (reported figure) | | 1,200 tones: minimum 79.0 dB, median 80.0 dB | `make target3` |
| Model SQNR sweep at -6 dBFS over 4,200 tones | at least 72 dB | minimum 71.3 dB, 4 tones below 72 dB | `make sweep` |
| Mutants: 23 one-line faults of the front-end units | every one caught, or proved equivalent, at most two waived | 20 killed, 2 waived (reset values never observed), 1 survivor listed below | `make mutants` |
| Head build synthesis, ASAP7, WC corner | | 1,014,773 cells, 223,060 um2 with 338 macros (314 fakeregfile_128x64, 24 fakeregfile_32x46), 65 min | `make synth` |
| Timing of the synthesized head build, data pins, ideal clocks, no wires, before any buffering | no negative slack at 384 MHz and 50 MHz | adc_clk +11.9 ns, crossings +2.3 ns; core_clk fails (see known issues) | `make synth` |

## Known issues

Work may land with these. Each has its reason.

- **Target 3 is missed for a few tones.** At -6 dBFS the minimum over 1,200 tones on the RTL is 71.2 dB against the 72 dB target (median 78.8 dB). The tones that miss lie within 0.05 bin of a bin centre with the peak just above a power of two. The specified output format (an 18-bit mantissa with one block exponent per lane and chirp) is the limit: the exact DFT rounded to that format gives 71.6 dB for the worst tone, while the FFT's own error is about 10 dB lower. Two schemes were tried (one bit per stage after input normalization, 65.5 dB minimum, and the chosen input normalization with convergent block floating point on the small stages, 71.2 dB); the best figure is 71.2 dB.
- **core_clk timing is not closed in the head build.** On the synthesized netlist before placement (`make synth`), 27,712 core_clk endpoints fail at the WC corner, and every one of them passes through an unbuffered net of fanout over 32. The worst, down to -3.2 us, are nets of about 4,099 loads from the range FFT's write index into the chirp-buffer macros and from its reorder into the transpose buffer, where the macro tiling of narrow RAMs shares one word-slot address bit across all 32 lane RAMs. Nets of fanout 64 to 129 in the range FFT's conversion and transpose add 2 to 4 ns against 0.25 to 0.6 ns of logic on the paths inspected. Whether timing closes after buffering is unknown, because no placement was run. The fan-out into the buffer macros should be cut in the RTL (address registers duplicated per group of lanes, or larger single-port macros per ping-pong half). Hold at the BC corner misses by 2 ps.
- **Mutant M06 survives.** It changes the reset value of the cube-hold flag of ctg_seq, which is cleared in the first cycle after reset because CUBE_HOLD resets to 0, so no top-level stimulus can see it. It needs a unit test of ctg_seq or an equivalence proof, and is listed in `dv/mutants/known_survivors.tsv`.
- **The back end is not built.** ctg_dfft, ctg_cfar, ctg_aoa and the detection-list writer of ctg_out do not exist yet, so the full build acquires the range cube only. Target 4 (latency) and the detection-list tests are not run. The rules fixed for them are in `doc/backend.rst` and the cases in `doc/test_plan.rst`.
- **Coverage, formal proofs and place and route have not been run.** `make coverage`, `make formal` and `make pnr` do not exist yet.
- **Cube drops are matched by frame number.** After an ADC-domain reset frame numbers restart from 0, so a frame of the new run could in principle be taken for an older dropped one in ctg_cube. No test restarts frame numbers with a drop pending.
- **Write stalls at a random point of each chirp period were not run at the top level.** The tests place the 20 us stall at a fixed point of every chirp period. Two stalls at random points can nearly join into 40 us, and then the cube unit test saw its record source wait up to 7,859 cycles, which back-pressures the range FFT.
- **Stream checksums repeat after a frame-number restart.** The harness keys per-chirp checksums by frame and chirp, so a test that restarts frame numbers with an ADC reset compares those packets by range instead.
- **Interference settings.** A FACTOR of 16 (unity) or less keeps every sample above IFM_MIN a hit. This is the specified arithmetic, not a fault, and software must program FACTOR above 16.
