ctg_rfft
========

ctg_rfft turns each chirp of 16 lanes into R range bins per lane on the cube scale and hands them to ctg_bfp one bin of all lanes at a time. The arithmetic is defined in :doc:`../fft`. This note covers the buffering, the flow of chirps and the ports.

A chirp is written into the free half of a ping-pong chirp buffer as its beats arrive. When the chirp's status has arrived too, the engine selects the chirp's configuration bank, claims a half of the transpose buffer and runs the 16 lanes through the FFT core one after another, N / 2 cycles per lane. Each lane's result goes through a bit-reverse buffer, where range selection and cube conversion read it in natural order, and is written into its lane bank of the transpose buffer. When the last lane is written, the chirp status goes to ctg_bfp, followed by the R bins.

Ports
-----

Every port is in the ``core_clk`` domain. Pulses last one cycle.

.. list-table:: Clock, reset and configuration
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``core_clk``, ``core_rst_n``
     - in
     - 1
     - core clock and reset, asynchronous assertion, synchronous release
   * - ``cfg_bank0``, ``cfg_bank1``
     - in
     - ``ctg_fe_cfg_t``
     - both configuration banks. A chirp uses the ``rfft`` part of bank ``desc.generation[0]``, taken when its transform is set up.
   * - ``seq_fe_flush``
     - in
     - 1
     - level, drops the chirp being received (see Flush)

.. list-table:: Chirp input from ctg_ifm
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``ifm_rfft_valid``, ``ifm_rfft_ready``
     - in, out
     - 1
     - beat handshake. Ready is high from the second cycle after reset and never falls.
   * - ``ifm_rfft_beat``
     - in
     - ``ctg_beat_t``
     - one sample of all 16 lanes, first and last flags per chirp
   * - ``ifm_rfft_chirp_valid``, ``ifm_rfft_chirp_ready``
     - in, out
     - 1
     - status handshake
   * - ``ifm_rfft_chirp``
     - in
     - ``ctg_chirp_t``
     - status of the oldest chirp whose last beat has arrived

.. list-table:: Bin output to ctg_bfp
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``rfft_bfp_chirp_valid``, ``rfft_bfp_chirp_ready``
     - out, in
     - 1
     - status handshake
   * - ``rfft_bfp_chirp``
     - out
     - ``ctg_chirp_t``
     - status of the next chirp, with ``chirp_overrun`` set as described below
   * - ``rfft_bfp_valid``, ``rfft_bfp_ready``
     - out, in
     - 1
     - bin handshake
   * - ``rfft_bfp_bin``
     - out
     - ``ctg_bin_t``
     - bin FIRST_BIN + i of all lanes, i = 0 to R - 1, first flag on i = 0 and last flag on i = R - 1

.. list-table:: Reports and window table
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``rfft_seq_overrun``
     - out
     - 1, pulse
     - CHIRP_OVERRUN event, once per chirp whose status leaves with ``chirp_overrun`` set by this unit
   * - ``rfft_seq_chirp_drop``, ``rfft_seq_chirp``
     - out
     - 1 pulse, ``ctg_chirp_t``
     - a chirp dropped on a flush, reported when its status arrives
   * - ``rfft_seq_idle``
     - out
     - 1
     - the unit holds no chirp, registered
   * - ``rfft_seq_busy``
     - out
     - 1
     - the window is in use by a transform
   * - ``seq_rfft_table_req``
     - in
     - 1, pulse
     - access to table 0
   * - ``seq_rfft_table_write``
     - in
     - 1
     - 1 for a write, valid with the request
   * - ``seq_rfft_table_index``, ``seq_rfft_table_wdata``
     - in
     - 10, 16
     - entry and write data
   * - ``rfft_seq_table_rvalid``, ``rfft_seq_table_rdata``
     - out
     - 1 pulse, 16
     - read data, exactly 3 cycles after a read request

Chirps in order
---------------

The unit pairs chirps with statuses strictly in order. Every chirp whose last beat arrives is given an entry, and the next status on ``ifm_rfft_chirp`` belongs to the oldest entry without one. A first beat starts a chirp and the beat with the last flag ends it. Beats outside a chirp are discarded. A first beat that arrives inside a chirp means the rest of that chirp was lost upstream, so the open chirp is discarded without a report and the new one starts.

The unit takes a status only when its chirp has ended, and holds at most eight ended chirps, which covers the four statuses that ctg_ifm can hold.

The chirp status leaves on ``rfft_bfp_chirp`` before the chirp's first bin, and only after the last bin of the chirp before it has been taken. A chirp of R bins takes R transfers. The output follows the order of the input.

Overrun
-------

A chirp is flagged with ``chirp_overrun`` and reported on ``rfft_seq_overrun`` when it found no free chirp buffer half at its first beat, or when its beat count C differs from the N of its bank. The status also says which: ``no_buffer`` for the missing half and ``samples_lost`` for the count, both of which can be set. The status's own ``chirp_overrun``, ``no_buffer`` and ``samples_lost`` bits are passed on as well. A closing chirp from ctg_ifm has one sample, so it is flagged ``samples_lost``. A chirp that found no free half keeps no sample and is delivered with every bin zero, without running the core. A short chirp is transformed with its missing samples as zero, and a long one with its first N samples (see :doc:`../fft`). A half is free again in the cycle in which the engine issues the last read of lane 15 from it, and a first beat in that same cycle is given the half. This is safe because the RAM latches that read at the end of the cycle, while the new chirp writes its sample 0 one cycle later and its later samples no faster than one per cycle. The cycle of the release is given under Timing.

Flush
-----

While ``seq_fe_flush`` is high, a chirp that has begun and not ended is dropped, its buffer half is freed, and the rest of its beats are discarded. If its last beat still arrives, the chirp's status will follow, and the unit reports the drop with ``rfft_seq_chirp_drop`` and that status when the status arrives. If a first beat arrives instead, the dropped chirp was ended upstream, which reports it. Chirps that have ended keep going and are delivered. There is no other reset of the unit's state by the flush, so the unit becomes idle once its ended chirps have left.

Window table
------------

Table 0 holds 1,024 unsigned 16-bit entries with 32768 for unity. The unit keeps two copies, so the transform reads entries n and n + N/2 in one cycle, and a write goes to both. Each copy registers the write request, its index and its data, so a write lands one cycle after it is requested. The index and data registers load in every cycle and only the enable register follows the request, so ``seq_rfft_table_req`` and ``seq_rfft_table_write`` reach the two enable registers and the read side of the low copy (12 flops and macro pins in ``make loads``, 38 before) and never the write masks. ``rfft_seq_busy`` rises in the cycle after a transform with WINDOW_EN set is set up and falls in the cycle after its last window read. Because ctg_seq registers busy before it decides, it can issue a request in the cycle after busy rose. The transform therefore reads the window only from the third cycle after busy rises, so such a request is served first and the transform sees its result. A read request is answered exactly three cycles later. A request issued later than one cycle after busy rose would meet the transform on the same RAM port, and the bound checker flags it.

Timing
------

Every beat, its valid and ``seq_fe_flush`` enter an input register together, and the register loads in every cycle, because the unit never holds a beat back. A status enters a one-entry slot, and ``ifm_rfft_chirp_ready`` is high while the slot is empty or the engine takes from it, so the port's valid and data load only the slot's flops. Both add one cycle, and the cycles below count from the beat and the status as the input register and the slot present them. The range settings of both banks are registered once as they enter. They follow the ports a cycle late, which is never seen, because ctg_seq writes a bank only while no chirp in the front end uses it. The bound checker asserts that the slot holds its status until the engine takes it, and that a status is never offered while a bin of the chirp before it waits.

The engine spends 8 N cycles on a chirp, plus 2 cycles to set it up, or 5 with the window. At N = 1,024 the chirp's status leaves about 8 N + 654 + R / 2 + 20 cycles after the chirp's last beat when the engine and the output are free. A chirp with a smaller N than the chirp before waits until the bit-reverse buffer has drained, because its shorter lanes would otherwise overwrite a lane before it is read.

The engine handles one chirp at a time, in these steps:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - take (entry and status)
     - the first cycle after the chirp's last beat in which the engine is idle and the status is presented
   * - set-up
     - the cycle after the take at the earliest, and later while the transpose half is busy, the job queue is full or the bit-reverse buffer must drain
   * - first read
     - 1 cycle after set-up, 4 with the window
   * - last read of lane 15, half released
     - 8 N cycles after set-up, 8 N + 3 with the window
   * - engine idle again
     - the cycle after the release

A chirp that has no half is taken and set up in the same way, reads nothing and leaves the engine idle in the cycle after its set-up. A dropped chirp leaves it idle in the cycle after its take.

With the engine idle and the transpose half free, a half is therefore released 8 N + 2 cycles after its chirp's last beat (8 N + 5 with the window). When the engine is still busy with the chirp before, the half is released 8 N + 2 cycles (8 N + 5 with the window) after that chirp's release instead. A first beat is given a half when one of the two halves is held by no earlier chirp, and a half released in the beat's own cycle counts as free.

Beats from ctg_ifm are not evenly spaced. After a chirp's last sample, ctg_ifm drains its delay line at one beat per cycle (see :doc:`ifm`), so the last 31 beats arrive in consecutive cycles after beat N - 32. The last beat therefore arrives N - 32 sample periods plus 31 cycles after the first. With N = 1,024 and D = 1 that is 992 ADC periods plus 31 cycles, which comes to 7,649 or 7,650 cycles.

As an example, take N = 1,024, D = 1, no window and a chirp every 1,040 ADC cycles (7,987 cycles), all times counted from chirp 0's first beat:

* chirp 0 ends at 7,649 and its half is released at 15,843, before chirp 2's first beat at 15,974, so chirp 2 is given that half;
* chirp 1 waits for the engine, and its half is released at 15,843 + 8,194 = 24,037, after chirp 3's first beat at 23,961, so chirp 3 overruns;
* chirp 4 is given chirp 1's half and, like chirp 0, finds the engine idle at its last beat, so the pattern repeats every four chirps with overruns at chirps 3, 7, 11 and so on.

The unit never holds back a beat. It holds back ``ifm_rfft_chirp`` while its slot holds a status that the engine, busy with an earlier chirp, has not taken, and it holds its own transform while the transpose half it needs is still being read by ctg_bfp.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Organization
     - Size
   * - chirp buffer
     - 8 lane pairs x 2 banks (parity of n), 1,024 x 64 bits each, both halves in one RAM
     - 1 Mbit
   * - transpose buffer
     - 16 lanes, 1,024 x 64 bits each (bins 2p and 2p + 1 in one word), both halves in one RAM
     - 1 Mbit
   * - bit-reverse buffer
     - 4 banks (half of N, parity of k), 512 x 42 bits each, two lanes
     - 84 kbit
   * - window
     - 2 copies, 1,024 x 16 bits
     - 32 kbit
   * - FFT core delay lines
     - see :doc:`../fft`
     - 56 kbit

Sample n of a lane sits in the chirp buffer bank parity(n) at row n / 2, and a word holds that sample of two neighbouring lanes, so a beat writes whole words. Samples n and n + N/2 differ in one bit of n, so they sit in different banks for every N and one cycle reads both. In the bit-reverse buffer, bin k sits in bank (k[L-1], k[0]) at row k[L-2:1] with the exponent of its pair. A core output pair (k, k + N/2) goes to two banks of the same parity, and two neighbouring bins k, k + 1 are read from banks of different parity. The cube conversion then writes bins 2p and 2p + 1 of a lane as one transpose word, and the output reads that word twice, once per bin.

No RAM takes a write mask. Each chirp buffer lane pair has its own registered copy of the write address and enable, of the read half and of the two bank read rows, which it loads from the indices the engine uses in the next cycle. Each group of four transpose lanes has its own copy of the write address, enable and word and of the read address, and each transpose lane has its own read enable. The four-bin output buffer of the transpose is read into a two-entry output stage (``ctg_skid_buffer``) that drives ``rfft_bfp_valid`` and ``rfft_bfp_bin``, so ``rfft_bfp_ready`` reaches the stage's state, kept once per 72 data bits (eight groups for a bin), instead of every lane's read slot. Bins still leave in consecutive cycles, one cycle later, and a status is offered only once the stage is empty too. Wide selects (lane, bank, output slot and queue slot) use one-hot picks with a copy per lane word or per 32 bits. Every copy is marked keep, because synthesis would otherwise merge equal flops back into one.

Input loads
-----------

The loads of every input come from ``make loads LOADS_UNIT=ctg_rfft``, the load counter of :doc:`../synthesis`, which gives the direct loads of the largest bit of each port and the flop and macro pins it reaches in the same cycle. On commit 04e819e no input reaches more than 24 pins. The next largest are ``rfft_bfp_chirp_ready`` (20) and the table request and write flags (12). One input changed with the output stage's wider groups (574d9cb), and the counts before are from its parent, commit 3bd1586:

.. list-table::
   :header-rows: 1

   * - Input
     - Before (direct, reach)
     - After (direct, reach)
     - Change
   * - ``rfft_bfp_ready``
     - 11, 33
     - 8, 24
     - the output stage keeps its state once per 72 data bits instead of 48 (574d9cb)

Reduced size
------------

Two parameters let a layout run shrink the unit. Both builds keep their defaults, and the port types stay those of ``ctg_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Sizes
   * - ``LANES``
     - 16
     - lanes transformed per chirp, a power of two from 2 to 16: the chirp buffer lane pairs, the lane maxima, the engine's lane count, the transpose lanes and its output buffer
   * - ``LOG2_N_MAX``
     - 10
     - log2 of the largest N, 4 to 10: the depth of the chirp buffer, the bit-reverse buffer, the transpose buffer and the window table, the segments of the lane maxima and the stages of the FFT core

Elaboration checks both ranges. A reduced unit transforms lanes 0 to LANES - 1 and delivers zero for the others, and it serves sizes up to 2^LOG2_N_MAX only. Below 7 it serves none of the run-time sizes, so such a unit is meant for layout only. No latency changes at the default sizes.

The smallest unit is still far above 40,000 cells. ``make synth-unit SYNTH_UNIT=ctg_rfft SYNTH_PARAMS="LANES 2 LOG2_N_MAX 4"`` on the RTL of e50b864 gave the figures below, with the FFT core alone at the same size for comparison (``SYNTH_UNIT=ctg_fft_core SYNTH_PARAMS="LOG2_MIN 4 LOG2_MAX 4"``).

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Setup at WC (ps)
     - Hold at BC (ps)
   * - ctg_rfft, LANES 2, LOG2_N_MAX 4
     - 90,526
     - 12,877
     - 0
     - +1,136
     - +30.8
   * - ctg_fft_core, 16 points
     - 36,450
     - 5,081
     - 0
     - +1,123
     - +30.8

The core keeps its rotator (eight 18 x 18 products) at every size, and at 16 points every RAM of the unit falls below the 4,096 bits at which ``ctg_ram_1r1w`` places a macro, so the buffers are built from flops. Timing is OpenSTA before placement with ideal clocks.

