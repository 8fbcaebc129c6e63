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
| `make test` | Unit tests, model tests and top-level tests on fixed seeds with assertions on and random initial state. Known issues are reported but do not fail. |
| `make target1` to `target4` | The measured figures below. |
| `make long` | Default-frame top-level runs outside the CI set. |
| `make sweep` | SQNR sweep of the model over tone frequency and level. |
| `make mutants` | Applies each row of the mutant table `dv/mutants/table.tsv` to a copy of the tree and runs the one case or proof that the row names. |
| `make formal` | SymbiYosys proofs of the FIFOs, the toggle synchronizer, the cube read path and write arbiter, the cube buffer hand-over, the corner-turn ring slots, the angle fetch order and the list writer. |
| `make coverage` | Line, branch and cover-point coverage of the CI test set and the unit suites, per unit. With `coverage` among the goals, `make test` builds every model with coverage, so the one run gives both the results and the counters. `make coverage` alone runs the tests first. |
| `make synth` | ASAP7 synthesis of the head build through the OpenROAD flow scripts, with a per-unit table and timing before placement. `make synth SYNTH_BUILD=full` does the same for the full build. |
| `make synth-unit SYNTH_UNIT=...` | One unit alone with the full build's sources, with the same report. |
| `make place PLACE_UNIT=...` | One unit through placement, repair and timing at both corners (see `doc/synthesis.rst`). |
| `make pnr PNR_UNIT=...` | One unit through placement, clock tree synthesis, routing and timing with extracted parasitics at both corners. |
| `make gate` | The head build's synthesized netlist in the C++ harness (one short frame against the model) and in Icarus Verilog from X (control outputs known after reset), outside CI. |
| `make format` | Formats every RTL file with Verible and `rtl/verible_format.flags`; `make lint` fails on a file it would change. |

`.ci/run` passed on a clean clone of commit 89d9caa with `env -i HOME=$(mktemp -d) PATH=$PATH /usr/bin/time -v bash .ci/run` in 30 min 51 s of wall time and 170 min of CPU time, on eight cores (the clone of 736ca34 before it took 32 min 30 s beside a whole-build synthesis): lint with the format check, elab, 136 top-level cases and every unit suite with no failure and no known issue, coverage (every unit at 90% or more, 7 of 7 cover points), 25 formal tasks in 359 s and the 30 mutants (27 killed, 1 proved equivalent, 2 waived). The longest jobs were `review_list_abort_second_burst_addressed` (838 s, instrumented) and `full_peak_beat_rate_write_stall` (571 s). The last figure on two cores of an idle machine, 54 min 14 s of wall time and 105 min of CPU time for commit 218535e, predates most of the cases and proofs, and this tree was not timed on two cores.

## Measured results

Targets are the customer's figures. Each figure names the make target that measured it and the tree it ran on.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 1. MMIC event schedule over a default frame (12 slots x 64 chirps, dither on, profiles switching slot to slot) | zero deviations, frame timestamp equal to the time bus | 1,536 edges of each of ramp start, TX enable, phase code and ADC window over one default frame, 0 deviations, FRAME_TIME equal to `time_ns` at the first ramp (commit 8f6c0b4, 157 s for the case) | `make target1` |
| 2. Stream stall: 20 us `m_axis_tready` stall once per chirp at default sizes | no sample lost or duplicated | 768 chirps with 768 stalls of 7,680 core cycles, 768 of 768 per-chirp checksums equal to the model, no CHIRP_OVERRUN (commit 8f6c0b4, 119 s for the case) | `make target2` |
| 2. Same with the stall at a random point of each chirp period, two stalls nearly joined every fourth period | no sample lost or duplicated | 768 of 768 chirps equal to the model, 192 joined pairs, longest joined stall 79.0 us (commit 8f6c0b4) | `make long` (`target2_stream_stall_random`) |
| 2. Cube write stall: 20 us write-channel stall once per chirp at default sizes, full build, at a fixed and at a random point of each period | no sample lost or duplicated | every one of 12,779,520 cube bytes written exactly once and equal to the model, in both runs, 768 write stalls each, the random one with 192 joined pairs and a longest joined stall of 79.0 us (commit 8f6c0b4) | `make long` (`full_write_stall_default`, `full_write_stall_random_default`) |
| Crossing backlog: a 300 us output stall over chirps 3.4 us apart, 10 frames, with interference mitigation on, alone and with either domain's reset in the middle, and an abort over a backlog | every frame ends, no chirp carries another chirp's samples | every frame ends as the specification's crossing rules say, and every chirp delivered equals the model, in 15 cases of both builds (commit 0856ea2) | `make test` (`review_descriptor_fifo_full*`, `stream_descriptor_fifo_full*`, `*abort_marker_backlog*`, `review_overflow_frame_ends`, `stream_stall_lost_beats`) |
| ABORT and commit at the crossing: ABORT inside a chirp window while markers are owed under a 300 us stall, then RUN as soon as ABORT_BUSY reads 0; APPLY while older descriptors wait in the FIFO | nothing of the aborted run delivered, every chirp with the generation its descriptor carries | every chirp of the next run equal to the model, no old beat delivered, GENERATION.ENGINE and COMMITTED held while older chirps wait, in 4 cases of both builds (owed-marker cases at seeds 1 to 5 or more, commit cases at seeds 1 to 5) | `make test` (`*_abort_owed_marker_then_run`, `*_commit_over_descriptor_backlog`) |
| List writer under ABORT: ABORT at each of 51 offsets across the start of an 11-record list in bursts of 8, 1 and 2 beats, W paced | every abort ends, the next list exact | 51 of 51 aborts end in 307 to 322 cycles with nothing outstanding, next frame's list and header equal to the model; on the writer before its drain fix offsets 142 and 143 hang | `make test` (`review_list_abort_second_burst_addressed`) |
| 3. Range-FFT SQNR, tone 6 dB below full scale, N = 1,024, window at unity, range output X_k 2^e_k of the FFT core against a direct float64 DFT computed in C++ by its unit testbench | at least 72 dB | 1,200 tones: minimum 81.92 dB, median 85.04 dB, 2,400 of 2,400 blocks equal to the bit-true reference (commit 8f6c0b4) | `make target3` |
| Same with a periodic Hann window (reported figure) | | 1,200 tones: minimum 79.97 dB, median 81.30 dB (commit 8f6c0b4) | `make target3` |
| 3. Same against NumPy float64, one tone at 2.154 MHz over 256 lane transforms, on the model's 18-bit output, which the RTL reaches only through its stream being equal to the model | at least 72 dB | 85.95 dB with the window at unity, 81.41 dB with Hann, 16 of 16 chirps equal to the model in each (commit 8f6c0b4) | `make -C dv/tests target3` (`target3_sqnr`) |
| Model SQNR sweep at -6 dBFS over 4,200 tones | at least 72 dB | minimum 81.31 dB, median 85.03 dB, none below 72 dB; with Hann every -6 dBFS cell at 80.1 dB or more (commit 8f6c0b4) | `make sweep` |
| 4. Latency from the last ADC sample of a frame that finds the back end idle to its DETECTIONS interrupt, memory at 8 GB/s and 150 ns, bound 1.1 x (R S 16 Nc / 2 + COUNT x vectors x ceil(16 S / 32)) + 20,000 core cycles | within the bound | default frame, 1,024 detections, 256 vectors: 4,730,924 cycles against 5,210,451 (90.8%), or 12.32 ms against 13.57 ms, 8 cycles more than on 17f502f; 797 s of wall time for the case and about 1.5 min for the harness build, on eight shared cores (commit 8f6c0b4) | `make target4` |
| Same at reduced sizes | within the bound | R 128, S 4, 64 vectors, 222 detections: 100,319 against 123,347 (81.3%); DR5 sizes (N = R = 1,024, S 1, Nc 16, 16 vectors, 1,024 detections): 165,010 against 182,202 (90.6%); R 64, S 12, Nc 64, 256 vectors, 472 detections: 1,125,173 against 1,250,029 (90.0%) (commit 8f6c0b4, each 7 or 8 cycles more than on 17f502f) | `make test` (`angle_target4_reduced`, `angle_dr5_fetch_queue`), `make long` (`angle_latency_s12_nc64`) |
| Same on a small steering grid (design review AR1): R 128, S 12, Nc 32, one vector, 1,024 detections | within the bound | 458,146 against 459,296 (99.7%), 56.0 fetch cycles a detection with exponent bursts; at Nc 16 (R 256) 456,406 against 459,296 (99.4%), 52.9 fetch cycles a detection (commit 8f6c0b4, the same cycles as on b99bc6f, where the registered cube port added 826 cycles to the Nc 32 case). With 2, 4, 8, 16 and 32 vectors 98.3%, 95.5%, 90.4%, 89.0% and 89.3%, and one vector at R 512, Nc 64 93.2% (commit 8f6c0b4; on 89e4be2 the first three were 98.1%, 95.4% and 90.3%) | `make test` (`angle_ar1_fetch_s12_one_vector`, `angle_ar1_fetch_s12_nc16_one_vector`), `make long` (`angle_ar1_fetch_s12_vector_sweep`) |
| The chapter's 77 GHz example: three targets at 30 m, Doppler shifts 18.5, 11.4 and -2.8 kHz, one TX, 256 chirps | exactly three detections at the expected bins | three detections at (range, Doppler) bins (8, 216), (9, 10) and (9, 164), computed from the physics; float check of the model's Doppler spectra 59.25 dB against 46.23 dB and RD map 82.586 dB against 70.548 dB, the map bound allowing for rounding errors shared across channels (seed 1, commit 8f6c0b4, the same figures as on 7a97e51) | `make long` (`backend_chapter_example`) |
| Float CFAR check: NumPy float64 range-Doppler power from the scene's samples, SciPy thresholds and 3x3 maximum, against the model's list | no difference outside the quantization band | 8 random back-end CI cases: 0 differences outside the band (for example 612 inside of 16,384 cells at S 1, Nc 256); chapter example 3 of 3 detections in float and model (commit 6a83363, and again on 8f6c0b4 with 0 differences) | `make test` (back-end cases), `make long` (`backend_chapter_example`) |
| Doppler phase cycles against 1.05 R S 16 Nc / 2 + fill | within the bound | 1.0002 (default), 1.0105 (S 1, Nc 256), 1.0041 (S 12, Nc 16) times the FFT cycles | `make test` (ctg_dfft unit suite) |
| Mutants: 30 one-line faults across the units, half in control logic | every one caught, or proved equivalent, at most two waived | 27 killed, 1 proved equivalent by a sequential proof (M06), 2 waived with their reasons (M07, M12), in the `.ci/run` of commit 736ca34; M17 left the table when its line was removed and M33 was drawn in its place | `make mutants` |
| Formal proofs at small sizes | every property proved, a bounded proof with its depth | 25 of 25 tasks pass in 359 s with two jobs in the `.ci/run` of commit 736ca34 on eight shared cores: full proofs of the synchronous FIFO at depths 4 and 3, the toggle synchronizer, the cube read path and write arbiter, the cube buffer hand-over in ctg_seq (pdr), the corner-turn ring slots at Nc 256 with S 1, 3 and 12 (k-induction, depth 3), the angle fetch order at Nc 16 and 32 with S 2 and 3 and at Nc 64 (induction) and the list writer (k-induction, depth 8); the asynchronous FIFO with both clocks free bounded at 36 steps | `make formal` |
| Coverage of the CI test set and the unit suites | 90% of lines and branches, and the test plan's cover points | every unit at 90% or more (lowest ctg_adc, 92.9% of lines), 98.5% of lines and 98.4% of branches overall (every exclusion with its reason in `dv/coverage/exclusions.tsv`), 7 of 7 cover points hit; from the instrumented run of `.ci/run` on a clean clone of commit 736ca34, 136 top-level cases and 7 unit suites | `make test coverage` (in CI) |
| Head build synthesis, ASAP7, WC corner | | 849,421 cells, 206,119 um2, 338 macros (commit a639d21); per unit in `doc/synthesis.rst` | `make synth` |
| Timing of the synthesized head build before placement, data pins, ideal clocks | no negative slack at 384 MHz and 50 MHz | adc_clk +12.0 ns, crossings +2.3 ns; core_clk -6.8 ns at 962 endpoints, all on the descriptor valid through ctg_ifm's admission, which ctg_ifm registers since (not re-timed, see known issues); hold -2.0 ps at BC | `make synth` |
| Full build synthesis, ASAP7, WC corner | | 1,981,184 cells, 614,621 um2, 1,190 macros, 10,858 s of synthesis, peak 7.7 GB (commit 89e4be2); per unit in `doc/synthesis.rst` and `syn/reports/synth_full.txt` | `make synth SYNTH_BUILD=full` |
| Timing of the synthesized full build before placement, data pins, ideal clocks | no negative slack at 384 MHz and 50 MHz | adc_clk +13.9 ns, crossings +2.3 ns; core_clk -578 ps at 17 endpoints, all on the ready of ctg_ifm into the 17 output-valid copies of the beat FIFO, a net unbuffered across the kept units (commit 89e4be2, see known issues); at 7f5c1ca it was -13.6 ns at 980 endpoints and at 5871d11 -13.9 ns at 26,823; hold -2.0 ps at BC at the register-file macros | `make synth SYNTH_BUILD=full` |
| Timing after placement and repair, per unit, WC corner | no negative setup slack | ctg_tmg +1.41 ns core, +13.7 ns adc; ctg_seq +0.76 ns; ctg_out +0.80 ns; ctg_bfp +0.73 ns; halfband filter at one lane +7.7 ns; every placed unit with positive hold at BC | `make place PLACE_UNIT=...` |
| Timing of each unit of the full build synthesized alone, before placement, WC corner, ideal clocks, ports at the SoC budgets | no negative slack at 384 MHz and 50 MHz | every unit 0 failing core_clk endpoints, worst +265 ps (ctg_cfar); 1,968,242 cells, 608,777 um2 and 1,190 macros over the eleven units; before the timing changes of this tree 2,078 + 195 + 192 + 107 + 7 endpoints failed in ctg_dfft, ctg_cfar, ctg_rfft, ctg_ifm and ctg_cube (per unit and commit in `doc/synthesis.rst`) | `make synth-unit SYNTH_UNIT=...` |
| Units past 40,000 cells at reduced sizes for layout, synthesized alone, before placement | under about 40,000 cells, no negative slack | ctg_adc LANES 1 26,763 cells, ctg_ifm LANES 2 39,373, ctg_cfar REACH 2 39,265, ctg_cube 37,721, ctg_seq 32,293, all with positive setup at WC and hold at BC; ctg_aoa at MACS 2 (69,081), ctg_rfft at LANES 2 and LOG2_N_MAX 4 (90,526) and ctg_dfft (147,106) stay above, and the parts of ctg_dfft are 3,566 to 38,876 cells each (commits in `doc/synthesis.rst`, Reduced sizes for layout) | `make synth-unit SYNTH_UNIT=... SYNTH_PARAMS=...` |
| Timing of ctg_bfp after clock tree synthesis and routing, OpenRCX parasitics, propagated clocks | no negative slack | setup +749 ps at WC, +911 ps at BC; hold +35 ps at WC, +43 ps at BC; 0 routing violations (commit 0a43f9e) | `make pnr PNR_UNIT=ctg_bfp` |
| Same for ctg_out_list | no negative slack | setup +768 ps at WC, +1,329 ps at BC; hold +32 ps at WC, +37 ps at BC; 0 routing violations; 12,406 cells, 2,095 um2 (commit 9cb57f5) | `make pnr PNR_UNIT=ctg_out_list` |
| Same for ctg_out | no negative slack | stopped in clock tree synthesis: 1,552 hold endpoints at the packet buffer's macros, worst -82 ps (commit d6bd583, see known issues) | `make pnr PNR_UNIT=ctg_out` |
| Gate-level checks of the synthesized head build (commit a639d21) | one top-level test passes, control outputs known after reset from X | `gate_stream_short` (16 chirps at N 128, one slot): schedule, 16 of 16 chirps and 32 packets equal to the model; Icarus from X: 14 control outputs known in each of 4,096 cycles after reset. The full netlist of commit 89e4be2 (1,981,184 cells) was not simulated, because its Verilator translation is estimated at about 29 GB from the head run (`doc/synthesis.rst`, Memory of the full netlist), and the head build was not synthesized again | `make gate` |

## Known issues

Work may land with these. Each has its reason.

- **core_clk of the full build misses by 578 ps before placement, at 17 endpoints.** `make synth SYNTH_BUILD=full` on commit 89e4be2 (every input register up to the crossing FIFO's read side, not the inputs registered after it) fails core_clk only from the blanking state of ctg_ifm through `adc_ifm_ready` to the 17 output-valid copies of the beat FIFO in ctg_adc: about 600 ps of logic and the slew of the ready net, which nothing buffers across the kept units before placement. The table-write, descriptor and read-advance paths of the earlier runs (-13.6 ns at 980 endpoints on 7f5c1ca) are gone. The fix, the ready of ctg_ifm to the beat FIFO taken from a flop, is not made. The head build was not synthesized on this tree (last on a639d21), the inputs registered after 89e4be2 were checked by load counts and unit synthesis only, and hold misses by 2.0 ps at BC at the register-file macros in every netlist, which layout must repair (`doc/synthesis.rst`, Clock tree and hold repair).
- **A few handshake inputs reach a little more than 32 flops.** The valid and ready ports that meet a `ctg_skid_buffer` with a wide payload reach two or three flop pins per 48 data bits of its state through one gate per group: `dfft_cube_wb_valid` 48, `ifm_rfft_ready` 39, `dfft_cube_wb_ready` and `bfp_out_record_ready` 37, `bfp_cube_record_valid` 36 and `rfft_bfp_ready` 33 (`make loads`). Every other unit input reaches 32 or fewer in its last count. The direct load of each is at most 11 gates.
- **Only two units are routed.** ctg_bfp (commit 0a43f9e) and ctg_out_list (commit 9cb57f5) pass `make pnr` with no negative slack at WC and BC and no routing violation, with the clock tree settings before the change described in `doc/synthesis.rst` (Clock tree and hold repair). The first `make pnr PNR_UNIT=ctg_out` (commit d6bd583) stopped in clock tree synthesis on 1,552 hold endpoints at the packet buffer's macros, worst -82 ps. The second attempt, with the new settings on commit 6e1a1e0, got through clock tree synthesis and its hold repair (2,219 endpoints, worst -258.5 ps, closed to the 10 ps margin with 4,547 buffers), global routing and the repair after it (516 endpoints, one left at -8.4 ps), and was in detailed routing (10,351 violations after the first iteration) when the machine running it was shut down, so it has no result and its logs were lost. Every unit past about 40,000 cells now has top parameters for a reduced layout run (`doc/synthesis.rst`, Reduced sizes for layout): ctg_adc (LANES 1, 26,763 cells), ctg_ifm (LANES 2, 39,373), ctg_cfar (REACH 2, 39,265), ctg_cube (37,721) and ctg_seq (32,293) come under 40,000, while ctg_aoa (MACS 2, 69,081), ctg_rfft (LANES 2 and LOG2_N_MAX 4, 90,526) and ctg_dfft (147,106) do not, because their multipliers and the record format set a floor, so they run part by part (the largest part of ctg_dfft is 38,876 cells). None of these was placed or routed, because this tree's one long run was the whole-build synthesis.
- **Target 4 holds with a thin margin on small steering grids (design review AR1).** With the exponents of a detection read as one burst at Nc = 32 and, since commit 603040f, as one burst of ceil(S / 2) beats at Nc = 16, R = 128, S = 12, one vector and 1,024 detections take 99.7% of the bound at Nc = 32 (`angle_ar1_fetch_s12_one_vector`, 1,150 cycles to spare) and R = 256 takes 99.4% at Nc = 16 (`angle_ar1_fetch_s12_nc16_one_vector`), on commit b99bc6f. Every cycle added to the cube read path adds about one cycle a detection, and the registered cube port cost the Nc = 32 case 826 cycles. Nc = 64 at R = 128 with one vector was not measured.
- **The backlog checks cannot always see K.** A chirp that lost beats delivers zeros whatever K was when it also found no free range-FFT buffer half, compression hides samples near the cut, and the full build reports the flags only as per-frame counts (FRAME_CHIRPS). The backlog walk then keeps, per lane, every running state that explains the output, so lanes can pair states of different K, and a chirp discarded by an abort is tried both with and without its pass through interference mitigation.
- **What the crossing cases cannot see.** The ABORT and commit rules at the clock crossing are specified, in the RTL and run by four CI cases, but the ports cannot tell whether the first chirp to lose beats kept any, so a closing beat owed at the abort is likely in `*_abort_owed_marker_then_run` (an undisturbed run of the same set-up owed one and at least two markers) and not shown. GENERATION.ENGINE has no upper bound in the commit cases, and COMMITTED in the full build is bounded only by the ramp rule. These rules are asserted in simulation only and have no proof. In the head build a frame still waiting for its last chirp when the frame two numbers later starts ends as aborted.
- **Gaps in the memory-port cases.** No case gives an error response to the angle fetch (client 3), and the random handshake case at the default frame (`ports_random_handshakes_default`, `make long`) ran at seed 1 only. A Doppler-fetch read beat with an error response is used as zero, and the cases then compare that frame's header, BAD flag and counts but not its write-back, map and records.
- **The RD-map float check is coarse.** `dv/py/check_backend.py` now adds the deviations of a cell's channels in full, because channels with nearly equal inputs carry nearly equal rounding errors (the chapter example failed the bound for independent errors, 82.586 against 82.589 dB). Where channels are in fact independent this bound is up to 10 log10(16 S) dB looser (12 dB at S 1, 23 dB at S 12). The Doppler spectra keep their tight budget, and the map and lists are compared exactly with the model.
- **An earlier firing of the cube buffer checker is unexplained.** It was reported in abort-over-backlog and CFAR cases on commit 614cbe3. The same cases at seeds 1 to 4, and the whole CI set, pass with it on that commit and on this tree.
- **CI is likely longer than its half-hour aim on two cores.** `.ci/run` took 32 min 30 s on eight shared cores with 171 min of CPU time (commit 736ca34). Scaled from the last two-core measurement (54 min 14 s for 105 min of CPU at commit 218535e), two cores would need about 90 minutes, within CI's limit but three times the aim. Most of it is the coverage-instrumented top-level builds and cases, which take about twice the CPU time of plain ones, and the mutant builds. This tree was not timed on two cores.
- **ctg_adc is large.** It is 377,606 cells in the head build (commit a639d21), the second largest unit after ctg_aoa, from 32 lane components each with its own filter and sample lines.
- **Formal proofs do not reach the per-client outstanding counts and write-idle levels of ctg_cube**, which is too large to prove whole. Those rules are checked by its bound checker in simulation. The asynchronous FIFO proof is bounded at 36 steps, and metastability is not modelled.
- **Tables 4 to 7 are not part of a configuration generation.** Software reloads them with RUN clear and the back end drained (`doc/interface.rst`, Back end). A phase started right after a table access is kept off the angle tables by the pipeline's depth, which a checker asserts in simulation only.
- **Interference settings.** A FACTOR of 16 (unity) or less keeps every sample above IFM_MIN a hit. This is the specified arithmetic, not a fault, and software must program FACTOR above 16.
