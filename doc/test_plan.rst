Test plan
=========

The tests that run today are listed with their results in :doc:`verification`, :doc:`verification_tests` and :doc:`verification_fft`. The back-end cases of this plan that the present release can run (DR1, DR7, DR8, the list header after the last record response, ties across the Doppler wrap, the list at M and M + 1, and the chapter example) are written and described in :doc:`verification_tests`. This note keeps the cases that still wait for a unit or a figure, so that they are written as soon as it exists. Each names the rule it checks.

Back end
--------

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - Angle after the write-back (DR1, second half)
     - Default sizes, M = 1, one target in bin pair 0, a long write stall on the last Doppler write-back.
     - The angle result equals the model. It waits for ctg_aoa, and the order part of DR1 runs today.
   * - Angle fetch queue (DR5)
     - N = R = 1,024, S = 1, Nc = 16, 16 steering vectors, 1,024 detections.
     - Latency within 1.1 x (Doppler FFT cycles + AoA MAC cycles) + 20,000 core cycles.
   * - Corner-turn look-ahead (DR6)
     - S = 1, Nc = 256, R = 512.
     - Latency within the same bound.
   * - Latency target
     - Reduced frame in CI, default frame with 1,024 detections in release, memory at 8 GB/s with 150 ns read latency.
     - Last ADC sample to the detection interrupt within the bound of target 4.

Sign-off
--------

* Coverage of 90 % of lines and branches with the cover points of the cases above.
* SymbiYosys proofs at small sizes of ordering, exclusive bank ownership, nothing lost or duplicated in the crossing FIFOs and the write buffer, and progress within a bound, each also as concurrent SVA run in Verilator.
* The synthesized netlist passing one top-level test, and leaving reset with every control output known when started from X in Icarus.
