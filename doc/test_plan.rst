Test plan
=========

The tests that run today are listed with their results in :doc:`verification`, :doc:`verification_tests` and :doc:`verification_fft`. This note keeps the cases that wait for units not built yet, so that they are written as soon as their unit exists. Each names the rule it checks.

Back end
--------

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - Write-back before angle fetch (DR1)
     - Default sizes, M = 1, one target in bin pair 0, a long write stall on the last Doppler write-back.
     - DOPPLER ends only after every write-back response, and the angle result equals the model.
   * - Angle fetch queue (DR5)
     - N = R = 1,024, S = 1, Nc = 16, 16 steering vectors, 1,024 detections.
     - Latency within 1.1 x (Doppler FFT cycles + AoA MAC cycles) + 20,000 core cycles.
   * - Corner-turn look-ahead (DR6)
     - S = 1, Nc = 256, R = 512.
     - Latency within the same bound.
   * - NCI double buffering (DR7)
     - Nc = 256, Gr + Tr = 16, back-to-back bin pairs.
     - RD map and detection list bit-exact to the model.
   * - Doppler scale (DR8)
     - Nc = 64, Hann Doppler window, a strong target.
     - Angle and list equal to the model.
   * - List header after the last record response
     - LIST phase with SLVERR on the last record write and its response delayed past the header's issue point.
     - The header is issued only after the list client has no write outstanding, and it carries the bad flag (:doc:`backend`).
   * - Local-maximum ties across the Doppler wrap
     - Two cells at Doppler bins Nc - 1 and 0 of one range bin, both saturated and above threshold.
     - Exactly one detection, at bin 0 (:doc:`backend`).
   * - List filling exactly at M
     - M detections in a frame, then M + 1.
     - M entries, then the farthest overwritten and the overwritten count at 1.
   * - Chapter example
     - Single-TX profile of 256 chirps, three targets at 30 m with Doppler shifts of 18.5, 11.4 and -2.8 kHz.
     - Three detections.
   * - Latency target
     - Reduced frame in CI, default frame with 1,024 detections in release, memory at 8 GB/s with 150 ns read latency.
     - Last ADC sample to the detection interrupt within the bound of target 4.

Sign-off
--------

* Coverage of 90 % of lines and branches with the cover points of the cases above.
* SymbiYosys proofs at small sizes of ordering, exclusive bank ownership, nothing lost or duplicated in the crossing FIFOs and the write buffer, and progress within a bound, each also as concurrent SVA run in Verilator.
* The synthesized netlist passing one top-level test, and leaving reset with every control output known when started from X in Icarus.
