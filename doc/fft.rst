Streaming FFT and range transform
=================================

One streaming FFT core serves the range FFT (ctg_rfft, up to 1,024 points) and the Doppler FFT (ctg_dfft, up to 256 points). It is a radix-2\ :sup:`2` decimation-in-frequency pipeline that takes and gives two samples per ``core_clk`` cycle, so a block of N points passes in N / 2 cycles and blocks follow each other with no gap. The size can change from block to block, from 2\ :sup:`LOG2_MIN` to 2\ :sup:`LOG2_MAX` points.

Words between stages are 18-bit signed I and Q. The input block is normalized from its known maximum, the large early stages scale by one bit, and the stages whose sub-blocks hold 64 points or fewer normalize every sub-block on its own maximum (convergent block floating point). Each sub-block carries its own exponent, and the output keeps it. Every output pair leaves with the exponent of its last-stage sub-block, and the consumer rounds once to its own format.

Notation
--------

All values are integers and every intermediate sum and product is exact. Only the steps named below round or saturate.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - sat\ :sub:`w`\ (x)
     - x clamped to the range of a w-bit signed number
   * - rnd(x, k)
     - floor((x + 2\ :sup:`k-1`) / 2\ :sup:`k`) for k >= 1 (round half up), and x for k = 0
   * - mag(x)
     - x for x >= 0 and -x - 1 for x < 0 (the ones-complement magnitude)
   * - len(v)
     - the number of bits of the unsigned value v, with len(0) = 0
   * - rev\ :sub:`L`\ (r)
     - r with its L low bits in reverse order
   * - W
     - 18, the word width
   * - E\ :sub:`MIN`
     - -16, the lowest exponent

An operation on a complex value acts on I and Q separately. For a complex value z, mag(z) means mag(Re z) OR mag(Im z), and for a set of values it is the bitwise OR over the set.

Transform
---------

The input is a block x[0..N-1] of 16-bit signed complex samples, N = 2\ :sup:`L`, with a magnitude hint H. H must satisfy len(mag(x[n])) <= len(H) for every n. The range datapath gives the OR of the magnitudes of the unwindowed samples, which meets this because the window never increases a magnitude.

The transform runs L radix-2 stages s = 0 to L - 1. Stage s works on 2\ :sup:`s` sub-blocks of M = N / 2\ :sup:`s` points. Sub-block b holds c\ :sub:`b`\ [0..M-1] and its exponent e\ :sub:`b`, and stands for the values c\ :sub:`b`\ [k] 2\ :sup:`e_b`. Stage s turns sub-block b into sub-blocks 2b and 2b + 1 of stage s + 1.

Stage kinds:

* The lone stage is stage 0 when L is odd. It is a plain radix-2 stage followed by a twiddle multiplication.
* Otherwise stage s is the first stage of a pair (BF2I) when L - s is even, and the second (BF2II) when L - s is odd. A BF2II stage rotates by -j on odd sub-blocks and is followed by a twiddle multiplication, except the last stage (M = 2), where every twiddle is 1.
* Stage 0 is normalized by the input shift. A later stage is normalized when M <= 64, and it scales by one bit when M > 64.
* The guard g\ :sub:`s` is 2 when the stage is followed by a twiddle multiplication (the lone stage, or a BF2II stage with M > 2), and 1 otherwise.

Input
~~~~~

::

    t  = (W - 1 - g0) - len(H)          # 0 to 16
    c_0[n] = x[n] * 2^t                 # exact, fits 17 bits
    e_0    = -t

Stage s
~~~~~~~

For every sub-block b of the stage, in order:

::

    # normalize (only when s >= 1 and M <= 64)
    m = mag(c_b[0..M-1])
    t = min((W - 1 - g_s) - len(m), e_b - E_MIN)
    if t >= 0:  c_b[k] = c_b[k] * 2^t            # exact
    else:       c_b[k] = rnd(c_b[k], -t)         # t is -1 or -2
    e_b = e_b - t

    # butterfly, k = 0 to M/2 - 1
    p = c_b[k]
    q = c_b[k + M/2]
    if BF2II and b is odd:  q = -j q             # (Re, Im) becomes (Im q, -Re q), exact
    u = p + q
    v = p - q
    if the stage scales:  u = rnd(u, 1),  v = rnd(v, 1),  e = e_b + 1
    else:                 e = e_b
    c_2b[k]   = sat18(u),  e_2b   = e
    c_2b+1[k] = sat18(v),  e_2b+1 = e

    # twiddle, after the lone stage and after a BF2II stage with M > 2
    for each new sub-block d in (2b, 2b + 1), k = 0 to M/2 - 1:
        (wr, wi) = twiddle(f_d k, F)
        y = c_d[k] * (wr + j wi)                 # exact complex product
        c_d[k] = sat18(rnd(y, 16))

The twiddle exponent f\ :sub:`d` and period F are:

* after the lone stage, F = N, f\ :sub:`d` = d mod 2;
* after a BF2II stage, F = 2 M (the size at the BF2I stage before it), and with k1 = b mod 2 (the parity of the stage's input sub-block) and k2 = d mod 2, f\ :sub:`d` = k1 + 2 k2.

Saturation is rare. It needs a normalization that rounds up to the top of the range, or a one-bit stage (M > 64) whose twiddle product grows by up to the square root of two, and sat\ :sub:`18` then defines the result. The twiddle after a normalized stage never saturates because of its second guard bit.

Twiddle table
~~~~~~~~~~~~~

The table holds the quarter wave at the largest size, 1,024 points, whatever LOG2_MAX the core is built for:

  T(i) = floor(65536 cos(2 pi i / 1024) + 1/2),   i = 0 to 256.

T(0) = 65536, so the twiddle factors are 18-bit signed numbers with 16 fraction bits and unity is exact. No value of 65536 cos(2 pi i / 1024) lies within 10\ :sup:`-6` of a rounding tie, so a float64 evaluation gives the same table. The table is generated by ``rtl/fft/gen_twiddle.py`` into ``rtl/fft/ctg_fft_twiddle_pkg.sv``.

twiddle(e, F) gives the factor for W\ :sub:`F`\ :sup:`e` = exp(-2 pi j e / F). With a = e 1024 / F (always below 768), quadrant q = a div 256 and r = a mod 256:

.. list-table::
   :header-rows: 1

   * - q
     - wr
     - wi
   * - 0
     - T(r)
     - -T(256 - r)
   * - 1
     - -T(256 - r)
     - -T(r)
   * - 2
     - -T(r)
     - T(256 - r)

Output
~~~~~~

After stage L - 1 every sub-block holds one value. Sub-block r holds bin X\ :sub:`k` of the transform, k = rev\ :sub:`L`\ (r), with exponent e\ :sub:`r`, so X\ :sub:`k` 2\ :sup:`e_r` approximates sum over n of x[n] exp(-2 pi j n k / N), the unscaled DFT of the 16-bit input. The two sub-blocks of one last-stage butterfly (r = 2i and 2i + 1, bins k and k + N/2) have the same exponent, and e\ :sub:`r` fits the 6-bit signed ``out_exponent``.

The core also gives the block exponent

::

    E = max(E_MIN, max over all bins of (e_r + len(mag(X_k)) - (W - 1)))

with the last pair of each block. The range datapath does not use it. It is kept for the Doppler FFT and for the checkers.

Design figures
~~~~~~~~~~~~~~

``make target3`` runs the RTL core at N = 1,024 on -6 dBFS tones and compares X\ :sub:`k` 2\ :sup:`e_k` of every bin with a float64 DFT of the same 16-bit input. SQNR is the signal energy over the error energy summed over all N bins. Tones are e\ :sup:`j(2 pi f n / N + phi)` with amplitude 16422 (32767 at -6 dB, rounded half up) and a random phase phi. One third are bin-centred, one third lie within 0.05 bin of a bin centre and one third are at a random frequency. The Hann rows apply a periodic Hann window (entries floor(32768 (1/2 - cos(2 pi n / N) / 2) + 1/2)) by the window step of the range datapath and compare with float64 of the windowed input.

.. list-table:: ``make target3``, N = 1,024, -6 dBFS, 1,200 tones per window, minimum / median in dB (commits 040747c, 720f706 and 8f6c0b4)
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

Every one of the 2,400 blocks matched the reference of this note bit for bit, so the figures are those of the specified arithmetic. The worst unity tone (f = 679.03 bins) keeps bin exponents from -5 to 8.

The earlier output format aligned every bin to E with a second rounding to 18 bits. For tones within 0.05 bin of a bin centre whose peak lies just above a power of two, that rounding left the peak with 17 bits of magnitude and the leakage bins with nearly equal rounding errors, which gave 71.2 dB at minimum on the same 1,200 unity tones. Keeping e\ :sub:`k` removes that floor, and the core's own error remains.

Core ports and timing
---------------------

``ctg_fft_core`` has parameters LOG2_MIN (at least 4) and LOG2_MAX (at most 10). The range FFT builds it with 7 and 10, and the Doppler FFT with 4 and 8. Types come from ``ctg_fft_pkg``: ``ctg_fft_sample_t`` is a 16-bit signed re and im, ``ctg_fft_word_t`` an 18-bit signed re and im.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and active-low asynchronous reset
   * - ``in_valid``
     - in
     - 1
     - a pair is presented this cycle
   * - ``in_first``
     - in
     - 1
     - first pair of a block
   * - ``in_log2_size``
     - in
     - 4
     - L of the block, LOG2_MIN to LOG2_MAX, read with ``in_first``
   * - ``in_magnitude``
     - in
     - 15
     - the hint H, read with ``in_first``
   * - ``in_data``
     - in
     - 2 x ``ctg_fft_sample_t``
     - element 0 is x[n], element 1 is x[n + N/2], for the n-th pair of the block
   * - ``out_valid``
     - out
     - 1
     - a result pair is presented this cycle
   * - ``out_first``, ``out_last``
     - out
     - 1
     - first and last pair of a block
   * - ``out_log2_size``
     - out
     - 4
     - L of the block
   * - ``out_data``
     - out
     - 2 x ``ctg_fft_word_t``
     - pair i of the block: element 0 is X at bin rev\ :sub:`L`\ (2i), element 1 is X at bin rev\ :sub:`L`\ (2i + 1) = rev\ :sub:`L`\ (2i) + N/2, both unaligned
   * - ``out_exponent``
     - out
     - 6, signed
     - e\ :sub:`r` of both bins of the pair
   * - ``out_block_exponent``
     - out
     - 5, signed
     - E of the block, valid with ``out_last``

The core has no back-pressure. A block is presented as N / 2 pairs in consecutive cycles, n = 0 to N/2 - 1, and the next block may follow in the next cycle or after any gap. ``in_valid`` must not fall inside a block, and ``in_first`` must not rise before the previous block's last pair. The result of every block appears as N / 2 pairs in consecutive cycles, starting exactly LATENCY cycles after its first input pair. LATENCY is the same for every size, so results leave in input order and never overlap. The consumer must take a pair in every cycle where ``out_valid`` is high. Blocks already accepted always complete, and there is no flush.

.. list-table:: Latency
   :header-rows: 1

   * - LOG2_MAX
     - LATENCY (cycles)
   * - 10
     - 654
   * - 8
     - 255

Smaller blocks pass the unused leading stages straight through those stages' delay lines, which is why LATENCY does not depend on N. The value is the localparam LATENCY of ``ctg_fft_core``: 5 cycles of input and output stages, and for each stage s of the built size (span h = 2\ :sup:`LOG2_MAX - 1 - s`) 4 cycles of normalization and butterfly, h + 1 cycles of commutator when s > 0, h + 1 cycles of shift lookahead when s > 0 and h <= 32, and 5 cycles of twiddle multiplication after a stage that can be a BF2II or lone stage with h > 1.

The pipeline holds at most one multiplier or one wide adder per register stage. Wide register groups load on kept copies of their valid bit, one copy per element or product, so that no valid flop drives the enables of a whole stage. The twiddle multiplication takes the 18 x 18 products, the 37-bit sums and the rounding in separate cycles, and every RAM output is registered before use. The delay lines hold 1,160 words of 48 bits (36 data bits and a 12-bit tag) at LOG2_MAX = 10. Those longer than 8 cycles are RAMs (``ctg_ram_1r1w``), and the shorter ones are flops.

Range datapath
--------------

ctg_rfft runs the core for each lane of a chirp in turn, lane 0 first, with N = 2\ :sup:`LOG2_FFT` of the chirp's bank. The samples a[n] of a lane are the chirp's beats in order, n = 0 to C - 1 for a chirp of C beats. A chirp that found no free buffer half at its first beat keeps no sample. For lane r the steps are the following.

#. Input. u[n] = a[n] for n < min(C, N), and u[n] = 0 for the other n below N. A chirp with no stored sample is all zero.
#. The hint H is the OR of mag over I and Q of u[0..N-1], before the window. Samples past the N-th of a chirp longer than N do not count.
#. Window. With WINDOW_EN clear, x[n] = u[n]. With it set, x[n] = rnd(u[n] w, 15) with w = min(WINDOW[n], 32768), where WINDOW is table 0 (unsigned 16-bit, 32768 for unity). Entries above 32768 act as 32768, so the result always fits 16 bits. Entry n serves sample n at every N.
#. Transform of x[0..N-1] with the hint H as above, giving X\ :sub:`k` and its exponent e\ :sub:`k` (the e\ :sub:`r` of the sub-block that holds bin k).
#. Range selection keeps bins k = FIRST_BIN + i for i = 0 to BIN_COUNT - 1, in natural order (bit reversal undone).
#. Cube conversion, with S = RANGE_SHIFT (0 to 15) and d = e\ :sub:`k` - S:

   ::

       cube_k = sat16(X_k * 2^d)        if d >= 0
       cube_k = sat16(rnd(X_k, -d))     if d <  0

   so cube\ :sub:`k` is the unscaled DFT divided by 2\ :sup:`RANGE_SHIFT`, rounded half up once and saturated to 16 bits. Any -d of 18 or more gives 0, and any non-zero X\ :sub:`k` with d of 16 or more saturates, so a converter can clamp the shift to those ranges.

The range datapath hands X\ :sub:`k` and e\ :sub:`k` to the cube conversion unchanged, so the accuracy target is measured on X\ :sub:`k` 2\ :sup:`e_k` against float64. An earlier revision aligned every bin to the block exponent E before the conversion, and that second rounding set a floor below the 72 dB target (see Design figures).

Bin i of lane r is I and Q of lane r in the i-th ``ctg_bin_t`` of the chirp sent to ctg_bfp. Unit behaviour (buffering, overrun, flush, ports) is in :doc:`units/rfft`.
