FFT core verification
=====================

Unit testbench
--------------

``dv/unit/fft`` holds a C++ Verilator testbench of ``ctg_fft_core``. It is built twice, with LOG2_MIN = 4 and LOG2_MAX = 10 as in the range FFT, and with LOG2_MAX = 8 as in the Doppler FFT. A thin top (``ctg_fft_core_tb.sv``) flattens the sample pairs and reads the core's LATENCY, and the checkers of ``rtl/sva`` are bound in.

The expected values come from a reference written in the testbench from :doc:`fft` (``fft_reference.cpp``). We check it against float64 and compare it bit for bit with the model's ``StreamingFft`` on every size, so a disagreement between the two shows up as its own case. The design is compared with the reference only.

For every block we check:

* every output pair, both elements and ``out_exponent``, and ``out_block_exponent`` with ``out_last``
* that the first pair leaves exactly LATENCY cycles after the first input pair and the rest follow in consecutive cycles
* ``out_first``, ``out_last`` and ``out_log2_size`` on every pair, and ``out_valid`` low in every other cycle and throughout reset

``in_log2_size`` and ``in_magnitude`` carry random values on pairs other than the first, and ``in_data`` is random while ``in_valid`` is low. The hint is either the exact OR of the magnitudes or a random value of the same or greater length.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``directed_n<N>``
     - zero (tight and loose hint), all minus one with H = 0, impulses of full scale and of the most negative value at several positions, DC, full-scale alternating patterns, tones on and off bin, real cosine, most negative values
   * - ``random_n<N>``
     - uniform (1 to 16 bits), Gaussian (sigma 0.7 to 12,000), random full-scale signs, noisy tones at 0 to -60 dBFS, back to back
   * - ``mixed_sizes``
     - random sizes from block to block, mostly back to back
   * - ``gaps``
     - random gaps of 1 cycle, a few cycles, LATENCY - 1, LATENCY, LATENCY + 1 and longer
   * - ``idle_noise``
     - as ``gaps``, with random ``in_first`` while ``in_valid`` is low
   * - ``reset``
     - reset while results leave and in the middle of an input block, then new blocks
   * - ``target3``
     - -6 dBFS tones at N = 1,024, see below
   * - ``reference_float``, ``model_agrees``
     - the reference alone, against float64 and bit for bit against the model's ``StreamingFft``
   * - ``size_check_min``, ``size_check_max``, ``size_check_order``
     - ``parameter_guard.sh`` elaborates the core with LOG2_MIN = 3, LOG2_MAX = 11 and LOG2_MIN above LOG2_MAX, and passes only when the core's size check refuses them

Random full-scale signs reach the butterfly and twiddle saturation of the one-bit stages, and the log counts how often the reference saturated in each step.

Running
-------

``make -C dv/unit/fft test`` builds into ``build/unit_fft`` and runs the CI set (every size in both builds, about 1,900 blocks, and the tone figure with 50 tones). It prints ``PASS`` or ``FAIL`` per case and a closing line of totals. ``make -C dv/unit/fft target3`` prints the tone table for 1,200 tones. Each case is deterministic for its seed, and the simulator runs with ``+verilator+rand+reset+2``.

Tone SQNR
---------

The figure is the SQNR of the design's output as the range datapath hands it to the cube conversion, X\ :sub:`k` 2\ :sup:`e_k` with each bin's own exponent, against a direct float64 DFT of the same 16-bit input, summed over all bins. Tones have amplitude 16422 (32767 at -6 dB, rounded half up) and a random phase, and one third each are bin-centred, within 0.05 bin and at a random frequency. The Hann rows apply the periodic Hann window by the window step of :doc:`fft` and use the unwindowed hint. The target is a minimum of 72 dB for every tone, and the case fails below it or when any block differs from the reference.

.. list-table:: ``make target3`` on commits 040747c, 8f6c0b4, 720f706, 04e819e and dea53a8, which gave the same figures, 1,200 tones per window, minimum / median in dB
   :header-rows: 1

   * - Window
     - Bin-centred
     - Within 0.05 bin
     - Random f
     - All
   * - unity
     - 82.54 / 87.29
     - 81.92 / 84.53
     - 82.48 / 84.73
     - 81.92 / 85.04
   * - Hann
     - 79.97 / 82.71
     - 80.12 / 81.05
     - 80.18 / 81.19
     - 79.97 / 81.30

All 2,400 blocks match the reference bit for bit. The worst unity tone is f = 679.0266 with bin exponents from -5 to 8, and the worst Hann tone is f = 2.0000. The 50 tones of the CI set (``fft10_target3``) give 82.62 dB at minimum with unity and 80.38 dB with Hann, with all 100 blocks bit-exact, on commit 1a17e40.
