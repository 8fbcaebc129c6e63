Back end
========

The back end of the full build turns one range cube in memory into a detection list. ctg_dfft fetches the cube segment by segment, transforms every channel over the loops, writes the Doppler cube back in place and sums the channel powers into the range-Doppler (RD) map. ctg_cfar tests every cell of the map as it arrives and keeps the detections in an M-deep list. ctg_aoa estimates the azimuth and elevation of every detection in the list, and ctg_out writes the list and its header to memory. What is seen at the ports and registers is in :doc:`interface`, and the FFT arithmetic in :doc:`fft`.

We use these names: S slots, Nc = 2\ :sup:`LOG2_CHIRPS` loops, R = BIN_COUNT range bins and bin pairs p = 0 to R/2 - 1. Map row i (0 to R - 1) is range bin FIRST_BIN + i. sat\ :sub:`w`, rnd and mag are those of :doc:`fft`.

Doppler transform
-----------------

Channel (b, r) of segment (p, t) is receiver r of range bin 2p + b in slot t. For loop k its input u[k] is the decoded record (p, t, k) (:doc:`datapath`, Block floating point): the mantissa of lane r, bin b, times 2 to the power of the record's exponent for that bin, an exponent above 8 taken as 8. The channel is then transformed as the range datapath does it:

#. The hint H is the OR of mag over I and Q of u[0..Nc-1].
#. Window. With WINDOW_EN clear x[k] = u[k]. With it set x[k] = rnd(u[k] w, 15) with w = min(DWIN[k], 32768), where DWIN is table 2. Entry k serves loop k at every Nc.
#. Transform of x[0..Nc-1] with the hint H by the core arithmetic of :doc:`fft` at L = LOG2_CHIRPS, giving X\ :sub:`d` and its exponent e\ :sub:`d` for Doppler bin d = 0 to Nc - 1.
#. Doppler scale, with D = DOPPLER_SHIFT and s = e\ :sub:`d` - D: z\ :sub:`d` = sat\ :sub:`16`\ (X\ :sub:`d` 2\ :sup:`s`) for s >= 0 and sat\ :sub:`16`\ (rnd(X\ :sub:`d`, -s)) for s < 0.

Bin d is Doppler frequency d / Nc cycles per loop, and bins Nc/2 to Nc - 1 are the negative frequencies.

Write-back
~~~~~~~~~~

Record (p, t, d) of the Doppler cube holds z\ :sub:`d` of the 32 channels of segment (p, t), encoded by the block-floating-point encoder of :doc:`datapath` into groups for bins 2p and 2p + 1 and their exponent byte. It replaces record (p, t, k = d) of the range cube at the same address.

Noncoherent integration and the map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For map row i = 2p + b and Doppler bin d

::

    A[i][d] = sum over t = 0..S-1 and r = 0..15 of (Re z^2 + Im z^2)   # exact, below 2^39
    P[i][d] = min(A[i][d] >> NCI_SHIFT, 2^24 - 1)

where z is z\ :sub:`d` of channel (b, r) of segment (p, t). P is the 24-bit RD word that CFAR tests and the list reports.

Order
~~~~~

Segments are transformed pair by pair from p = R/2 - 1 down to 0 and, within a pair, slot by slot from t = 0. Rows reach CFAR from the longest range inward, row 2p + 1 before row 2p, each row as bins d = 0 to Nc - 1. This is the scan order of the map.

CFAR
----

Every cell (i, d) of the map is tested with a cross window of two arms. Each arm is off or combines a leading and a lagging side.

Range arm
~~~~~~~~~

The leading side holds rows i + Gr + j and the lagging side rows i - Gr - j, j = 1 to Tr, all at bin d. With W the range weights of table 3 (lagging position j at entry j - 1, leading position j at entry 16 + j - 1):

::

    lead = (sum over j of W_lead[j] P[i + Gr + j][d]) >> 16
    lag  = (sum over j of W_lag[j]  P[i - Gr - j][d]) >> 16

A side that reaches past the map (i + Gr + Tr > R - 1 for the leading side, i - Gr - Tr < 0 for the lagging side) is dropped and takes the value of the other side, so the other side counts double. The settings rule BIN_COUNT >= 2 (Gr + Tr) + 1 keeps at least one side on the map. The estimate is lead + lag in CA mode, max(lead, lag) in GO mode and min(lead, lag) in SO mode. Weights carry the normalization, so for a mean over both sides of Tr cells each weight is 65536 / (2 Tr), rounded.

Doppler arm
~~~~~~~~~~~

The leading side holds bins (d + Gd + j) mod Nc and the lagging side bins (d - Gd - j) mod Nc, j = 1 to Td, all in row i, so the arm wraps around the Doppler axis. The settings rule 2 (Gd + Td) + 1 <= Nc keeps every cell of the arm distinct and apart from the cell under test. Each side is the plain sum of its Td cells. The estimate is lead + lag in CA mode, max(lead, lag) in GO mode and min(lead, lag) in SO mode. In OS mode it is the OS_RANK-th smallest of the 2 Td cells, counting from 1 and with equal values counted separately.

Test
~~~~

A cell passes when, for every arm that is on,

::

    P[i][d] * 256 > estimate * SCALE          # SCALE of that arm, 8 fraction bits

With both arms off every cell passes. The estimate reported with a detection is the Doppler arm's when it is on, else the range arm's, else 0.

Local maximum
~~~~~~~~~~~~~

A cell that passes is a detection only when it is a local maximum of its 3 x 3 neighbourhood, rows i - 1 to i + 1 and bins (d - 1) mod Nc to (d + 1) mod Nc, where rows outside 0 to R - 1 are left out. Equal values are broken by scan order, so two equal neighbours never both pass. The 3 x 3 rule alone defines the result, and a plateau wider than one neighbourhood can still yield more than one detection. A neighbour earlier in scan order (a larger row, or the same row and a smaller bin index) must be strictly smaller than the cell, and a later one smaller or equal. Across the Doppler wrap the order follows the bin indices, so bin Nc - 1 comes after bin 0 of the same row.

Example: two saturated cells at Doppler bins Nc - 1 and 0 of one row. Bin 0 is earlier, so bin 0 needs bin Nc - 1 to be smaller or equal, which holds, and bin Nc - 1 needs bin 0 to be strictly smaller, which fails. One detection is reported, at bin 0.

List
~~~~

Detections enter an M-deep list in scan order. While fewer than M are held each one is appended. Once M are held, each new one overwrites the oldest, which is the farthest, and the overwrite count rises by one. The list then holds the last min(n, M) detections of the n found, oldest first, and COUNT is min(n, M). LIST_OVERFLOW is raised once for a frame whose overwrite count is not zero, in the cycle DETECTIONS is raised. A frame whose back end is discarded raises neither.

Angle estimation
----------------

With AOA_CTRL.ENABLE set, ctg_aoa takes the detections in list order. A detection at map row i = 2p + b and Doppler bin d has one sample per virtual channel v = 16 t + r: receiver r of bin 2p + b in the Doppler record (p, t, d), decoded as in the Doppler transform (mantissa times 2 to the power of its exponent, an exponent above 8 taken as 8). For each channel, with C\ :sub:`v` from table 4 and STEP\ :sub:`t` from table 7:

::

    c_v = sat16(rnd(x_v * C_v, 14))                  # exact complex product, then rounding
    ds  = d            if d <  Nc / 2
          d - Nc       otherwise
    q_t = ((ds * STEP_t) mod 2^16) >> 6              # phase in 1/1,024 turns
    z_v = sat16(rnd(c_v * twiddle(q_t, 1024), 16))

where twiddle(q, 1024) is the factor exp(-2 pi j q / 1024) from the FFT's quarter-wave table T (:doc:`fft`, Twiddle table), by the same quadrant rule, with a fourth quadrant added: for q = 768 + r (r from 0 to 255), wr = T(256 - r) and wi = T(r). The phase step of slot t is the phase a target of Doppler bin 1 gains from slot 0 to slot t, so software programs STEP\ :sub:`t` = round(65536 t / (Nc S)) for evenly spaced slots.

For every steering vector a = 0 to AZ_COUNT x EL_COUNT - 1, with W\ :sub:`a,v` from tables 5 and 6:

::

    y_a = sum over v = 0 .. 16 S - 1 of W_a,v * z_v      # exact complex sum
    u_a = sat16(rnd(y_a, BEAM_SHIFT))                     # I and Q, BEAM_SHIFT 0 to 31
    B_a = Re u_a ^ 2 + Im u_a ^ 2                         # at most 2^31

The peak is the a with the largest B\ :sub:`a`, the smallest such a when several are equal. Its azimuth index is a mod AZ_COUNT and its elevation index a div AZ_COUNT, so vector a sits at azimuth az and elevation el with a = el AZ_COUNT + az. The record carries az, el, B of the peak, and the powers B >> 8 of the vectors at (az - 1, el), (az + 1, el), (az, el - 1) and (az, el + 1), a neighbour outside the grid giving 0.

The MACs take 32 channels a cycle, so each detection costs ceil(16 S / 32) cycles per steering vector. The fetch reads 2 S single beats per detection, or at Nc = 32 and Nc = 16 S single mantissa beats and one exponent request of S or ceil(S / 2) beats, and it runs ahead across detections. Two limits set its rate:

* ctg_cube keeps at most 16 reads outstanding. A read holds its place for T = L + 1 cycles, from its issue into the address register to the arrival of its beat, with L the memory latency in cycles from the address handshake to the data. The arriving beat hands the place to the next read in the same cycle. This limit gives 2 S T / 16 cycles per detection.
* The fetch holds a credit for each read from the request to the cycle after the correction takes the slot, about T + 9 cycles, and has D credits for a mantissa queue of D entries (BEAT_QUEUE_DEPTH, 16) and 32 for the exponent queue. This limit gives S (T + 9) / D cycles per detection.

The fetch of a detection takes the larger of the two. The memory's 8 GB/s would carry the 2 S beats in 3.1 S cycles, so latency, not bandwidth, sets both. With 150 ns (L = 59 and T = 60 in the testbench memory) and S = 12 the first limit is 90 cycles. The second is 51.8 cycles with D = 16 and would be 103.5 cycles with D = 8, so from D = 10 the 16 reads set the rate of single reads.

At Nc = 32 the exponent bytes of the S slots of a detection sit at one byte of S consecutive exponent-plane beats, so one request brings them all. ctg_cube cuts it into bursts of at most eight beats, one more where it crosses a 4 KB boundary, and a burst holds its place for about T + 1.5 (beats - 1) cycles at 8 GB/s. At S = 12 a detection then holds 14 places for 855 cycles in all, which gives 53.4 cycles per detection. The AR1 cases measure this rate (see :doc:`verification`, Latency). A detection therefore costs the larger of V ceil(16 S / 32) and its fetch time for V = AZ_COUNT x EL_COUNT vectors. Where the 16 reads set the fetch, it is hidden only where V ceil(16 S / 32) is at least 7.5 S (V of 8 or more at S = 1, 15 or more at S = 12), or about 4.5 S at Nc = 32. Smaller grids with many detections make the AOA phase longer than its MAC cycles.

At Nc = 16 the exponent byte of segment p S + t sits at EXP + (p S + t) 16 + d, so two consecutive segments share a beat, the even one in the lower 16 bytes and the odd one in the upper 16. The S bytes of a detection then fill ceil(S / 2) consecutive beats from the beat of slot 0, whatever the parity of p S, and the fetch asks for them as one request in the order of Nc = 32. A beat that starts with a slot in its lower half also carries the next slot. At S = 12 a detection takes 13 requests and 18 beats instead of 24 single beats. The 16 reads then allow about 49 cycles a detection, and the mantissa credits S (T + 10) / D of about 52 cycles set the rate.

A read beat returned with SLVERR or DECERR reaches the back end as all zero, so every mantissa it carries is 0 and every exponent byte it carries is 0, in the Doppler fetch and in the angle fetch alike. The frame is marked BAD.

The calibration and the phase correction saturate to 16 bits. A strong target whose Doppler sample is near full scale clips there differently in each slot, which moves its angle, so software chooses DOPPLER_SHIFT so that the largest component of a detected cell times the largest calibration gain stays below 23,170 (full scale over the square root of two).

Phases and memory ordering
--------------------------

A frame in the back end runs DOPPLER, AOA and LIST in turn. DOPPLER ends only when CFAR has tested the last cell and ctg_cube reports that every Doppler write-back response has returned, because AXI does not order a read after an earlier write to the same address. No angle fetch can then read a record before its Doppler value is in memory.

The list header is built and written only after ctg_cube reports that the detection-list client has no record write outstanding. A record write that ends in SLVERR or DECERR therefore marks the frame bad before the header leaves, and the header carries the bad flag. The detection interrupt is raised when the header's own write response returns.

Throughput
----------

The Doppler FFT runs two samples per cycle, so a segment of 32 channels takes 16 Nc cycles and the DOPPLER phase at least R S 16 Nc / 2 cycles (3,145,728 at the default sizes). The phase must take at most 1.05 R S 16 Nc / 2 + (Gr + Tr + 4) Nc + 4,096 cycles at every size of the run-time range, the middle term being the CFAR tail after the last row (Gr + Tr = 0 with the range arm off). The corner-turn ring holds 3,072 records, used whole as 3,072 / Nc segment slots, and the fetch runs ahead across bin-pair boundaries, so at least 11 segments of look-ahead hide the memory latency at every size, including S = 1 with Nc = 256. CFAR tests one cell per cycle and takes a finished row pair in at least 2 Nc cycles, against the 16 Nc S cycles that the next pair takes in the FFT, and the NCI rows are double-buffered so the next pair accumulates while CFAR drains the last.
