# Cotinga-RSP

Cotinga-RSP is the digital core of a 77 GHz TDM-MIMO imaging radar: 16 receivers, 12 transmitters and 192 virtual channels. It places every chirp of an FMCW frame on an exact ADC cycle, turns each chirp into a compressed range cube, and in the full build carries the cube through corner turn, Doppler FFT, noncoherent integration, 2D CFAR and steering-matrix angle estimation to a list of up to 1,024 time-stamped detections. It is written in synthesizable SystemVerilog for a 384 MHz core clock and a 50 MHz ADC clock, with ASAP7 as the reference flow.

Two builds ship from one set of units:

- **head** streams the compressed range cube as Ethernet packets over 128-bit AXI4-Stream.
- **full** writes the range cube to memory through a 256-bit AXI4 master, runs the back end on it, and writes the detection list with range, Doppler, azimuth and elevation to memory.

```
             adc_clk 50 MHz                 |                core_clk 384 MHz
                                            |
 time_ns, sync_in --> ctg_tmg ---- descriptors (async FIFO) ----+
 mmic_* <------------ (profiles, TX table,  |                   |
                       dither, cascade)     |                   v
 adc_lane_i/q ------> ctg_adc ----- beats (async FIFO) ----> ctg_ifm --> ctg_rfft --> ctg_bfp --+--> ctg_out  --> m_axis_* (head)
                      (DC, halfband x1/2/4) |               (blanking)  (FFT, range  (records)  |
                                            |                            select)                 +--> ctg_cube <--> m_axi_*  (full)
                                            |                                                          ^  |
                                            |                      cube reads, write-back, list writes |  v
                                            |                 ctg_out_list <-- ctg_aoa <-- ctg_cfar <-- ctg_dfft
                                            |                 (list, header)   (angles)    (CFAR, list) (corner turn,
                                            |                                                            Doppler FFT, NCI)
 s_axil_*, irq <----------------------------+------------- ctg_seq (registers, banks, commit, phases, errors, interrupts)
```

## Release 1.1

Release 1.1 is this tree. It has every feature of the customer's requirements listed below, in both builds, and no known fault that corrupts data or hangs. It mends the faults found in release 1.0 (design review XF3 to XF9): a chirp of a dropped frame written into a held buffer, angle reads after an empty list, a short RUN low lost at the crossing, one sample of a cut chirp written after an abort, two angle checkers that fired on a correct abort, the RUNNING level crossing from a decode, and reset release timed nowhere. Each figure under Measured results stands against its target with the make target and the commit it ran on. One latency corner misses target 4, layout covers three units and five parts of two others, and the full build was not synthesized on this tree. These and the other open points are under Known issues, each with its reason.

## Features

- Chirp timing engine exact to the ADC cycle: four profiles, a 12-slot TX table with per-transmitter enables and 6-bit phase codes, loop-major chirp order, one LFSR dither value per frame, frame period with the overrun rule, cascade master and slave, gPTP timestamps at every ramp start.
- Shadowed configuration with two banks and configuration generations, so every frame runs with exactly one generation. A chirp runs with the generation its descriptor carries, and a commit completes only once every chirp of the older generation has left, including descriptors still waiting at the clock crossing. The back-end part is latched with each cube buffer.
- Per-lane DC removal (programmed or estimated) and halfband decimation by 1, 2 or 4 with fixed-coefficient shift-and-add filters shared by both stages.
- Interference mitigation: envelope against a running threshold, tapered blanking, per-frame hit counts.
- Range FFT: one streaming radix-2^2 core at two samples per cycle for 16 to 1,024 points, 18-bit words with input normalization and convergent block floating point, bit reversal, range-bin selection, and conversion to 16-bit cube samples rounded once from each bin's own exponent.
- Block floating point: 8-bit mantissas with one exponent per 16-receiver group, 64-byte records.
- Head build: Ethernet packets with a radar header, 32 KB packet buffer.
- Full build memory port: 3-D stride cube addressing, 64 KB front-end write buffer, reads with up to 16 bursts outstanding, fixed write priority (front end, Doppler write-back, list), per-client outstanding counts and error reporting.
- Corner turn and Doppler FFT: a 3,072-record ring used whole with look-ahead across bin pairs, Doppler window, the shared FFT core at 16 to 256 points, Doppler-scale shift, recompression and in-place write-back, noncoherent integration into double-buffered rows.
- CFAR at one cell per cycle: range arm with weighted leading and lagging sides and edge doubling, Doppler arm with wrap, CA, GO and SO on each arm, OS on the Doppler arm with an insertion-sorted window, 3x3 local maximum with a scan-order tie rule, M-deep list (M from 1 to 1,024) that drops the farthest entries first.
- Angle estimation: per-channel calibration, TDM Doppler phase correction, 32 complex MACs over up to 512 steering vectors, peak and four neighbour powers, fetch queue across detections that keeps 16 reads outstanding and reads a detection's exponents as one burst at Nc = 16 and 32.
- Detection list with header, DETECTIONS interrupt after the header's write response, per-phase cycle counters and a latency counter.
- Crossing backlog: when the core falls behind, the ADC side sheds whole chirps at the descriptor crossing and chirp tails at the sample crossing, so descriptors and samples stay paired and every frame ends. SKIPPED_CHIRPS and per-frame FRAME_CHIRPS counts, and SAMPLES_LOST and NO_BUFFER flags in the stream header. ABORT forgets every owed closing descriptor, closing beat and marker and completes only once both crossing FIFOs are empty, so nothing of an aborted run pairs with the next run.
- Each clock domain can be reset alone, and no port accepts a transfer while the logic behind it is in reset.

The specification is in `doc/`: `interface.rst` (ports, registers, event schedule, configuration protocol, packets, memory and the back end), `datapath.rst`, `fft.rst` and `backend.rst` (arithmetic), `units.rst` and `units/` (unit interfaces), `design_review.rst`, `verification.rst`, `test_plan.rst` and `synthesis.rst`. The register header is `include/ctg_rsp_regs.h`.

## Building and testing

The checks run with Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices and Bitwuzla, g++ and Python 3 with NumPy and SciPy. `.ci/run` installs the Python packages and runs the check command:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build, with and without the bound checkers. Waivers are in `rtl/lint_waivers.vlt` and in the sources, each with its reason. |
| `make elab` | Yosys elaborates each build and fails on a latch outside the clock gate, a combinational loop, an undriven or a multiply driven net. |
| `make test` | Unit tests, model tests and top-level tests on fixed seeds with assertions on and random initial state. A top-level failure listed in `dv/tests/known_issues.txt` for its build, seed and failure text is reported as a known issue and does not fail, and every other failure does. |
| `make target1` to `target4` | The measured figures below. |
| `make long` | Default-frame top-level runs outside the CI set. |
| `make sweep` | SQNR sweep of the model over tone frequency and level. |
| `make mutants` | Applies each row of the mutant table `dv/mutants/table.tsv` to a copy of the tree and runs the one case or proof that the row names. |
| `make formal` | SymbiYosys proofs of the FIFOs, the toggle synchronizer, the cube read path and write arbiter, the cube write counts and write-idle levels, the cube buffer hand-over, the corner-turn ring slots, the angle fetch order and the list writer. |
| `make coverage` | Line, branch and cover-point coverage of the CI test set and the unit suites, per unit. With `coverage` among the goals, `make test` builds every model with coverage, so the one run gives both the results and the counters. `make coverage` alone runs the tests first. |
| `make synth` | ASAP7 synthesis of the head build through the OpenROAD flow scripts, with a per-unit table and timing before placement. `make synth SYNTH_BUILD=full` does the same for the full build. |
| `make synth-unit SYNTH_UNIT=...` | One unit alone with the full build's sources, with the same report. |
| `make place PLACE_UNIT=...` | One unit through placement, repair and timing at both corners (see `doc/synthesis.rst`). |
| `make pnr PNR_UNIT=...` | One unit through placement, clock tree synthesis, routing and timing with extracted parasitics at both corners. |
| `make gate` | The head build's synthesized netlist in the C++ harness (one short frame against the model) and in Icarus Verilog from X (control outputs known after reset), outside CI. |
| `make format` | Formats every RTL file with Verible and `rtl/verible_format.flags`; `make lint` fails on a file it would change. |

`.ci/run` passed on a clean clone of commit 9932cef with `env -i HOME=$(mktemp -d) PATH=$PATH /usr/bin/time -v bash .ci/run` in 30 min 26 s of wall time and 163 min of CPU time, on eight cores shared with a gate-level run: lint with the format check, elab, 162 top-level cases and every unit suite with no failure but the one known issue (`angle_ar1_fetch_s12_nc64_r64_one_vector`, see Known issues), coverage (every unit at 90% or more, 7 of 7 cover points), 29 formal tasks in 411 s and the 30 mutants (27 killed, 1 proved equivalent, 2 waived). The longest jobs were `review_list_abort_second_burst_addressed` (693 s, instrumented) and `full_peak_beat_rate_write_stall` (477 s). On two cores (`taskset -c 6,7` in front of the same command, the other six cores busy) `.ci/run` passed for commit 04e819e in 60 min 28 s of wall time and 117 min of CPU time, and was not timed on two cores since.

## Measured results

Targets are the customer's figures. Each figure names the make target that measured it and the tree it ran on. The RTL of commits 04e819e and dea53a8 differs only in ctg_out's packet-buffer write port (df08890) and in renames, and every testbench figure below was taken on both with the same result. On the release 1.1 tree, whose RTL changes are the mends of design review XF3 to XF8, `make target1`, `target2` and `target4` ran again with the results given in their rows, and the CI set passes. `make target3` and `make long` were not run again.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 1. MMIC event schedule over a default frame (12 slots x 64 chirps, dither on, profiles switching slot to slot) | zero deviations, frame timestamp equal to the time bus | 1,536 edges of each of ramp start, TX enable, phase code and ADC window over one default frame, 0 deviations, FRAME_TIME equal to `time_ns` at the first ramp (commit dea53a8, 186 s for the case, and again on the RTL of 429f7cf in 98.6 s) | `make target1` |
| 2. Stream stall: 20 us `m_axis_tready` stall once per chirp at default sizes | no sample lost or duplicated | 768 chirps with 768 stalls of 7,680 core cycles, 768 of 768 per-chirp checksums equal to the model, no CHIRP_OVERRUN (commit dea53a8, 167 s for the case, and again on the RTL of 429f7cf in 81.6 s) | `make target2` |
| 2. Same with the stall at a random point of each chirp period, two stalls nearly joined every fourth period | no sample lost or duplicated | 768 of 768 chirps equal to the model, 192 joined pairs, longest joined stall 79.0 us (commit dea53a8) | `make long` (`target2_stream_stall_random`) |
| 2. Cube write stall: 20 us write-channel stall once per chirp at default sizes, full build, at a fixed and at a random point of each period | no sample lost or duplicated | every one of 12,779,520 cube bytes written exactly once and equal to the model, in both runs, 768 write stalls each, the random one with 192 joined pairs and a longest joined stall of 79.0 us (commit dea53a8) | `make long` (`full_write_stall_default`, `full_write_stall_random_default`) |
| 2. Random AW, W and B handshakes over the default frame, the drawn stalls kept to one 20 us window in each chirp period | no sample lost or duplicated | seeds 1 to 5 pass, every write-back, map and list equal to the model (RTL of e43d619, 1,483 to 2,138 s a seed) | `make long` (`ports_random_handshakes_default`) |
| Crossing backlog: a 300 us output stall over chirps 3.4 us apart, 10 frames, with interference mitigation on, alone and with either domain's reset in the middle, and an abort over a backlog | every frame ends, no chirp carries another chirp's samples | every frame ends as the specification's crossing rules say, and every chirp delivered equals the model, in 15 cases of both builds (commit 0856ea2, and at seed 1 in every CI run since) | `make test` (`review_descriptor_fifo_full*`, `stream_descriptor_fifo_full*`, `*abort_marker_backlog*`, `review_overflow_frame_ends`, `stream_stall_lost_beats`) |
| ABORT and commit at the crossing: ABORT inside a chirp window while markers are owed under a 300 us stall, then RUN as soon as ABORT_BUSY reads 0; APPLY while older descriptors wait in the FIFO | nothing of the aborted run delivered, every chirp with the generation its descriptor carries | every chirp of the next run equal to the model, no old beat delivered, GENERATION.ENGINE and COMMITTED held while older chirps wait, in 4 cases of both builds (owed-marker cases at seeds 1 to 5 or more, commit cases at seeds 1 to 5) | `make test` (`*_abort_owed_marker_then_run`, `*_commit_over_descriptor_backlog`) |
| List writer under ABORT: ABORT at each of 51 offsets across the start of an 11-record list in bursts of 8, 1 and 2 beats, W paced | every abort ends, the next list exact | 51 of 51 aborts end in 308 to 319 cycles with nothing outstanding, next frame's list and header equal to the model (commit dea53a8); on the writer before its drain fix offsets 142 and 143 hang | `make test` (`review_list_abort_second_burst_addressed`) |
| 3. Range-FFT SQNR, tone 6 dB below full scale, N = 1,024, window at unity, range output X_k 2^e_k of the FFT core against a direct float64 DFT computed in C++ by its unit testbench | at least 72 dB | 1,200 tones: minimum 81.92 dB, median 85.04 dB, 2,400 of 2,400 blocks equal to the bit-true reference (commit dea53a8) | `make target3` |
| Same with a periodic Hann window (reported figure) | | 1,200 tones: minimum 79.97 dB, median 81.30 dB (commit dea53a8) | `make target3` |
| 3. Same against NumPy float64, one tone at 2.154 MHz over 256 lane transforms, on the model's 18-bit output, which the RTL reaches only through its stream being equal to the model | at least 72 dB | 85.95 dB with the window at unity, 81.41 dB with Hann, 16 of 16 chirps equal to the model in each (commit dea53a8) | `make -C dv/tests target3` (`target3_sqnr`) |
| Model SQNR sweep at -6 dBFS over 4,200 tones | at least 72 dB | minimum 81.31 dB, median 85.03 dB, none below 72 dB; with Hann every -6 dBFS cell at 80.1 dB or more (commit dea53a8) | `make sweep` |
| 4. Latency from the last ADC sample of a frame that finds the back end idle to its DETECTIONS interrupt, memory at 8 GB/s and 150 ns, bound 1.1 x (R S 16 Nc / 2 + COUNT x vectors x ceil(16 S / 32)) + 20,000 core cycles | within the bound | default frame, 1,024 detections, 256 vectors: 4,730,925 cycles against 5,210,451 (90.8%), or 12.32 ms against 13.57 ms; 1,102 s of wall time for the case on eight shared cores (commit dea53a8), and the same cycle count on the RTL of 429f7cf in 530 s | `make target4` |
| Same at reduced sizes | within the bound | R 128, S 4, 64 vectors, 222 detections: 100,319 against 123,347 (81.3%); DR5 sizes (N = R = 1,024, S 1, Nc 16, 16 vectors, 1,024 detections): 165,011 against 182,202 (90.6%); R 64, S 12, Nc 64, 256 vectors, 472 detections: 1,125,174 against 1,250,029 (90.0%) (commit dea53a8) | `make test` (`angle_target4_reduced`, `angle_dr5_fetch_queue`), `make long` (`angle_latency_s12_nc64`) |
| Same on small steering grids (design review AR1): S 12, one vector, 1,024 detections | within the bound | R 128, Nc 32: 457,326 against 459,296 (99.6%), 55.2 fetch cycles a detection with exponent bursts; R 256, Nc 16: 455,400 (99.2%), 51.9 cycles a detection; R 128, Nc 64: 888,101 against 891,834 (99.6%); **R 64, Nc 64: 494,693 against 459,296 (107.7%, missed, see known issues)**, 91.6 cycles a detection with single exponent beats (commit 04e819e; the first two also on dea53a8). With 2, 4, 8, 16 and 32 vectors at R 128, Nc 32 98.1%, 95.4%, 90.3%, 89.0% and 89.3%, and one vector at R 512, Nc 64 93.2% (commit dea53a8) | `make test` (`angle_ar1_fetch_s12_one_vector`, `angle_ar1_fetch_s12_nc16_one_vector`, `angle_ar1_fetch_s12_nc64_one_vector`, `angle_ar1_fetch_s12_nc64_r64_one_vector`), `make long` (`angle_ar1_fetch_s12_vector_sweep`) |
| The chapter's 77 GHz example: three targets at 30 m, Doppler shifts 18.5, 11.4 and -2.8 kHz, one TX, 256 chirps | exactly three detections at the expected bins | three detections at (range, Doppler) bins (8, 216), (9, 10) and (9, 164), computed from the physics; float check of the model's Doppler spectra 59.25 dB against 46.23 dB and RD map 82.586 dB against 70.548 dB, the map bound allowing for rounding errors shared across channels (seed 1, commit dea53a8, the same figures as on 7a97e51) | `make long` (`backend_chapter_example`) |
| Float CFAR check: NumPy float64 range-Doppler power from the scene's samples, SciPy thresholds and 3x3 maximum, against the model's list | no difference outside the quantization band | 8 random back-end CI cases: 0 differences outside the band (for example 612 inside of 16,384 cells at S 1, Nc 256); chapter example 3 of 3 detections in float and model (commit dea53a8, the same as on 6a83363) | `make test` (back-end cases), `make long` (`backend_chapter_example`) |
| Doppler phase cycles against 1.05 R S 16 Nc / 2 + fill | within the bound | 1.0002 (default), 1.0105 (S 1, Nc 256), 1.0041 (S 12, Nc 16) times the FFT cycles (commit dea53a8) | `make test` (ctg_dfft unit suite) |
| Mutants: 30 one-line faults across the units, half in control logic (deliberate test bugs, each applied to a copy) | every one caught, or proved equivalent, at most two waived | 27 killed, 1 proved equivalent by a sequential proof (M06), 2 waived with their reasons (M07, M12), in the `.ci/run` of commit 9932cef | `make mutants` |
| Formal proofs at small sizes | every property proved, a bounded proof with its depth | 29 of 29 tasks pass in 411 s with two jobs in the `.ci/run` of commit 9932cef: full proofs of the synchronous FIFO at depths 4 and 3, the toggle synchronizer, the cube read path and write arbiter, the cube write counts and write-idle levels on the whole ctg_cube (k-induction, depth 3), the cube buffer hand-over in ctg_seq (pdr), the corner-turn ring slots at Nc 256 with S 1, 3 and 12 (k-induction, depth 3), the angle fetch order at Nc 16 and 32 with S 2 and 3 and at Nc 64 (induction) and the list writer (k-induction, depth 8); the asynchronous FIFO with both clocks free bounded at 36 steps | `make formal` |
| Coverage of the CI test set and the unit suites | 90% of lines and branches, and the test plan's cover points | every unit at 90% or more (lowest ctg_adc, 94.3% of lines), 98.6% of lines and 98.5% of branches overall (every exclusion with its reason in `dv/coverage/exclusions.tsv`), 7 of 7 cover points hit; from the instrumented run of `.ci/run` on a clean clone of commit 9932cef, 162 top-level cases and 7 unit suites | `make test coverage` (in CI) |
| `.ci/run` on two cores | about half an hour | 60 min 28 s of wall time and 117 min of CPU time on a clean clone of commit 04e819e, with `taskset -c 6,7 env -i HOME=$(mktemp -d) PATH=$PATH /usr/bin/time -v bash .ci/run`, the other six cores busy with other work; passed, twice the aim (see known issues) | `.ci/run` |
| Head build synthesis, ASAP7, WC corner | | 863,899 cells, 208,898 um2, 338 macros, 2,781 s of synthesis (commit 429f7cf); per unit in Synthesis and timing and `syn/reports/synth_head.txt` | `make synth` |
| Timing of the synthesized head build before placement, ideal clocks, no wires | no negative slack at 384 MHz and 50 MHz | core_clk +389.2 ps at WC with no failing endpoint once the unbuffered reset nets are left out, adc_clk +13.86 ns, crossings +2.30 ns; hold -2.0 ps at BC at the register-file macro pins, which layout repairs (commit 429f7cf) | `make synth` |
| Full build synthesis, ASAP7, WC corner | | 1,981,184 cells, 614,621 um2, 1,190 macros, 10,858 s of synthesis, peak 7.7 GB (commit 89e4be2) | `make synth SYNTH_BUILD=full` |
| Timing of the synthesized full build before placement | no negative slack at 384 MHz and 50 MHz | adc_clk +13.9 ns, crossings +2.3 ns; core_clk -578 ps at 17 endpoints, all from ctg_ifm's blanking state through `adc_ifm_ready` into the beat FIFO (commit 89e4be2; fixed since by 09875b8, not synthesized again, see known issues) | `make synth SYNTH_BUILD=full` |
| Timing of each unit of the full build synthesized alone, before placement, WC corner, ports at the SoC budgets | no negative slack at 384 MHz and 50 MHz | every unit 0 failing core_clk endpoints, worst +265 ps (ctg_cfar) (commits in Synthesis and timing) | `make synth-unit SYNTH_UNIT=...` |
| Same-cycle reach of every unit input, flops and macro pins | | every input of every unit at 30 or fewer, largest `ifm_rfft_ready` 30, `seq_be_cfg` of ctg_cfar 29, `dfft_cube_wb_valid` 28 (commit 04e819e); the units whose inputs changed since, counted again: ctg_tmg at most 13 (`tmg_ifm_desc_ready`) and ctg_aoa at most 24 (`seq_aoa_start`) on 429f7cf, ctg_cube with each new owner bit at one pin (78cac6d) | `make loads LOADS_UNIT=...` |
| Units past 40,000 cells at reduced sizes for layout, synthesized alone, before placement | no negative slack | ctg_adc LANES 1 26,763 cells, ctg_ifm LANES 2 39,373, ctg_cfar REACH 2 39,265, ctg_cube 37,721, ctg_seq 32,293, all with positive setup at WC and hold at BC; ctg_aoa at MACS 2 (70,708, commit 8f6c0b4), ctg_rfft at LANES 2 and LOG2_N_MAX 4 (90,526) and ctg_dfft (147,106) stay above, and their parts are 399 to 38,876 cells each (commits in Synthesis and timing, Reduced sizes for layout) | `make synth-unit SYNTH_UNIT=... SYNTH_PARAMS=...` |
| Timing after placement and repair, per unit, WC corner | no negative setup slack | ctg_tmg +1.41 ns core, +13.7 ns adc; ctg_seq +0.76 ns; ctg_out +0.80 ns; ctg_bfp +0.73 ns; halfband filter at one lane +7.7 ns; every placed unit with positive hold at BC | `make place PLACE_UNIT=...` |
| Routed units after clock tree synthesis and routing, OpenRCX parasitics, propagated clocks, WC and BC, recovery and removal at every clear pin | no negative slack | no failing endpoint and no routing or antenna violation in any: ctg_tmg (cf7b66f) setup +821.7 ps, hold +20.7 ps, recovery +1,349.4 ps, removal +108.6 ps worst, adc_clk setup +13.66 ns, crossings +1.25 ns or more; ctg_bfp setup +1,115.2 ps, hold +38.8 ps; ctg_out_list setup +1,029.6 ps, hold +37.6 ps; ctg_aoa parts at the unit's smallest size, fetch setup +705.2 ps, peak hold +17.7 ps at its macro inputs, table setup +1,656.6 ps; ctg_dfft parts, NCI setup +235.5 ps and hold +13.4 ps at its macro inputs, scale setup +936.3 ps; removal +108.6 ps or more and recovery +1,349 ps or more in every unit (351e5fd, RTL of these units as on the current tree; per unit in Synthesis and timing, Units after routing) | `make pnr PNR_UNIT=ctg_tmg`, `PNR_UNIT=ctg_bfp`, `PNR_UNIT=ctg_out_list`, `PNR_UNIT=ctg_aoa_fetch PNR_PARAMS="QUEUE_DEPTH 2 MANTISSA_W 16"`, `PNR_UNIT=ctg_aoa_peak`, `PNR_UNIT=ctg_aoa_table PNR_PARAMS="MACS 2"`, `PNR_UNIT=ctg_dfft_nci PNR_PARAMS="QUEUE_DEPTH 5"`, `PNR_UNIT=ctg_dfft_scale` |
| Same for ctg_out | no negative slack | missed in three attempts; best: the second (commit 6e1a1e0) closed hold after clock tree synthesis with 4,547 buffers and left one endpoint at -8.4 ps after global routing, and was lost in detailed routing (see known issues) | `make pnr PNR_UNIT=ctg_out` |
| Gate-level checks of the synthesized head build | one top-level test passes, control outputs known after reset from X | `gate_stream_short` (16 chirps at N 128, one slot): schedule, 16 of 16 chirps and 32 packets equal to the model in 44,129 core cycles, as on the RTL; Icarus from X: 14 control outputs known in each of 4,096 cycles after reset; 3,801 s in all beside CI and a layout, peak 12.7 GB in the Verilator translation (netlist of commit 429f7cf, 863,561 cells) | `make gate` |

## Known issues

Release 1.1 carries these. None corrupts data or hangs. Each has its reason.

- **Target 4 is missed on one small steering grid (design review AR1).** With S 12, one vector, a full list of 1,024 detections, Nc 64 and R 64, the latency is 494,693 cycles against the bound of 459,296 (107.7%, `angle_ar1_fetch_s12_nc64_r64_one_vector`, in the CI set and listed with this latency as its one failure text, commit 04e819e), with the write-back, RD map and list equal to the model. At Nc 64 and more the specification reads a detection's S exponent bytes as S single beats, so a detection takes 24 reads, and 16 reads outstanding (the customer's figure for the memory port) at 150 ns take 91.6 cycles a detection against the 6 MAC cycles that the bound allows it. The fetch keeps 15.5 reads outstanding on average, so only fewer reads a detection or more reads outstanding would close it, and both change the specification. By estimate every full list with one vector misses at Nc 64 or more where R Nc is below about 8,000. The other small grids pass with thin margins: 99.6% at Nc 32 and at Nc 64 with R 128, 99.2% at Nc 16. The release measurement of the target, the default frame, takes 90.8%.
- **Only three units and five parts are routed.** ctg_tmg (cf7b66f), ctg_bfp and ctg_out_list (351e5fd), the fetch, peak and table parts of ctg_aoa at the unit's smallest size and the NCI and scale parts of ctg_dfft (351e5fd) pass `make pnr` with no negative setup, hold, recovery or removal slack at WC and BC and no routing or antenna violation. ctg_out missed `make pnr` in three attempts before the port delays were taken at a register's clock pin (210f029, f479375) and its packet buffer was written from a falling-edge stage (df08890), and no layout of it ran since (Synthesis and timing, Clock tree and hold repair, Port delays). ctg_adc, ctg_ifm, ctg_cfar, ctg_cube and ctg_seq have reduced sizes under 40,000 cells, and ctg_aoa, ctg_rfft and ctg_dfft parts of that size (Synthesis and timing, Reduced sizes for layout), but apart from the five parts named here none of these was laid out, because a layout of 20,000 to 40,000 cells takes one to three hours. The correction and beamformer parts of ctg_aoa, the other parts of ctg_dfft, and ctg_adc, ctg_ifm, ctg_rfft, ctg_cfar, ctg_cube and ctg_seq are therefore not routed.
- **The full build was not synthesized on the release tree.** Its last run (89e4be2) failed core_clk by 578 ps at 17 endpoints, all on `adc_ifm_ready` into the beat FIFO's output-valid copies. ctg_ifm takes that ready from a flop since 09875b8, and the head build, which has the same path, passes core_clk with +389.2 ps on 429f7cf, but the full build's figure on this tree is not measured (its synthesis takes about three hours). Every netlist misses hold by 2.0 ps at BC at the register-file macro pins before layout (a DFFHQNx1 gives 48 ps against the macros' 50 ps hold), which the routed units repair.
- **The build's reset trees are timed only in the unit layouts.** Recovery and removal are met at every clear pin of the routed units, from their reset ports with a budget of 30% of the core period outside the unit. No whole build is laid out, so the trees from the two reset synchronizers to the tens of thousands of clear pins of a build are not timed. Before placement those nets are unbuffered, and the head netlist counts 30,946 failing reset paths at WC (worst -58.7 ns), which its report leaves out.
- **Only the head netlist is simulated at gate level.** `make gate` passes on the head netlist of 429f7cf. The full netlist (1,981,184 cells) was not simulated, because its Verilator translation is estimated at about 29 GB from the head run (Synthesis and timing, Memory of the full netlist). Each run uses seed 1 only, with zero delays and no clock tree.
- **CI takes an hour on two cores.** `.ci/run` took 60 min 28 s and 117 min of CPU time on two cores for commit 04e819e, within CI's limit of 120 minutes and twice the half-hour aim. Most of it is the coverage-instrumented top-level builds and cases (2,641 s) and the mutant copies (682 s).
- **Some meeting points of requests are held by proofs and assertions only.** The interface specification gives the outcome of every point where two requests meet, and top-level cases run most of them, among them RUN and a second ABORT during an abort, an abort met by an ADC-domain reset, several frames ending in one abort, and register writes meeting an error or skip event. CUBE_HOLD or BACKEND_PAUSE written in the cycle of a buffer's return or a DOPPLER start, a frame start in the cycle its buffer is freed, a table access in a phase's boundary cycle and a slave's sync edge in the cycle of an adoption cannot be placed from the ports, so the cube buffer proof and checker assertions hold them. Verification (Requests that meet) lists each point with its case. An aborted frame in the second slot is recorded one cycle after the abort ends, once the front end is empty. The engine takes many cycles to restart, so no new chirp can reach the front end before then, but a faster restart would leave that frame open.
- **A float check can be undecided at an unlucky seed.** The float check of the model cannot decide a frame in which map cells at or near 2^24 - 1 leave more than 1% of its decisions out of the float comparison. On 04e819e this happens in `backend_cfar_limits` at seed 8 (2.21% of frame 3, Doppler OS with Td 12 and k 24) and in `backend_size_s12_nc16` at seed 4 (1.61%), while the write-back, RD map and list of both equal the model. The CI set passes at seeds 2 and 3, and its 65 random-stimulus cases at seeds 4 to 8 (324 of 325 runs). CI runs seed 1, where both cases pass, so they are not on the known-issue list, and a run of either at its failing seed fails.
- **An earlier firing of the cube buffer checker is unexplained.** It was reported in abort-over-backlog and CFAR cases on commit 614cbe3. The checker and its proof were strengthened since (0d5d12b, 859b569). The four abort-over-backlog cases and the three CFAR cases of that report pass with the strengthened checker at seeds 1 and 4 to 20 on 04e819e, 125 of 126 runs, the one failure being the float check above, and at seed 1 on dea53a8.
- **The backlog checks cannot always see K.** A chirp that lost beats delivers zeros whatever K was when it also found no free range-FFT buffer half, compression hides samples near the cut, and the full build reports the flags only as per-frame counts (FRAME_CHIRPS). The backlog walk then keeps, per lane, every running state that explains the output, so lanes can pair states of different K, and a chirp discarded by an abort is tried both with and without its pass through interference mitigation.
- **What the crossing cases cannot see.** The ABORT and commit rules at the clock crossing are specified, in the RTL and run by four CI cases, but the ports cannot tell whether the first chirp to lose beats kept any, so a closing beat owed at the abort is likely in `*_abort_owed_marker_then_run` and not shown. GENERATION.ENGINE has no upper bound in the commit cases, and COMMITTED in the full build is bounded only by the ramp rule. These rules are asserted in simulation only and have no proof. In the head build a frame still waiting for its last chirp when the frame two numbers later starts ends as aborted.
- **The RD-map float check is coarse.** `dv/py/check_backend.py` adds the deviations of a cell's channels in full, because channels with nearly equal inputs carry nearly equal rounding errors. Where channels are in fact independent this bound is up to 10 log10(16 S) dB looser (12 dB at S 1, 23 dB at S 12). The Doppler spectra keep their tight budget, and the map and lists are compared exactly with the model.
- **ctg_adc is large.** It is 379,380 cells in the head build (commit 429f7cf), from 32 lane components each with its own filter and sample lines.
- **Formal limits.** The per-client write counts and write-idle levels of ctg_cube are proved on the whole unit at small sizes (`ctg_cube_counts`, k-induction of depth 3), but the 64-burst cover of the write-back is not reached, because at the built sizes it stops granting at 50 open bursts. The asynchronous FIFO proof is bounded at 36 steps, and metastability is not modelled.
- **Tables 4 to 7 are not part of a configuration generation.** Software reloads them with RUN clear and the back end drained (Interface specification, Back end). A phase started right after a table access is kept off the angle tables by the pipeline's depth, which a checker asserts in simulation only.
- **A glitch of a crossing level cannot be shown in simulation.** STATUS.RUNNING now crosses from a flop, `a_running_exact` asserts that the flop equals the engine state in every cycle, and the synthesis note lists every level that crosses through a two-flop synchronizer with its launching flop. `status_running_steady_in_run` polls RUNNING through a run, but a zero-delay simulation never glitches, so the case would pass on the old decode too.
- **Interference settings.** A FACTOR of 16 (unity) or less keeps every sample above IFM_MIN a hit. This is the specified arithmetic, not a fault, and software must program FACTOR above 16.
