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
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build, with and without the bound checkers. Waivers are in `rtl/lint_waivers.vlt` and in the sources, each with its reason. |
| `make elab` | Yosys elaborates each build and fails on a latch outside the clock gate, a combinational loop, an undriven or a multiply driven net. |
| `make test` | Unit tests, model tests and top-level tests on fixed seeds with assertions on and random initial state. Known issues are reported but do not fail. |
| `make target1`, `target2`, `target3` | The measured figures below. |
| `make long` | Default-frame top-level runs outside the CI set. |
| `make sweep` | SQNR sweep of the model over tone frequency and level. |
| `make mutants` | Applies the mutant table `dv/mutants/table.tsv` to copies of the tree and runs each row's test. |
| `make synth` | ASAP7 synthesis and timing of the head build through the OpenROAD flow scripts. |

## Measured results

## Known issues
