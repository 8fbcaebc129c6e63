Verification
============

We check the block against one bit-true C++ transaction model written from :doc:`interface`, :doc:`datapath` and :doc:`fft`, never from the RTL. The model predicts the MMIC event schedule to the ADC cycle, every decimated and blanked sample, the range FFT output, every record and exponent byte, every stream packet of the head build and every cube write of the full build. For the back end of the full build it predicts the Doppler cube, the RD map, the CFAR facts of every cell, the detection list with its angle fields and the list header, from :doc:`backend`. A scene generator builds the ADC input from point targets, noise and interfering chirps. NumPy checks the model's exports against float64 spectra and against the scene's physics, so the model itself is checked by an independent implementation.

Everything here lives under ``dv/``:

.. list-table::
   :header-rows: 1

   * - Folder
     - Contents
   * - ``dv/scene``
     - scene generator library (``scene.h``) and the ``ctg_scene`` tool
   * - ``dv/model``
     - transaction model library, one class per unit, and the ``ctg_model`` tool
   * - ``dv/py``
     - NumPy checks and ``run_checks.py``, which drives them
   * - ``dv/unit/model``
     - tests of the model and the scene generator, and the SQNR sweep

``make -C dv/unit/model test`` builds into ``build/model``, runs the C++ tests and the NumPy checks, and closes with one line of totals. ``make -C dv/unit/model sweep`` prints the SQNR table. The library ``libctg_model.a`` holds both libraries, and the top-level harness builds its own copy in its build folder (``build/harness/model``) and links it.

Scene generator
---------------

The generator makes the 14-bit I and Q of all 16 lanes, one sample per ``adc_clk`` cycle, for every chirp of a run. It takes the chirps as the model's event schedule places them, so each chirp carries its actual ramp start cycle, window, transmitter enables and phase codes. Cycles count from the start of the run, the same origin as the schedule.

Signal model
~~~~~~~~~~~~

We model a complex IF whose phase grows with the round-trip delay, so a target at range R appears at the positive beat frequency 2 S R / c. For a target, transmitter *m* enabled in the chirp and receiver lane *l*, the sample in ADC cycle *n* is

A exp(j 2 pi (f\ :sub:`0` tau + S t tau - S tau\ :sup:`2` / 2 + f\ :sub:`d` n / f\ :sub:`s` + phi + q\ :sub:`m` / 64))

with these terms:

* t = (n - R\ :sub:`c`) / f\ :sub:`s` is the time since the chirp's ramp start R\ :sub:`c`.
* tau = 2 R / c - p . u / f\ :sub:`0` is the delay, where p is the virtual position in wavelengths and u the target direction.
* f\ :sub:`d` = 2 f\ :sub:`0` v / c is the Doppler frequency. It runs on the absolute cycle *n*, so the phase of a moving target follows the real ramp times whatever the dither.
* phi is the target's phase, drawn from the seed unless the scene gives it.
* q\ :sub:`m` is the transmitter's 6-bit phase code.

Positive velocity means a growing range. By default the delay keeps its start range, so only the carrier phase follows the motion and targets do not migrate across range bins. The scene keyword ``migration on`` lets the delay follow the range as well. Several enabled transmitters add their contributions. The carrier is 77 GHz. The slope and the ADC rate (50 MHz by default) come from the scene file or the command line.

Array
~~~~~

The array lies in the x-z plane and looks along +y. Positions are in wavelengths at the carrier.

.. list-table::
   :header-rows: 1

   * - Element
     - x
     - z
   * - receiver lane *l* (0 to 15)
     - 0.5 (*l* mod 4)
     - 0.5 floor(*l* / 4)
   * - transmitter *m* (0 to 11)
     - 2 (*m* mod 6)
     - 2 floor(*m* / 6)

Each transmitter shifts the 4 x 4 receive block by its own width, so the 192 virtual positions fill a 24 x 8 grid at half-wavelength pitch without overlap. Virtual channel v = 16 *m* + *l* when transmitter *m* is alone in its slot. A target at azimuth az and elevation el has u = (cos el sin az, sin el), and the IF phase of the element at p is lower by 2 pi p . u than at the origin.

Levels, noise and quantization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

0 dBFS is a complex tone of magnitude 8192, the full scale of a 14-bit pin. Target amplitudes are given in dBFS on that scale. Noise is complex white Gaussian, and its level in dBFS is its total power against a 0 dBFS tone, split equally between I and Q. Every sample is rounded half up and clamped to -8192 to 8191.

Interfering chirps
~~~~~~~~~~~~~~~~~~

Another radar's sweep is described by its slope relative to ours, the cycle after our ramp start at which it crosses 0 Hz, its level, and the chirps and lanes it reaches. Its IF frequency is the relative slope times the time from the crossing, and its phase is the integral of that. It passes the IF filter at full level up to the cutoff minus the transition width and falls to zero at the cutoff along a raised cosine (20 MHz and 2 MHz by default). Its starting phase is drawn per chirp and lane.

Direct mode
~~~~~~~~~~~

A ``tone`` line replaces the targets by one complex tone per lane at a given frequency and level, with a per-lane phase from the seed (or zero). Its phase runs on the absolute cycle. The SQNR tests use it.

Determinism
~~~~~~~~~~~

All random values come from SplitMix64, so a scene does not depend on the C++ library's generators. Each chirp and lane has its own stream, keyed from the seed and the chirp number, so a chirp made alone equals the same chirp made within a run. Gaussian values use the Box-Muller transform.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Form
   * - scene
     - text, one keyword per line: ``seed``, ``slope_hz_per_s``, ``adc_rate_hz``, ``carrier_hz``, ``noise_dbfs``, ``migration on|off``, and ``target``, ``interferer`` and ``tone`` lines of key=value fields. ``#`` starts a comment
   * - schedule
     - text written by ``ctg_model``, a ``frame`` line per frame followed by one ``chirp`` line per chirp, each a list of key and value pairs
   * - ADC samples
     - binary, little endian: ``CTGADC01``, u32 lanes (16), u32 segment count, then per segment i64 start cycle, u32 length, u32 zero and int16 [cycle][lane][I, Q]

A segment runs from a chirp's ramp start to the later of its ramp end and window end, cut at the next chirp's ramp start. The harness drives zero on the lanes outside the segments. The model does the same, so the two see the same pins.

Transaction model
-----------------

The model is a C++17 library with one class per unit and a frame model on top. It runs chirp by chirp in issue order. State that outlives a chirp follows the reset of its own domain. The DC estimate clears on ``adc_reset()`` and the interference averages on ``core_reset()``.

.. list-table::
   :header-rows: 1

   * - Class
     - File
     - Predicts
   * - ``Config``
     - ``config.h``
     - the shadow set by register address, reset values, the APPLY validity rules, and the text form of a configuration
   * - ``TimingEngine``, ``MmicTimeline``
     - ``timing.h``
     - per-frame dither, chirp start, ramp start, TX enable window, ADC window, timestamps, frame overrun and the next frame start, and the MMIC outputs of any ADC cycle
   * - ``AdcFrontEnd``
     - ``adc_front.h``
     - DC removal (off, programmed, estimate) and halfband decimation by 1, 2 or 4
   * - ``InterferenceMitigator``
     - ``interference.h``
     - envelope, running threshold, hits, tapered blanking, per-frame hit counts and the chirp's ifm_hit flag
   * - ``StreamingFft``
     - ``fft.h``
     - the FFT core's arithmetic stage by stage, every bin X\ :sub:`k` with its exponent e\ :sub:`k`, and the block exponent E
   * - ``RangeFft``
     - ``range_fft.h``
     - magnitude hint, window, transform, range selection and the cube conversion from each bin's own exponent
   * - ``BfpCodec``
     - ``bfp.h``
     - group exponents, mantissas, records and decoding
   * - ``Packetizer``, ``CubeWriter``, ``CubeImage``
     - ``output.h``
     - stream packets byte for byte, cube writes (address and bytes) and the expected memory image with a write count per byte
   * - ``FrameModel``
     - ``frame_model.h``
     - every product above for each chirp of a frame, plus the frame's status and hit counts
   * - ``BackendConfig``, ``Cube``, ``Backend``
     - ``backend.h``
     - the back-end settings as latched with a cube buffer, the range cube read from memory or from the front end's records, and of one frame the Doppler transform of every channel, the write-back records and exponent bytes, the exact sums A and the RD words P, per-cell CFAR facts (arm sides, estimates, pass, local maximum), the detections in scan order, the kept list and overwrite count, the detection records and list header as bytes, and the write-back and list writes as memory traffic

A chirp marked as overrun is carried with all samples zero, and its records, packets and writes follow from that.

A chirp that crossed short is made from its whole result, because the harness learns only from the device how it crossed. ``cut_chirp`` gives the chirp that kept K beats. Its first K decimated samples and the closing zero pass interference mitigation from the running state the whole chirp started from, and the range input is those samples followed by zeros. A marker (K = 0) passes nothing and leaves the averages alone. ``without_buffer`` gives a chirp that found no free buffer half, whose range input is zero while the averages still take every sample, and both can apply to one chirp. ``closing_chirp`` gives the one-sample chirp that closes a frame whose descriptor was refused, delivered under the refused chirp's loop and slot as the last of its frame with every bin zero, and ``skip`` moves only the DC estimate for a chirp skipped at the descriptor crossing. ``take`` then sets the running state to the one the chosen chirp leaves. The status carries SAMPLES_LOST and NO_BUFFER, which the packets show in flag bit 7 and byte 40, and ``end_frame`` counts them as FRAME_CHIRPS does. The single-lane steps of the mitigator (``envelope``, ``step`` and ``blank``) are public, so a harness can follow the lanes apart where the ports do not show K.

``Backend::frame`` takes a ``BackendConfig`` and the range cube. Its steps (``doppler``, ``cfar``, ``local_max``, ``detect``) can also be called alone, so a unit testbench can feed one channel or one map. ``apply_write_back`` applies the Doppler records to a ``CubeImage``, after which every cube byte has a write count of two. The back-end registers are kept out of ``Config::register_writes`` because only the full build has them, and ``backend_register_writes`` lists them.

The harness passes the first frame start cycle and the frame number to ``TimingEngine``, because the engine starts within four ADC cycles of RUN and the exact cycle is not fixed by the specification. ``linear_time_bus`` models a ``time_ns`` that steps by 20 ns per cycle. A harness that drives another time bus passes its own function.

Tool and exports
~~~~~~~~~~~~~~~~

``ctg_model`` reads a configuration (``reg ADDRESS VALUE`` and ``table TABLE INDEX VALUE`` lines), schedules a master run, builds the ADC input from a scene (or reads an ADC sample file), and writes the files below. ``ctg_model`` with no options runs one default frame of the head build on zero input.

.. list-table::
   :header-rows: 1

   * - Option
     - File
   * - ``--schedule``
     - event schedule as text
   * - ``--adc-out``
     - the ADC samples the scene produced, for the harness
   * - ``--decimated``
     - ``CTGDEC01``, the 16-bit samples after DC removal and decimation
   * - ``--blanked``
     - ``CTGFIN01``, the range FFT input after interference mitigation
   * - ``--fft``
     - ``CTGFFT02``, the range FFT output X\ :sub:`k` and e\ :sub:`k` of every lane and bin
   * - ``--packets``
     - ``CTGPKT01``, every stream packet in order
   * - ``--cube``
     - ``CTGCUB01``, every cube write with its address
   * - ``--summary``
     - per frame: generation, buffer, timestamp, flags and the 16 hit counts
   * - ``--backend``
     - ``CTGBEF01``, the back end of every frame whose generation sets BACKEND.ENABLE (full build only)

Every binary export is little endian and starts with its 8-byte magic. The per-chirp files then hold u32 lanes, u32 chirps and u32 N, and each chirp starts with u32 frame, chirp, loop and slot and the i64 ramp cycle. ``CTGDEC01`` and ``CTGFIN01`` continue with int16 [N][lane][I, Q]. ``CTGFFT02`` continues with int32 [lane][bin][I, Q, exponent] in natural bin order. ``CTGPKT01`` holds a u32 count, then a u32 length and the bytes of each packet. ``CTGCUB01`` holds a u32 count, then a u64 address, a u32 length and the bytes of each write. ``CTGBEF01`` holds a u32 frame count, then per frame u32 frame, buffer, R, S, Nc, detections found, detections kept and overwrite count, the 32-byte list header, int16 z [p][t][d][b][r][I, Q], the Doppler records [p][t][d] and their exponent bytes, u64 A [i][d], u32 P [i][d] and the kept detection records.

Float checks
------------

The scripts in ``dv/py`` reimplement what they check in NumPy and never call the model. Each prints its own count of passed and failed checks and exits non-zero on a failure.

.. list-table::
   :header-rows: 1

   * - Script
     - Checks
   * - ``check_scene.py``
     - ADC samples against the scene: each target's beat frequency, level, and one common phase over all channels and chirps after the Doppler phase of the ramp start, the phase code and the array phase are taken out, interferer bursts on the chosen lanes only, noise power, and tone level and purity
   * - ``check_targets.py``
     - the model's decimated samples against the scene: peak position against 2 S R / c, level after the front end, and the Doppler and array phase as above
   * - ``check_ifm.py``
     - the model's blanked samples, hit counts and ifm_hit flags against a NumPy implementation of the mitigation rule
   * - ``check_range_fft.py``
     - SQNR of the model's X\ :sub:`k` 2\ :sup:`e_k` against ``numpy.fft`` of the same input, the 18-bit fit, the exponent range and the shared exponent of bins k and k + N/2
   * - ``check_stream.py``
     - every packet header field, size and padding, or every cube write address (each written once), and every decoded record against the float64 DFT within the BFP rounding
   * - ``check_backend.py``
     - from the model's cube writes, float64 Doppler spectra of the decoded channels and the float RD map against the model within an error budget, the write-back records against its own BFP encoder, A and P exactly from the model's z, and its own integer CFAR, local maximum and list on the model's map against the model's list, records and header byte for byte
   * - ``check_angle.py``
     - from the model's Doppler records, its own integer calibration, TDM correction, beams, peak and neighbours against bytes 12 to 31 of every kept record, the float64 beamformer of the same decoded channels within an error bound for every beam, the float peak, and the nearest steering vector of each scene target

``run_checks.py`` drives these on fixed scenes and seeds: the scene alone, a reduced frame with decimation by 2 and dither, two default frames with different dither, head build packets with a Hann window and range selection, full build cube writes with saturation, interference mitigation, the range FFT at 1,024 points, and the back end on three settings (CA arms with Hann windows, OS and GO arms with a list of three that overflows, and the chapter example below). Two cases damage one bit of a packet file and pass only when ``check_stream.py`` fails, one passes a wrong slope to ``check_scene.py`` and one a wrong Doppler scale to ``check_backend.py``, so the checks are shown to catch errors.

The error budget of ``check_backend.py`` covers, per channel of Nc bins, the rounding of z to integers (1/6 per complex value), the rounding of the windowed input (Nc / 6 after the transform, times 4\ :sup:`-D`) and the core's own error at 70 dB below the channel's energy, the least the model's FFT tests allow at any size. The measured error energy of the Doppler spectra must stay within twice that budget. Saturated Doppler values fail the check, so its scenes avoid them.

For the map, a channel with float Doppler value Z and error e of variance s adds 2 Re(Z\* e) + \|e\|\ :sup:`2` to A - A\ :sub:`f`. The first term has a standard deviation of \|Z\| (2 s)\ :sup:`1/2`. The roundings of the window, the transform and the Doppler scale are the same function of every channel's input, so channels whose inputs are nearly equal carry nearly equal errors, and the arithmetic gives no bound on that correlation. We therefore add the standard deviations of a cell's channels in full, which bounds the deviation of their sum for any correlation and is reached when every channel carries the same error. The mean of the \|e\|\ :sup:`2` terms adds the square of the summed s. The measured map error must stay within four times the sum of both over the cells:

::

    A - A_f  = sum over channels of (2 Re(Z* e) + |e|^2)
    bound    = 4 x sum over cells of ((sum of |Z| (2 s)^1/2)^2 + (sum of s)^2)

Where the channels of a cell are in fact independent, this bound lies up to 10 log10(16 S) dB below the one for independent errors (12 dB at S = 1, 23 dB at S = 12), so the map comparison is a coarse check. The Doppler spectra keep the tight budget, because their error energy does not depend on the correlation, and A and P are compared exactly with z. The check prints both bounds. On the three back-end scenes of ``run_checks.py`` the maps gave 85.484, 104.053 and 80.145 dB against bounds of 60.468, 71.951 and 60.171 dB (77.277, 88.763 and 72.208 dB for independent errors), and the check still fails in ``model_backend_wrong_scale_is_caught``.

Float CFAR check
~~~~~~~~~~~~~~~~

``check_cfar_float.py`` computes the RD map and the CFAR thresholds in float64 from the scene's ADC samples and compares the result with the model's map and list. It reads the configuration, the schedule, the ``CTGADC01`` samples and the ``CTGBEF01`` export, and it never calls the model.

The map follows the scale conventions of :doc:`datapath`, :doc:`fft` and :doc:`backend` without any rounding. Each chirp window becomes x = 4 a, less the programmed DC offset, and passes the halfband taps of :doc:`datapath` (``scipy.signal.lfilter``, odd outputs kept) once or twice. It is then multiplied by the range window, transformed by ``numpy.fft``, divided by 2\ :sup:`RANGE_SHIFT` and cut to the selected bins. Each channel is multiplied by the Doppler window over the loops, transformed and divided by 2\ :sup:`DOPPLER_SHIFT`. The map is the sum of \|z\|\ :sup:`2` over all slots and receivers divided by 2\ :sup:`NCI_SHIFT` and clamped at 2\ :sup:`24` - 1, so float and model cells compare one to one. The float values saturate where those notes saturate, with I and Q clipped separately: after the DC offset, after each halfband stage, at the cube conversion, in the BFP encoder (at exponent 8 a decoded component lies between -32,768 and 32,512) and at the Doppler scale.

The thresholds use ``scipy.ndimage`` in float arithmetic, without the floors of the hardware sums:

* range arm: ``correlate1d`` along the rows with the table 3 weights over 65,536, constant mode, and a side that reaches past the map replaced by the other side
* Doppler arm: ``correlate1d`` with unit weights in wrap mode for CA, GO and SO, and ``rank_filter`` over a footprint of the 2 Td training cells in wrap mode for OS
* local maximum: ``maximum_filter`` over the earlier and the later neighbours of the 3 x 3 window, with rows outside the map padded low, so that an earlier neighbour must be strictly smaller and a later one smaller or equal

With ``--self-test`` the script compares these filters with a cell-by-cell loop over the rules of :doc:`backend` on 40 random maps and settings, half of the maps with only four levels so that ties are common. It also tests the saturation. I and Q must clip apart, and the classes below are checked on 20,000 values near both limits against the same values with a Gaussian error, rounded and saturated as the hardware does. The BFP rounding of 64 groups with components beyond 16 bits must equal the encoder of :doc:`datapath`, and a three-row map must give a Doppler value clipped in I and kept in Q, a cell at 2\ :sup:`24` that is left out and a cell clamped for certain with zero tolerance. ``run_checks.py`` runs it as ``model_cfar_float_filters_against_loops``.

Quantization band
^^^^^^^^^^^^^^^^^

The band is worked out for every cell and every test from the integer formats. The coarsest format on the path is the 8-bit BFP mantissa. A strong target's mantissa error follows its phase from loop to loop, so it lands on harmonics of the target's Doppler frequency instead of spreading evenly over the bins. We therefore pass the float cube through the two roundings of the cube, the conversion to 16-bit integers and the BFP encoding with the exponent rule of :doc:`datapath`, and transform it again. The band of a test is the change that these roundings make to the test's difference (256 P - SCALE x estimate, or P less its largest neighbour), plus a tolerance for the rest of the error:

* 6 standard deviations of the random error, which comes from the halfband and window roundings, the FFT cores at 70 dB below the channel energy, the rounding of z (1/6 plus the square of its largest mean, 1/8) and values that these errors move across a rounding step. A front-end error of deviation s per component moves a value across a step q with a probability of about s (2 / pi)\ :sup:`1/2` / q.
* the expected power that these errors add, and a bound on the mean error of the round-half-up conversion (2\ :sup:`-(k+1)` when k bits are dropped). That mean is the same in every chirp, so it adds up over the loops and only reaches the Doppler bins of the window's own spectrum around zero.
* one LSB for the floor of A >> NCI_SHIFT and one for the floor of each weighted range side.

A BFP group whose exponent could differ from the model's takes the white error of the larger step instead. In dB, the band of an arm test is 10 log10(1 + band / (SCALE x estimate)). It is narrow on a map well above its LSB (0.25 dB median at the threshold in the fine-level case below) and wide on a map of a few LSBs, where the roundings themselves move cells by several dB.

A cell detected by only one of the two is a difference. It is inside the band when every test whose outcome differs between the float map and the model's own map has its float margin within the band. When no test differs, the floors of the hardware sums decided it, and it is inside when an arm's difference on the model's map is within two LSBs of the estimate. When the list overflowed, only the cells from the first kept record on in scan order are compared.

The check also requires every cell of the model's map to lie within the same tolerance of the rounded float map. It fails on a difference outside the band, on such a map cell, on more than 1 % of a frame's decisions left out near a saturation limit (below), on a missing or unreadable input file, on a configuration or schedule line it cannot parse, on a chirp overrun, and on DC estimation or interference mitigation being on, because the float chain has neither.

Saturation
^^^^^^^^^^

A clipped component is classed against the error that the band already allows for it, which is 6 standard deviations plus its mean bound and half an LSB of rounding. The band changes only for components that the arithmetic makes exact.

* A component beyond the limit by more than that error is exact. The hardware gives exactly the limit, so its variance and mean bound are set to zero. A map cell whose rounded float value less its tolerance is 2\ :sup:`24` or more is exactly 2\ :sup:`24` - 1 in the model, and its tolerance is zero.
* A component within that error of the limit is near. The hardware may or may not clip it, and clipping then biases the error in a way that the band does not model. Such a Doppler value or map cell is left out of the map comparison, and every decision that reads it (the cell itself, the training cells of both arms and its 3 x 3 window) is left out of the list comparison. A halfband output near a limit reaches every cell of its chirp, so it leaves out the whole frame.
* A component inside the range by more than that error does not clip in the hardware either, and the band holds as it is.

The range cube has no near class. Every component from 32,384 to 32,767 decodes to 32,512 at exponent 8 (and every one from -32,768 to -32,641 to -32,768), so the clip at the cube conversion and in the encoder lies inside a rounding step that the band already covers. Components beyond 32,640 or -32,641 by more than their error are exact, and a group holding a component beyond the range at exponent 8 keeps that exponent whatever its error, so it does not take the white error of a larger step. The check prints the clipped components of every step, the exact and near counts and the decisions left out.

Cases and results
^^^^^^^^^^^^^^^^^

``run_checks.py`` runs the check on the three back-end scenes above and in eight cases of its own, with one scene per CFAR setting. Six use the sizes and CFAR settings of the random top-level cases of the CI set (``backend_size_*`` and ``backend_cfar_*``): one profile in every slot, D = 1, RANGE_SHIFT = LOG2_FFT, random transmitters, noise at -60 dBFS with two weak targets and scales near each arm's mean. These scenes are drawn by ``run_checks.py`` with the same recipe, so they are of the same kind as the harness's but not its samples. The top-level cases check their own samples as described below. One case has the settings of the top-level ``backend_chapter_example`` (N = 1,024 at 25 Msps, 51.2 us of sampling and 5 us between chirps, Hann windows, reset CFAR settings) and requires exactly three model detections at the cells (8, 216), (9, 10) and (9, 164), each also detected in float. It runs in ``make test`` with the model suite, not in ``make long``. The fine-level case keeps the map well above its LSB (noise at -40 dBFS, S = 4, Nc = 32, N = 256, CA in range and GO in Doppler). Three further cases must fail and do: a wrong Doppler guard given to the check on the fine-level scene (8 differences outside the band), a missing sample file and an unparsed configuration line.

The table is from ``make -C dv/unit/model test``, and its cells, detections and differences were the same on commit fe09549. The relation is the mean and standard deviation of 10 log10(P model / P float) over the cells above 16 LSBs. The band is the median band of an arm test over the cells within 3 dB of its threshold, given from the lowest to the highest over the arms and frames of a case.

.. list-table::
   :header-rows: 1

   * - Case
     - Frames
     - Cells compared
     - Float / model detections
     - Differences inside / outside
     - Band (dB)
     - Relation (dB)
   * - ``model_backend_ca``
     - 1
     - 2,560
     - 3 / 8
     - 5 / 0
     - 5.0 to 7.8
     - +0.01, 0.14
   * - ``model_backend_os_list_overflow``
     - 1
     - 827
     - 3 / 3
     - 0 / 0
     - 0.5 to 1.8
     - +0.00, 0.04
   * - ``model_backend_chapter_example``
     - 1
     - 8,192
     - 3 / 3
     - 0 / 0
     - 2.8 to 3.9
     - +0.08, 0.30
   * - ``model_cfar_float_backend_size_s1_nc256``
     - 1
     - 14,470
     - 1,003 / 1,024
     - 1,119 / 0
     - 7.0 to 7.2
     - +0.02, 0.20
   * - ``model_cfar_float_backend_size_s12_nc16``
     - 1
     - 2,048
     - 2 / 2
     - 0 / 0
     - 2.0 to 2.1
     - +0.65, 0.31
   * - ``model_cfar_float_backend_size_n1024``
     - 1
     - 10,556
     - 886 / 1,024
     - 1,296 / 0
     - 9.0 to 9.1
     - +1.11, 2.47
   * - ``model_cfar_float_backend_cfar_arm_modes``
     - 8
     - 8,192
     - 551 / 567
     - 416 / 0
     - 2.5 to 4.5
     - +0.50 to +0.66, 0.36 to 1.06
   * - ``model_cfar_float_backend_cfar_os_ranks``
     - 4
     - 8,192
     - 225 / 246
     - 211 / 0
     - 2.7 to 5.8
     - +0.57 to +0.84, 0.48 to 0.67
   * - ``model_cfar_float_backend_cfar_limits``
     - 5
     - 6,566
     - 9 / 13
     - 6 / 0
     - 3.4 to 8.5
     - +0.36 to +0.97, 0.83 to 0.99
   * - ``model_cfar_float_backend_chapter_example``
     - 1
     - 16,384
     - 3 / 3
     - 0 / 0
     - 44.7 to 50.3
     - 0.00, 0.18
   * - ``model_cfar_float_fine_levels``
     - 1
     - 3,072
     - 26 / 26
     - 8 / 0
     - 0.24 to 0.25
     - +0.03, 0.10

Over all frames the model's map stayed within the tolerance of the rounded float map in every cell. Its deviation from the rounded float map, less the expected offset and over the predicted standard deviation, had an rms of 0.69 to 1.70 per frame and never exceeded 4.1. The low-level cases show why the band is needed. Their cube samples are a few LSBs, so the roundings add power (the model's map is up to 1.1 dB above float on average), and in the top-level chapter settings most of the map lies below one LSB. There the tests near a threshold are decided by the integer formats, so these cases check the list only where the margin exceeds several dB. The fine-level case and ``model_backend_os_list_overflow`` check it at a fraction of a dB.

With the float check the Python cases of ``make -C dv/unit/model test`` took about 2.5 min instead of about 80 s at commit b884560. On commit fe09549 the suite passed 41 Python cases and 120 C++ tests.

Top-level back-end cases
^^^^^^^^^^^^^^^^^^^^^^^^

The top-level back-end cases with random scenes and the chapter example check their own frames in float. These are ``backend_size_s1_nc256``, ``backend_size_s12_nc16``, ``backend_size_n1024``, ``backend_cfar_arm_modes``, ``backend_cfar_os_ranks``, ``backend_cfar_limits``, ``backend_dr7_back_to_back_pairs`` and ``backend_read_decerr`` in the CI set, and ``backend_chapter_example`` in ``make long``. After the device's write-back, map and list have been compared with the model, a case writes the files below for every APPLY into the folder ``CASE/frameF`` under the harness's output folder (``--out``, which is ``logs/test`` of the harness's build folder in ``make test``).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``config.txt``
     - front-end and back-end registers and tables 0 to 7 as programmed, in the model's text form
   * - ``schedule.txt``
     - the model's schedule of the frames, in the form ``ctg_model --schedule`` writes
   * - ``samples.adc``
     - ``CTGADC01``, the pins that the harness drove over every chirp window, read back from its ADC source
   * - ``backend.bef``
     - ``CTGBEF01``, the model's back end of the frames with its kept list
   * - ``cube.cub``
     - ``CTGCUB01``, the model's cube writes, for ``check_backend.py`` in ``backend_chapter_example`` only

The case reads the configuration back and fails when it does not give the back end that was programmed. It then runs ``check_cfar_float_sets.py``, which calls ``check_cfar_float.py`` on every folder of the case in one Python process, because loading SciPy takes longer than checking a small frame. The scripts are found through ``CTG_PY_DIR``, which the test makefile exports, and run with the ``python3`` on the path. A failed check, a missing file, a script that cannot start or a missing SciPy fails the case. The samples are the bulk of the files, so they are deleted once the check passes, and the case makes them again from its seed. After a failure every file is kept. In ``backend_read_decerr`` the device's list is not compared with the model because of the DECERR beat, so there the check covers the model alone.

We ran these cases on the RTL of commit b884560 with seed 1. The columns are those of the table above, summed over the frames of a case. At seed 1 on commit dea53a8 every case passed again with the same cells compared, detections and differences, and we did not compare its bands and relations.

.. list-table::
   :header-rows: 1

   * - Case
     - Frames
     - Cells compared
     - Float / model detections
     - Differences inside / outside
     - Band (dB)
     - Relation (dB)
     - Result
   * - ``backend_size_s1_nc256``
     - 1
     - 16,384
     - 724 / 806
     - 612 / 0
     - 4.5 to 5.0
     - +0.06, 0.32
     - pass
   * - ``backend_size_s12_nc16``
     - 1
     - 2,048
     - 2 / 2
     - 0 / 0
     - 0.51 to 0.54
     - +0.11, 0.07
     - pass
   * - ``backend_size_n1024``
     - 1
     - 13,683
     - 855 / 1,024
     - 871 / 0
     - 3.9 to 4.1
     - +0.05, 0.36
     - pass
   * - ``backend_cfar_arm_modes``
     - 8
     - 8,192
     - 440 / 448
     - 346 / 0
     - 2.4 to 3.7
     - +0.48 to +0.65, 0.42 to 0.86
     - pass
   * - ``backend_cfar_os_ranks``
     - 4
     - 8,192
     - 238 / 223
     - 229 / 0
     - 2.8 to 4.9
     - +0.60 to +0.94, 0.86 to 1.03
     - pass
   * - ``backend_cfar_limits``
     - 5
     - 5,140
     - 10 / 18
     - 12 / 0
     - 3.8 to 7.9
     - +0.65 to +1.55, 1.53 to 2.59
     - pass
   * - ``backend_dr7_back_to_back_pairs``
     - 1
     - 10,240
     - 2 / 2
     - 0 / 0
     - 0.03 to 8.0
     - -0.03, 0.12
     - pass
   * - ``backend_read_decerr``
     - 1
     - 1,024
     - 3 / 3
     - 0 / 0
     - 1.9 to 4.8
     - -0.04, 0.06
     - pass
   * - ``backend_chapter_example``
     - 1
     - 16,384
     - 3 / 3
     - 0 / 0
     - 44.7 to 50.3
     - -0.05, 0.21
     - pass

Every map cell of every frame lay within the tolerance of the rounded float map, with an rms deviation of 0.77 to 1.70 per frame and no cell above 3.95 predicted deviations.

At other seeds on commit 04e819e two cases fail in the float check alone, while the device's write-back, RD map and list equal the model in every frame. In ``backend_cfar_limits`` at seed 8 (seeds 1 to 7 and 9 to 20 pass) one map cell near 2\ :sup:`24` - 1 leaves 48 decisions (2.21 %) of frame 3 out of the comparison, and in ``backend_size_s12_nc16`` at seed 4 (seeds 1 to 3 pass) 16 cells at or near that limit leave 33 decisions (1.61 %) out. Both are above the check's limit of 1 %, so the check cannot decide those frames. CI runs seed 1, where both cases pass, so neither is on the known-issue list, and a run of either case at its failing seed fails.

The random scene of ``backend_dr7_back_to_back_pairs`` has targets up to -12 dBFS, and with Nc = 256, the reset DOPPLER_SHIFT of 5 and no Doppler window, 16 float Doppler components exceed 16 bits (the largest is 37,558). All 16 are exact, and so is the one map cell at 2\ :sup:`24` - 1. No value was near a limit, so no cell or decision was left out, and the case passes. Before the float chain saturated, the check refused this frame, with the same counts and figures. This case, ``backend_size_s1_nc256`` and ``backend_cfar_arm_modes`` were run again for the saturation on the working tree at commit ab8b153 with seed 1, each with the check before and after the change. The other two have no clipped component, but 5 map cells of ``backend_size_s1_nc256`` and 3 to 6 in every frame of ``backend_cfar_arm_modes`` are clamped for certain. Their cells compared, detections, differences and relations did not change. The band narrowed only at tests that read a clamped cell, most in frame 2 of ``backend_cfar_arm_modes``, where the largest range-arm band went from 35.9 to 23.3 dB, its median from 3.098 to 3.079 dB, and one decision fewer lay within the band.

In ``backend_chapter_example`` the float check finds the three cells (8, 216), (9, 10) and (9, 164) in float and in the model's list, and nothing else. The bands are wide because most of that map lies below one LSB. The same frame failed ``check_backend.py`` on its map, at 82.586 dB against 82.589 dB, while the map bound assumed errors independent across channels. The error is not a gain. All 16 receivers see the three targets at the same phase with noise 50 dB below them, so their decoded Doppler inputs differ in only 4 to 7 of the 256 loops, and the roundings give them nearly the same error. At the five cells with the largest map error the mean over the channels holds 26 to 89 % of the error energy, a common error of 0.2 to 0.5 LSB on values of 2,700 to 6,200, which moves A from A\ :sub:`f` by 6 x 10\ :sup:`-5` to 2.6 x 10\ :sup:`-4`. We found no departure of the model from :doc:`backend`. The device's write-back and map equal the model's, and the check takes the decoded range cube, the window and the scale from that note. With the map bound above, the frame gives 82.586 dB against 70.548 dB (82.589 dB for independent errors), the Doppler spectra 59.25 dB against 46.23 dB, and the case passes. We ran it alone with seed 1 on the tree at commit 7a97e51, where it took 879 s on a machine with a load of about 35 on 8 cores. It gave the same figures again with seed 1 on commit 8f6c0b4, in 363 s with a load of about 24 on 8 cores, on commit 04e819e, in 784 s with a load of 24 to 30, and on commit dea53a8, in 516 s with a load of about 15.

At commit ab8b153 writing the files took 0.1 s or less per case. The Python checks took 2.1 to 4.6 s of wall time per CI case, 26 s over the eight cases, on a machine with a load of about 20 on 8 cores. A CI case writes 0.5 to 4.1 MB and keeps 0.3 to 2.4 MB after a pass. ``backend_chapter_example`` writes 36 MB, of which 34 MB are samples, and took 6 to 9 min on the same machine, 7 s of it in the two scripts.

Model tests and SQNR
--------------------

``dv/unit/model`` tests the model against figures worked out by hand or by separate code: the LFSR dither (values from a separate Python implementation), schedule arithmetic at default sizes, with switching profiles and with overrun, the MMIC outputs cycle by cycle, register round trips and validity rules, the halfband impulse response and band edges, the DC estimate recurrence, the interference rules, the BFP exponent rules and round trip, packet and cube layouts, the FFT against a float64 FFT at every size, and scene determinism. The back-end tests (``test_backend.cpp``) use hand-made maps for every CFAR mode, the range edge doubling, the Doppler wrap, the OS rank, the tie rule example of :doc:`backend` with bins Nc - 1 and 0, a plateau, and the list at M and M + 1, and they check the Doppler transform of single tones, the decoding of exponents above 8, the window and scale rounding, the saturation of the Doppler scale and of the RD word, the write-back into a memory image and the record and header bytes. ``test_frame.cpp`` checks the chirps that crossed short against a separate walk of the detection rule: the averages and hit counts after K = 1, 37, 90 and 127 kept samples and the closing zero, the next chirp starting from them, the marker and the closing chirp leaving them alone, a chirp without a buffer half keeping the whole chirp's update, the packet flags and byte 40, and a skipped chirp moving only the DC estimate. ``make -C dv/unit/model test`` ran 120 C++ tests and 41 NumPy cases, all passing, on commit fb86a64 and again on commit fe09549.

The chapter example
~~~~~~~~~~~~~~~~~~~

``test_backend_chapter.cpp`` runs the 77 GHz example of the chapter "Automotive Radar", sections 20.3 and 20.9, through the scene generator, the front-end model and the back-end model. The chapter gives the carrier, the ramp rate of 1,000 GHz/s, three targets at 30 m closing at 36.1 and 22.2 m/s and opening at 5.56 m/s (Doppler shifts of 18.5, 11.4 and -2.8 kHz), and 256 chirps per frame. We chose the rest: one slot with one transmitter (S = 1, Nc = 256), decimation by 2 to 25 Msps, N = 512, a ramp of 1,100 and an idle time of 150 ADC cycles (a 25 us chirp period, so the Doppler axis spans +-20 kHz), targets at -20 dBFS, noise at -30 dBFS, Hann windows in range and Doppler, and CA arms in both directions. The expected cells come from the physics: range bin round(2 S R / c / (f\ :sub:`s` / N)) = 4, and Doppler bins round(f\ :sub:`d` T\ :sub:`c` Nc) mod Nc = 137, 183 and 18, where the scene's IF turns at f\ :sub:`d` = 2 f\ :sub:`0` v / c with v negative for a closing target. The test requires exactly these three detections and no other. ``run_checks.py`` runs the same scene through ``check_backend.py`` with the cells computed in Python.

``make -C dv/unit/model sweep`` runs the FFT arithmetic against float64 at 1,024 points. Tones have amplitude 32767 times the level and a random phase. SQNR is taken on X\ :sub:`k` 2\ :sup:`e_k`, each bin at its own exponent as the range datapath hands it to the cube conversion, with the energy summed over all bins. Each cell below holds 400 tones at its fixed seed, bin-centred, within 0.05 bin of a centre, or at a random frequency. The last column gives, for comparison, the worst tone of the row after alignment to one block exponent E, the output of the earlier revision. All figures are minimum / median in dB, from the rectangular window, as measured by ``make sweep`` on commit 040747c and again, with the same figures, on commits 720f706, 04e819e and dea53a8.

.. list-table::
   :header-rows: 1

   * - Level
     - Bin-centred
     - Within 0.05 bin
     - Random f
     - Aligned to E (minimum)
   * - 0 dBFS
     - 87.8 / 90.9
     - 86.8 / 88.7
     - 85.1 / 88.0
     - 78.2
   * - -6 dBFS
     - 82.9 / 87.0
     - 82.1 / 84.4
     - 81.8 / 84.8
     - 71.8
   * - -10 dBFS
     - 84.9 / 87.5
     - 83.2 / 85.1
     - 83.4 / 85.2
     - 74.0
   * - -20 dBFS
     - 85.8 / 89.0
     - 85.5 / 87.3
     - 84.6 / 86.8
     - 77.0
   * - -30 dBFS
     - 82.5 / 86.3
     - 81.7 / 84.1
     - 82.5 / 85.4
     - 73.3
   * - -40 dBFS
     - 84.4 / 87.3
     - 83.7 / 85.6
     - 83.9 / 85.6
     - 75.3

With the Hann window every -6 dBFS cell has a minimum of 80.1 dB or more. A further 3,000 tones at -6 dBFS, a third of each placement, gave a minimum of 81.31 dB, a 1st percentile of 82.56 dB and a median of 85.04 dB. Over all 4,200 tones at -6 dBFS, table cells included, the minimum is 81.31 dB and the median 85.03 dB, so every tone meets the 72 dB target and the sweep exits with status 0. It exits non-zero if any of the 4,200 tones falls below 72 dB.

Aligned to one E, the same 3,000 tones gave 71.29 dB at minimum with 3 below 72 dB. The second rounding to 18 bits at E caused that loss, and the single rounding of the cube conversion removes it. The unit test ``fft_tone_sqnr_with_per_bin_exponents`` keeps 300 tones at -6 dBFS at 80 dB or more.

Angle estimation
----------------

The model's angle path (``dv/model/angle.h``) follows the angle estimation rules of :doc:`backend` step for step: the decoded sample of each virtual channel, the calibration product, the TDM phase correction with the four-quadrant twiddle, the exact beam sums, the beam rounding, the powers, the peak and its four neighbours. ``Backend::frame`` fills bytes 12 to 31 of every kept record when AOA_CTRL.ENABLE is set, so every list that the harness compares carries the angle fields. ``Angle::estimate`` returns every intermediate value of one detection (x, c, z, y, u and B), which is what a unit bench needs for debugging. AOA_CTRL, AOA_GRID and tables 4 to 7 are part of the model's configuration and of its text form. Zero words of tables 5 and 6 are left out of a written file, because reading starts from zero.

Array and grid
~~~~~~~~~~~~~~

The angle tests use the array of the scene generator (see Array above) with transmitter t alone in slot t and phase code 0, so channel v = 16 t + r sits at the sum of the two positions, and with S = 12 the 192 channels fill a 24 x 8 grid at half-wavelength pitch. The steering grid and the table contents are our own choices, not requirements:

* AZ_COUNT directions evenly over u\ :sub:`x` = cos(el) sin(az) from -0.75 to 0.75, and EL_COUNT over u\ :sub:`z` = sin(el) from -0.5 to 0.5, each at the centre of its cell, vector a = el AZ_COUNT + az;
* W\ :sub:`a,v` = round(32767 exp(+2 pi j p\ :sub:`v` . u\ :sub:`a`)), the conjugate of the phase the scene gives the element at p\ :sub:`v`;
* unity calibration (16384) unless a case says otherwise, and STEP\ :sub:`t` = round(65536 t / (Nc S)) with one profile in every slot and dither off, so the slots are evenly spaced.

Every u-space grid step is at most half the null-to-null beam width of the array, and the array is a full rectangle for S = 1 to 6 and 12, so the peak of a target off the grid lands on the nearest vector in each axis. The cases place targets within 0.3 of a grid step of a vector.

Model and NumPy checks
~~~~~~~~~~~~~~~~~~~~~~

``test_angle.cpp`` in ``dv/unit/model`` checks the register fields and the grid rule, the twiddle of all four quadrants against the FFT's table and against float64 (within 0.5 LSB), ds and q\ :sub:`t` with wrap-around and truncation, the rounding (half up) and saturation of the calibration and correction products, the decoding of exponents above 8, a beam worked out by hand with its rounding and power, a beam at full scale (B = 2\ :sup:`31`), the tie rule for the peak, the neighbours in the middle, at the corners and on a grid of one row, the TDM correction of a tone at positive and negative Doppler bins, the record bytes, zero fields with ENABLE clear, the text form round trip and the cycle figures.

``check_angle.py`` decodes the detection's channels from the model's Doppler records in the ``CTGBEF01`` export and computes the angle fields again with its own integer arithmetic, written from the specification, against bytes 12 to 31 of every kept record. It then runs the float64 beamformer of the same channels, with the exact phase ds STEP\ :sub:`t` / 65536 turns, and requires every unsaturated beam u\ :sub:`a` to lie within

  sum over v of \|W\ :sub:`a,v`\| (sqrt 2 + \|c\ :sub:`v`\| (2 pi / 1,024 + 2\ :sup:`-16`)) / 2\ :sup:`BEAM_SHIFT` + sqrt(1/2)

of the float beam. The terms are the two roundings per channel, the phase truncated to 1/1,024 turn, the twiddle table and the beam rounding. The peak's float power must be within the two beams' tolerances of the float maximum. With ``--expect`` it also requires the given detections to peak at the nearest vector of the scene target, computed in Python from the same grid.

``run_checks.py`` runs ten angle cases through ``ctg_model`` and ``check_angle.py``: three moving targets with S = 12 and 32 x 8 vectors, the TDM correction with six slots at Doppler bins 7 and -6 of 16 (each target sits on a grid direction, and the slot phase without the steps would move it by 0.78 and 0.67 of a grid step), peaks in the corners of a 16 x 4 grid, and random scenes at five sizes from S = 1 with 16 x 1 vectors to S = 12 with 32 x 16 vectors (tables 5 and 6 both in use) and S = 12 with Nc = 256, each with calibration and steps drawn at random. Two cases must fail and do: a wrong BEAM_SHIFT given to the check, and the six-slot scene with every STEP\ :sub:`t` at zero, whose targets then peak one vector off. ``make -C dv/unit/model test`` ran 120 C++ tests and 41 NumPy cases with these, all passing, on commit fe09549.

Top-level cases
~~~~~~~~~~~~~~~

``dv/tests/test_angle.cpp`` runs the full build with ctg_aoa. Every case compares the list in memory with the model byte for byte, angle fields included, and the point-target cases also require the nearest vector of each target. The first sixteen run in the CI set and the rest with ``make long``. The times are those of a sequential run at seed 1 when each case was written (commits e8bfe04 to 212fc9f), and the two AR1 cases give their job time in the instrumented CI run of commit 5e6e701 on eight shared cores. At commit 978cce5 every case but ``angle_target4_default`` also passed at seeds 2 to 5. These commits predate the current angle fetch and cube port, and the CI cases last passed together at seed 1 in the ``.ci/run`` of commit 89d9caa.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Time (s)
   * - ``angle_registers_and_tables``
     - reset values of AOA_CTRL and AOA_GRID, grids of 0 x 4, 4 x 0, 513 x 1 and 32 x 17 refused at APPLY, the last entry of tables 4 to 7 written and read back (table 7 keeps 16 bits), one past it refused, and a write to each of tables 4 to 7 during AOA refused with INDEX unmoved and CONFIG_REFUSED raised, the list still equal to the model (512 vectors, 40 detections)
     - 2.7
   * - ``angle_disabled_fields_zero``
     - tables loaded and AOA_CTRL.ENABLE clear: bytes 12 to 31 zero and AOA_CYCLES below 64 (4 seen)
     - 2
   * - ``angle_tables_written_during_doppler``
     - tables 4 and 7 rewritten during DOPPLER are taken, and the same frame's angles use the new values (our reading, see below), the list matching the model with the new tables and not with the old
     - 3
   * - ``angle_point_targets_s12``
     - S = 12, Nc = 16, R = 32, 32 x 8 vectors, three moving targets off the grid directions
     - 15.0
   * - ``angle_tdm_moving_targets_s6``
     - S = 6, targets on grid directions at Doppler bins 7 and -6
     - 5.6
   * - ``angle_grid_edges_s4``
     - peaks in the corners of a 16 x 4 grid
     - 4.9
   * - ``angle_calibration_phase_codes``
     - random transmitter phase codes taken out by table 4 with a random common gain, peaks at the nearest vector
     - 2.7
   * - ``angle_dr1_fetch_after_write_back``
     - S = 4, M = 1, one target in bin pair 0 with the write-back responses of that pair held for twice the phase: every read of the detection's bytes after their write-back is issued after its response (12 such reads, none early)
     - 6.6
   * - ``angle_random_s1_nc16_16x1``, ``angle_random_s3_nc64_5x3``
     - random targets, calibration, steps, BEAM_SHIFT and M, two frames in the first
     - 1.8, 6.2
   * - ``angle_target4_reduced``, ``angle_dr5_fetch_queue``
     - latency (below)
     - 4.4, 6.0
   * - ``angle_ar1_fetch_s12_one_vector``, ``angle_ar1_fetch_s12_nc16_one_vector``
     - latency on a small steering grid (design review AR1): a lattice of peaks over noise that gives 1,024 detections, one steering vector and S = 12, at R = 128 with Nc = 32 and at R = N = 256 with Nc = 16
     - 115, 109
   * - ``angle_ar1_fetch_s12_nc64_one_vector``, ``angle_ar1_fetch_s12_nc64_r64_one_vector``
     - the same lattice at Nc = 64, with R = 128 and with R = 64 (N = 128), the second a known issue
     - 234, 59 (commit 04e819e)
   * - ``angle_random_s12_nc16_32x16``, ``angle_random_s2_nc256_1x1``
     - random scenes as above, the first with 512 vectors (tables 5 and 6)
     - 21.8, 18.1
   * - ``angle_latency_s12_nc64``, ``angle_target4_default``
     - latency (below), the second also run by ``make target4``
     - 48, 231
   * - ``angle_ar1_fetch_s12_vector_sweep``
     - one vector at the default R, S and Nc on noise alone, then the Nc = 32 AR1 lattice with 2, 4, 8, 16 and 32 vectors
     - 1,090 (commit dea53a8, with a load of about 15 on eight cores)

Where :doc:`backend` and :doc:`interface` leave a point open we chose a reading and noted the question for review: AOA_CTRL and AOA_GRID are taken with the frame's generation like the other back-end registers (the cases keep them constant, so either reading passes), B may reach 2\ :sup:`31`, and tables 4 to 7 written during DOPPLER reach the same frame's angles, which the RTL also does.

Latency
~~~~~~~

Target 4 allows 1.1 (R S 16 Nc / 2 + detections x vectors x ceil(16 S / 32)) + 20,000 core cycles from the last ADC sample of a frame to its detection interrupt. The latency cases enable only the DETECTIONS interrupt and count from the core cycle of the ADC edge that samples the last window sample of the frame to the first core cycle with ``irq`` high. LATENCY_CYCLES, read afterwards, must not exceed that figure. Both CFAR arms are off and the scene is noise alone at -35 dBFS, so nearly every ninth cell is a local maximum and the list fills. The AR1 cases use a lattice of peaks over noise instead, which gives 1,024 detections in a map of 4,096 cells. The memory model runs at 8 GB/s with 150 ns read latency. These cases also compare the Doppler cube and the RD map with the model before the list, and on a differing list they print the cells that the RTL listed and the model did not find, and the reverse.

.. list-table::
   :header-rows: 1

   * - Case
     - Sizes
     - Detections
     - Bound
     - Measured
     - LATENCY_CYCLES
     - DOPPLER / AOA / LIST cycles
   * - ``angle_target4_reduced``
     - R = 128, S = 4, Nc = 16, 16 x 4 vectors
     - 222
     - 123,347
     - 100,319 (81.3 %)
     - 100,280
     - 69,162 / 28,533 / 428
   * - ``angle_dr5_fetch_queue``
     - N = R = 1,024, S = 1, Nc = 16, 16 vectors
     - 1,024
     - 182,202
     - 165,011 (90.6 %)
     - 164,972
     - 134,698 / 16,496 / 1,765
   * - ``angle_latency_s12_nc64``
     - R = 64, S = 12, Nc = 64, 32 x 8 vectors
     - 472
     - 1,250,029
     - 1,125,174 (90.0 %)
     - 1,125,134
     - 397,150 / 725,174 / 845
   * - ``angle_target4_default``
     - default frame (S = 12, Nc = 64, N = R = 512, D = 2), 32 x 8 vectors
     - 1,024
     - 5,210,451
     - 4,730,925 (90.8 %)
     - 4,730,854
     - 3,149,662 / 1,573,046 / 1,765
   * - ``angle_ar1_fetch_s12_one_vector``
     - R = 128, S = 12, Nc = 32, one vector
     - 1,024
     - 459,296
     - 457,326 (99.6 %)
     - 457,286
     - 396,830 / 56,534 / 1,765
   * - ``angle_ar1_fetch_s12_nc16_one_vector``
     - R = N = 256, S = 12, Nc = 16, one vector
     - 1,024
     - 459,296
     - 455,400 (99.2 %)
     - 455,360
     - 396,842 / 53,188 / 1,765
   * - ``angle_ar1_fetch_s12_nc64_one_vector``
     - R = N = 128, S = 12, Nc = 64, one vector
     - 1,024
     - 891,834
     - 888,101 (99.6 %)
     - 888,062
     - 790,366 / 93,774 / 1,765
   * - ``angle_ar1_fetch_s12_nc64_r64_one_vector``
     - R = 64, N = 128, S = 12, Nc = 64, one vector
     - 1,024
     - 459,296
     - 494,693 (107.7 %, missed)
     - 494,654
     - 397,150 / 93,774 / 1,765

The table is from seed 1 on commit dea53a8, the default frame from ``make target4`` (1,102 s with a load of about 15 on eight cores) and the other cases run alone with the full harness of ``make test``. Commit 04e819e gave the same cycles in every row, the default frame taking 1,502 s with a load of 24 to 30. The two rows at Nc = 64 come from commit 34e9536, which added their cases to the RTL of 04e819e, and were not run on dea53a8. LATENCY_CYCLES reads 39 or 40 cycles less than the pin-to-irq figure at the smaller sizes and 71 less on the default frame, which covers the ADC crossing and the interrupt output. Every case meets the bound at seed 1 but the one at Nc = 64 and R = 64. The cases also require at most 16 reads outstanding, which held, and report AOA_CYCLES against the MAC cycles: 1.004, 1.007, 1.000 and 1.000 times for the first four rows, so the angle fetch is hidden behind the MACs there. In the AR1 rows at Nc = 32 and 16 the fetch takes 55.2 and 51.9 cycles a detection against 6 MAC cycles, and the margin to the bound is 1,970 and 3,896 cycles. The two cases at Nc = 64, where the exponents are still read as single beats, take 91.6 AOA cycles a detection. At R = 128 the case meets its bound with 3,733 cycles to spare, and at R = 64 it misses by 35,397 cycles and is listed as a known issue (see :doc:`units/aoa`). ``angle_ar1_fetch_s12_vector_sweep`` (``make long``, same commits, 1,090 s on dea53a8) took 93.2 % of the bound with one vector at the default R, S and Nc, and 98.1, 95.4, 90.3, 89.0 and 89.3 % with 2, 4, 8, 16 and 32 vectors on the lattice.

The figures moved little with the RTL. On commit 17f502f the first four rows gave 100,312, 165,003, 1,125,165 and 4,730,916 cycles. On commit 720f706, whose RTL is that of commit 89d9caa, and again on 8f6c0b4 they gave 100,319, 165,010, 1,125,173 and 4,730,924 cycles, and the AR1 rows at Nc = 32 and 16 gave 458,146 (99.7 %) and 456,406 cycles (99.4 %), with 56.0 and 52.9 fetch cycles a detection, as on commit b99bc6f, which registered the read beat and write response of the cube port. The vector sweep then took 98.3, 95.5 and 90.4 % with 2, 4 and 8 vectors. On commit 89e4be2, before the exponent bursts at Nc = 16, the first three rows also met the bound at seeds 2 to 5, at 81.6 %, 90.6 % and 90.0 % of the bound at most, and the default frame at seed 2 gave 4,730,915 cycles (90.8 %). Seeds 2 to 5 were not run after 89e4be2.

On commit f7e26e0, after the credit loop of the angle fetch lost two cycles and the cube's record and write-back ports gained a register stage, the AR1 rows took 457,323 (99.6 %) and 455,397 cycles (99.2 %), with 55.2 and 51.9 fetch cycles a detection, and the reduced and DR5 rows 100,316 and 165,008 cycles. Commit e43d619 removed that port stage again, and each of these four rows is three cycles longer on 04e819e. The default frame, ``angle_latency_s12_nc64`` and the vector sweep were not run on f7e26e0.

Requests that meet
------------------

The table lists the places where two requests meet on one register, table, buffer or port, with the section of :doc:`interface` that gives the outcome and the case that runs it. The model holds no register, ownership or abort state, so for these rows the expected outcome is coded in the case from :doc:`interface`. A leading ``*_`` stands for the ``stream_`` case of the head build and the ``full_`` or ``review_`` case of the full build. The stimulus of each case is described in :doc:`test_plan` or :doc:`verification_tests`.

.. list-table::
   :header-rows: 1

   * - Requests
     - Settled in
     - Case
   * - W1C write to IRQ_STATUS and an event in one cycle
     - Collisions on one register
     - ``*_irq_clears_meet_events``
   * - W1C write to ERR_STATUS and an event in one cycle
     - Collisions on one register
     - ``registers_err_clears_meet_events``
   * - Write to ERR_COUNT or SKIPPED_CHIRPS and an event in one cycle
     - Collisions on one register
     - ``registers_err_clears_meet_events`` for ERR_COUNT, ``stream_skipped_clears_meet_chirps`` for SKIPPED_CHIRPS (head build)
   * - Two events of one error in one cycle, and AXI_ERR_INFO for a write and a read error
     - Collisions on one register, Register map
     - ``review_br4_write_and_read_error_same_cycle``
   * - ERR_COUNT or SKIPPED_CHIRPS at saturation, and cleared there
     - Register map, Collisions on one register
     - ``registers_err_count_saturates`` for ERR_COUNT. No case for SKIPPED_CHIRPS, whose limit needs 2\ :sup:`32` - 1 skipped chirps.
   * - A read and a write arriving in one cycle, also at TABLE_DATA and ERR_COUNT
     - Register map
     - ``registers_port_reads_meet_writes``, ``registers_port_side_effects_meet``
   * - A read presented between the AW and W of a write
     - Register map
     - ``registers_port_reads_meet_writes`` notes the value returned and does not check it
   * - Shadow writes and APPLY against a frame boundary
     - Configuration generations
     - ``apply_at_boundary_sweep``, ``commit_waits_for_adoption``, ``*_frame_reports_across_generations``
   * - APPLY while a commit is pending, and chirps of the older generation at the crossing
     - Configuration generations, Collisions on one register
     - ``*_commit_over_descriptor_backlog``, ``size_switch_large_small_large``
   * - ABORT against a pending commit, ABORT and APPLY in one write, APPLY during an abort
     - Abort, Configuration generations
     - ``dr2_abort_then_apply``, ``*_abort_marker_backlog_in_stall``, ``*_abort_marker_backlog_after_stall``
   * - RUN written while an abort is in progress
     - Abort
     - ``*_abort_marker_backlog_in_stall``, ``*_abort_marker_backlog_after_stall`` and their ``_ifm_off`` variants, which write RUN with APPLY
   * - RUN and ABORT in one write, and a second ABORT while ABORT_BUSY reads 1
     - Abort
     - ``abort_meets_run_abort_and_adc_reset``, which cannot tell a joined second ABORT from one that arrives after the first has completed
   * - ABORT between a frame's start cycle and its first ramp start
     - Frame starts and overrun
     - ``registers_abort_before_first_ramp``
   * - ABORT against descriptors, beats and markers at the crossing
     - Abort, Crossing backlog
     - ``*_abort_marker_backlog_*``, ``*_abort_owed_marker_then_run``
   * - ABORT against a back-end phase, a queued frame, a frame done during the abort and the list writer
     - Back end, Cube writes
     - ``backend_abort_mid_doppler``, ``full_abort_with_doppler_reads_in_flight``, ``review_br8_done_during_abort``, ``review_br11_abort_after_header``, ``review_list_abort_second_burst_addressed``
   * - ABORT against a table access while the back end drains
     - Back end
     - ``backend_abort_mid_doppler`` (table 2 in DOPPLER)
   * - Table access against its owner at work
     - Indirect table port, Back end
     - ``frontend_range_window_table``, ``frontend_ifm_blanking``, ``backend_registers_and_tables``, ``angle_registers_and_tables``, ``angle_tables_written_during_doppler``
   * - Table access in the cycle its owner starts or ends its work
     - Indirect table port
     - no case
   * - Front-end writes against back-end writes and reads on the AXI master
     - Back end
     - ``review_br6_stall_each_chirp_overlap``, ``review_br6_stall_random_overlap``, ``review_br6_stall_each_chirp_overlap_s2_nc32``
   * - Write clients with their responses held
     - Top-level ports
     - ``ports_write_responses_held_to_limit``
   * - Doppler and angle fetch against the write-back of the same bytes
     - Back end
     - ``angle_dr1_fetch_after_write_back``, ``backend_dr1_last_write_back_stall``, ``review_br1_last_write_back_queued``
   * - List records against the header, and the header against DETECTIONS
     - Back end, Interrupts and errors
     - ``backend_list_record_slverr``, ``review_br2_list_queued_last_record_slverr``
   * - A frame start against a buffer held by the back end or software
     - Cube writes
     - ``full_held_buffer_drop``, ``review_br7_long_pause_drops``, ``review_br3_release_during_doppler``
   * - A frame start in the cycle its buffer is freed
     - Cube writes
     - no top-level case. The ``ctg_seq_cube`` proof holds the block to its own reading (``a_start_on_free``, ``a_free_taken``), in which a frame takes the buffer when its held level is low in the cycle the start reaches the block. The ports cannot place that cycle.
   * - CUBE_RELEASE against a buffer that is written, in the back end or returning
     - Collisions on one register, Cube writes
     - ``review_br3_release_during_doppler``, ``review_br3_early_release_kept_hold``, ``full_cube_releases_meet_ends``, which cannot place a release against the cycle a frame ends
   * - CUBE_HOLD set or cleared in the cycle a buffer returns
     - Collisions on one register
     - no top-level case. The ``ctg_seq_cube`` proof holds the block to its own reading (``a_done_to_kept_or_free``, ``a_backend_release_to_owner``), in which the buffer is kept when CUBE_HOLD is set before the cycle the end reaches the block. The ports cannot place that cycle.
   * - BACKEND_PAUSE against queued frames
     - Back end
     - ``review_br7_pause_new_tables_and_size``, ``review_br7_long_pause_drops``, ``review_br10_queued_frame_keeps_geometry``
   * - BACKEND_PAUSE in the cycle a queued frame enters DOPPLER
     - Back end
     - no case
   * - A frame still open when the frame two numbers later starts (head build)
     - Crossing backlog
     - ``stream_descriptor_fifo_full_frame_aborted``
   * - Several frames ending in one cycle, as seen in FRAME_STATUS
     - Interrupts and errors
     - ``stream_abort_ends_two_frames`` (ABORT ending two frames). A dropped frame against another end is run by no case.
   * - An ADC-domain reset against a commit, an APPLY, a writing frame, the crossing and the back end
     - Clocks and resets, Configuration generations, Cube writes, Back end
     - ``dr2_adc_reset_then_apply``, ``review_descriptor_fifo_full_adc_reset``, ``full_adc_reset_mid_frame``, ``full_drop_pending_frame_restart``, ``backend_adc_reset_mid_list``, ``reset_adc_alone_mid_frame``, ``frontend_reset_adc_mid_chirp``
   * - An ADC-domain reset against an abort
     - Abort
     - ``abort_meets_run_abort_and_adc_reset``
   * - A core reset against a crossing commit, the ports, the crossing and the back end
     - Clocks and resets
     - ``dr3_core_reset_before_boundary``, ``full_core_reset_bursts``, ``review_descriptor_fifo_full_core_reset``, ``backend_core_reset_mid_list``, ``reset_core_alone_mid_frame``, ``frontend_reset_core_in_fft``, ``registers_port_first_cycle_after_reset``
   * - A slave's sync edge against its previous frame, and APPLY while it waits
     - Cascade
     - ``cascade_sync_and_dither``, ``commit_waits_for_adoption``, ``dr2_slave_timeout_then_master``
   * - A slave's sync edge in the cycle it adopts a generation
     - Cascade, which leaves the order free
     - no case places the edge on the adoption. The ``ctg_tmg`` checker's ``a_launch_adopts_its_plan`` holds every frame start of every case to one generation.

Continuous integration
----------------------

``.ci/run`` installs make, g++, Python and ccache when it runs as root, fails when Verilator, slang, Yosys, SymbiYosys, Yices, Bitwuzla or the Verible formatter is missing, builds a Python environment with NumPy and SciPy in ``build/venv``, runs ``make lint elab`` with the two targets side by side and then ``make test coverage formal mutants``. Everything it writes stays under ``build/``, and the compiler cache lives in ``build/ccache``, so the run works with an empty HOME.

Parallel work follows ``nproc``, so the same command suits a two-core and an eight-core machine:

- ``make test`` finds every suite under ``dv/unit`` by its Makefile and runs each suite and each top-level case of the CI set as a job, one slot per core (``SUITE_JOBS``). The model library and both harness builds start first, then the suites and cases longest first by ``scripts/test_seconds.tsv``, so that no long job starts while the other cores idle.
- Verilator builds use ``JOBS`` jobs (``nproc`` by default) and compile through ccache (``OBJCACHE=ccache``).
- ``make mutants`` runs ``MUTANT_JOBS`` copies side by side (``nproc`` by default), and each copy builds with ``nproc / MUTANT_JOBS`` jobs.
- ``make formal`` runs ``FORMAL_JOBS`` tasks at a time (2 by default), longest first.

The top-level harness is built with ``-O1`` and ``--output-groups 0``. At commit 878c128 the C++ of the head harness took 100 CPU seconds at ``-O1`` against 173 s at ``-O2``, and ``apply_at_boundary_sweep`` ran about 15 % slower at ``-O1``, so ``-O1`` gives the shorter total for the CI set and for every mutant build. Without output groups Verilator writes one file per part of the model, and a one-line mutant changes one of them. A mutant copy then compiles that file again and takes the rest from the cache. With the cache filled, a mutant's head build took 14 s with two build jobs against 75 s without the cache.

Long runs at default frame sizes are kept out of CI in ``make long``, ``target1``, ``target2``, ``target3`` and ``target4``.

Known issues
~~~~~~~~~~~~

A top-level case that fails for a reason we accept stays in the CI set and gets a line in ``dv/tests/known_issues.txt``. The line excuses one failure of that case and nothing else. Its fields are separated by tabs:

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - build
     - ``head`` or ``full``
   * - seed
     - the seed of the failing run, or ``any`` when the reason shows that the failure does not depend on the seed
   * - case
     - the top-level case
   * - failure text
     - an ``ERROR:`` line of the case's log without its prefix, or the reason in the binary's own ``FAIL`` line when it is more than a count of failed checks, exactly as printed
   * - reason
     - why the failure is accepted

``scripts/run_tests.sh`` excuses a failed case only when the binary ran to its own ``FAIL`` line with exit status 1, its ``RUN`` line names the listed build and seed, and every failure text of its log (each ``ERROR:`` line, and the ``FAIL`` reason unless it only counts failed checks) is listed for that build, seed and case. The runner finds the binary's log through the ``FAIL`` line of ``dv/tests/run_tests.sh``. An unlisted failed check, an assertion or watchdog stop that is not listed, a crash, a wall-clock time-out, a missing result line or a run at another seed therefore fails the run. An entry that cannot be read stops the run. Failures of unit and model suites are never excused.

An excused case is printed as ``KNOWN ISSUE`` with its build, seed and text, counted apart from the failures, and marked ``known`` in the coverage manifest. A listed case that passes is simply counted as passed. ``make -C dv/tests test`` and ``make mutants`` do not read the list.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds one-line faults of the RTL, each a deliberate test bug that is never applied to the sources. Each row names one case and the harness that holds it (``head:NAME``, ``full:NAME`` or ``unit/SUITE:NAME``), or an equivalence proof (``formal:NAME``). ``make mutants`` copies the tree once per row without ``build/`` and ``.git``, applies the row, lints the build that holds the file, builds the smallest harness that holds the case and runs only that case. A failed check, a failed assertion or the cycle watchdog kills the mutant. A lint or build error, a case that did not run or a wall-clock time-out is no verdict and fails the run. A row whose case passes survives, and it fails the run unless ``dv/mutants/waivers.tsv`` (at most two rows, each with its reason) or ``dv/mutants/known_survivors.tsv`` lists it.

The case of each front-end row was found by running the row's mutant against every case of the harnesses that hold its unit and taking a short case that fails. Each back-end row was drawn with one short case of its unit suite, and where that case passed the row names the first other case of the suite that fails. ``dv/mutants/README.rst`` describes the fields, the runner and the proof of M06.

The table holds 30 rows. In the ``.ci/run`` of commit 9932cef, as in those of 5f4f5d6 and 89d9caa, ``make mutants`` killed 27, proved M06 equivalent, and passed with M07 and M12 waived (``dv/mutants/waivers.tsv`` gives their reasons). ``known_survivors.tsv`` is empty.

Formal proofs
-------------

SymbiYosys proves the blocks where simulation most easily misses a fault: ordering, exclusive ownership of a channel, words lost or duplicated, and progress within a bound. Each proof has one harness and one ``.sby`` file in ``dv/formal``, and it is run at small parameter sizes. The harness drives the block's inputs freely, adds only the assumptions listed below and checks the properties with immediate assertions or a one-expression ``assert property``, which is what Yosys reads through ``read_slang``. Every rule a proof checks is also written as a concurrent assertion in the block's bound checker under ``rtl/sva``, so the simulations check it too. The helper assertions that only tie a harness to its block (the tracked word still inside, a pointer equal to a count, the read count equal to the slave's) are not repeated there.

``make formal`` runs every task of every ``.sby`` file with ``dv/formal/run.sh``, ``FORMAL_JOBS`` tasks at a time (2 by default) and longest first by ``scripts/test_seconds.tsv``, and writes each task under ``$(BUILD)/formal``. A task that fails, errors or runs over 900 s fails the target, and so does a missing tool. The 25 tasks passed in 359 s of wall time with two jobs in the ``.ci/run`` of commit 736ca34 on eight shared cores, the longest being the ring cover (165 s) and the write-arbiter proof (126 s). On commit b7b8a05, after the changes to the cube buffer proof, the angle fetch and the list writer, they passed in 326 s with two jobs, the ring cover taking 144 s and the write-arbiter proof 127 s, and the task times in the table below are from that run. With the cube count proof of commit 9baf502 the target has 29 tasks. On 9baf502 the four new tasks passed alone in 4 s (``small``), 4 s (``built``), 122 s (``cover_list``) and 179 s (``cover_wb``). The whole target of 29 tasks has passed once, in 819 s with two jobs, on a working tree whose commit was not kept, so that run is not cited as a result.

Order and loss are checked with a one-word scoreboard. The harness picks the tracked word with a free input at any push, stores its data and counts the words ahead of it. When those have left, the word that leaves must equal the stored one. Since any word can be the tracked one, a proof that holds for the tracked word holds for every word, so the order is kept and no word is lost, duplicated or invented.

.. list-table::
   :header-rows: 1

   * - Proof
     - Block and sizes
     - Properties
     - Engine and kind
     - Concurrent form
   * - ``ctg_fifo_sync``
     - ``ctg_fifo_sync``, 4 bits wide, depth 4 and depth 3
     - order kept with nothing lost or duplicated, level equal to pushes less pops, no push when full, no output when empty, ``in_ready`` exactly when not full and not cleared, a held word offered within one cycle
     - abc pdr, full proof (1 to 2 s a task)
     - ``ctg_fifo_sync_checker``: ``a_order_kept`` and ``a_output_within_bound`` added, the rest existed
   * - ``ctg_fifo_async``
     - ``ctg_fifo_async``, 1 bit wide, depth 4, both clocks free (multiclock)
     - order kept with nothing lost or duplicated, at most depth + 1 words held (storage and read register), no output when empty, ``wr_overflow`` exactly on a refused write, each pointer equal to the count of words written or moved to the read register
     - smtbmc yices, bounded to 36 steps (39 s)
     - ``ctg_fifo_async_checker``: ``a_order_kept`` added, the full, empty and pointer rules existed
   * - ``ctg_sync_toggle``
     - ``ctg_sync_toggle``, both clocks free (multiclock)
     - no pulse without an event, each event delivered within three destination edges
     - abc pdr, full proof (1 s)
     - ``ctg_sync_toggle_checker`` (new), with the same three rules stated on the toggle and its copy behind the edge detector, so they also hold through the single-side resets of the unit test
   * - ``ctg_cube_read``
     - ``ctg_cube_read`` at its built sizes
     - no read burst across a 4 KB boundary, at most eight beats, at most 16 bursts outstanding, the count equal to the bursts given to the slave and not yet ended
     - abc pdr, full proof (2 s)
     - ``ctg_cube_checker``: ``a_read_burst_shape`` and ``a_reads_bounded`` existed
   * - ``ctg_cube_write_arb``
     - ``ctg_cube_write_arb`` with three clients
     - write addresses in grant order, write data in address order and never interleaved, at most four granted bursts awaiting data, one client granted at a time, a grant only to an eligible client, ``w_ready`` only to the client whose burst is due
     - abc pdr, full proof (127 s)
     - ``ctg_cube_write_arb_checker`` (new), bound in the full build
   * - ``ctg_seq_cube``
     - ``ctg_seq_frames``, ``ctg_seq_cube``, ``ctg_seq_backend`` and ``ctg_seq_abort`` together, full 32-bit frame numbers, every other input free
     - a frame takes its buffer exactly when the buffer is free and the frame is not skipped, the front end never writes a buffer that the back end holds, a buffer goes to the back end only in the cycle after its frame's last write response with BACKEND.ENABLE latched and no abort, the back end lets it go only with DETECTIONS of its frame or in an abort, a buffer is kept for software only under CUBE_HOLD after a done frame or a back end and leaves that hold only by CUBE_RELEASE or CUBE_HOLD cleared, an aborted frame frees its buffer, a core reset frees both, every owner event makes its change (a done frame goes to the back end or is kept or freed under CUBE_HOLD, DETECTIONS and CUBE_RELEASE free, an abort empties the queue at once and ends with the back end empty)
     - abc pdr, full proof (3 s)
     - ``ctg_seq_cube_checker``, bound to ``ctg_seq`` in the full build, which also asserts in simulation only that each buffer keeps the settings of the frame that took it
   * - ``ctg_dfft_ring``
     - ``ctg_dfft_fetch`` and ``ctg_dfft_feed`` at Nc = 256 (12 ring slots) with S = 1, 3 and 12, any R, one ring slot picked freely
     - a slot is written again only after the feed has made all 16 Nc reads of its segment, a slot is read only once all 2 Nc words of its segment are written, both banks read the same slot, and a phase that ends without an abort leaves no segment unread
     - smtbmc bitwuzla, k-induction of depth 3, full proof (17 to 31 s a task)
     - ``ctg_dfft_ring_checker``, with a word and a read count per slot
   * - ``ctg_aoa_fetch``
     - ``ctg_aoa_fetch`` with the FIFO model, Nc = 32 and Nc = 16 with S = 2 and 3 (exponent bursts, two segments to a beat at Nc = 16) and Nc = 64 with S = 1, up to 64 detections, beat data free
     - every read names the detection at the head of the list order and the slot, plane, half and beat count due next, detections reach the correction in list order, and a tracked mantissa beat and exponent beat each reach the correction with the detection and slot that asked for them
     - smtbmc bitwuzla, 1-step induction with helpers, full proof (13 to 86 s a task)
     - ``ctg_aoa_order_checker``, which follows every beat to its read
   * - ``ctg_out_list``
     - ``ctg_out_list`` with the FIFO model and its ``ctg_skid_buffer`` on the write data, against a model of its client in ``ctg_cube``, up to 1,024 records at any base
     - the header is addressed only once every record beat is written and every record burst answered, no record burst follows the header, no beat without its address, the done pulse comes once, only after the header's response and never after an abort, and the writer is idle only with every addressed burst sent
     - smtbmc yices, k-induction of depth 8, full proof (6 s)
     - ``ctg_list_order_checker``, bound to the full top against the responses of ``m_axi``
   * - ``ctg_cube_counts``
     - ``ctg_cube`` whole with a write buffer of two records and the read path idle, ``small`` with channel queues of one entry and two front-end tags, ``built`` with the built queues of four entries and 64 tags
     - no client has more than 64 write bursts granted and not answered, and no write response comes without one, the write-back and the list have at most 64 bursts taken at the port and not answered and take none at that count (the write-back from its first write-idle cycle after an abort), a write-idle bit is high only with no burst of its client at the slave and none open at the port, bits 1 and 2 fall in the cycle after their client's transfer, and bit 3 stays high
     - smtbmc yices, k-induction of depth 3 with helpers, full proof (4 s a task)
     - ``ctg_cube_checker``: ``a_idle_nothing_at_slave``, ``a_wb_idle_nothing_open``, ``a_list_idle_nothing_open``, ``a_wb_idle_falls``, ``a_list_idle_falls`` and ``a_angle_write_idle`` added, ``a_granted_limit``, ``a_list_open_limit``, ``a_list_stop_at_limit``, ``a_wb_open_limit``, ``a_wb_stop_at_limit`` and ``a_response_expected`` existed

Writing the cube count proof showed a fault of the checker of e43d619. It made the write-back count exact again in the first write-idle cycle after ``seq_be_abort`` fell, but a record taken in the cycle after the abort falls is dropped by the registered abort, so the count could stay two bursts high until the next write-idle cycle. Since commit 9baf502 the count becomes exact only after the registered abort has fallen too. No simulation had fired on it.

Every ``.sby`` file also has a ``cover`` task that reaches a full FIFO, a tracked word that leaves behind others, 16 reads outstanding, a page-end burst, a buffer in the back end while the other is written, the first read of a ring slot (at Nc = 32, step 73), the second detection taken by the correction (step 20), an abort during the list header, 64 list bursts open (step 66) or a write-back record refused at 62 open bursts (step 85), so the assumptions leave the interesting states reachable. In that steady fill at the built queue depth the write-back stops at 62 open bursts, two short of 64, because its data queue cannot hold the beats of every record whose bursts wait ungranted. Whether another timing reaches 64 was not shown.

The proofs of the angle fetch and the list writer read ``dv/formal/ctg_fifo_sync_model.sv`` in place of ``ctg_fifo_sync``: a model with the FIFO's order, level and ready that offers the head word at once or one cycle late and holds it until it is taken. Every behaviour of ``ctg_fifo_sync`` is one of the model's, by the properties of its own proof and of ``ctg_fifo_sync_checker``, so a rule proved with the model holds with the FIFO. Blocks whose counters run over thousands of cycles (the ring, the list writer, the fetch) are proved by induction with helper assertions that tie the reference to the block's own counters. The helpers are checked like every other assertion and are not rules of the interface.

The harnesses assume the following:

- Both resets of the clock-crossing blocks are asserted at the start and end together at an edge of one clock. Resets during traffic are left to simulation, because the FIFO may drop the words of the cycles before a reset is seen.
- The toggle synchronizer gets an event only once the previous one has come out, which keeps the spacing the block requires. The bound of three destination edges holds for ideal flops, and a synchronizer flop that goes metastable can add one edge.
- The read slave answers only bursts whose address it has taken, and read requests ask for 1 to 512 beats as the interface specifies.
- In the write arbiter each client's data beats carry the client number, so the beat on the channel names its burst.
- The cube buffer proof drives frame starts, chirp reports, the done reports of ``ctg_cube``, the back-end units' levels and the register bits freely, with a core reset at any cycle. It leaves out that ``ctg_cube`` reports a frame done only after its last front-end write response, which is a rule of ``ctg_cube``.
- The ring proof returns beats in request order and only for requests taken. A phase starts with both parts idle and every beat back, its settings hold, and an abort holds until the next start.
- The fetch proof answers a list read two cycles later, returns beats in request order, and takes slots as ``ctg_aoa_correct`` does. Every nibble of an exponent beat is equal, so the choice of byte and nibble within the beat is not checked by the proof.
- The list proof models the list client of ``ctg_cube``: a burst counts from its address to its response, a response comes only for a burst whose last beat was taken, and the idle level follows from these counts one cycle after each change.
- The cube count proof's slave answers a write ID only while it holds an address of that ID unanswered, and the read path is kept idle. Its two cover tasks fill one client at full rate with the front end and the abort off, both write channels ready, every response held back and every other input at zero.

As a check of the harnesses, we applied faults to copies of the tree, and each proof failed:

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof fails on
   * - ``ctg_fifo_sync``: bypass data corrupted at level 1
     - ``a_order_kept``
   * - ``ctg_cube_write_arb``: order queue popped on every beat instead of the last
     - ``a_w_in_aw_order``
   * - ``ctg_seq_cube``: an aborted frame kept under CUBE_HOLD, the drop test reading the wrong buffer, a drop whenever either buffer is held, the held level leaving out the back end's hold
     - ``a_kept_by_hold``, ``a_writer_not_backend``, ``a_free_taken``, ``a_writer_not_backend`` (the last also stops ``review_br3_release_during_doppler``)
   * - ``ctg_aoa_fetch``: pending index off by one, mantissa queue fed from the unregistered port
     - ``a_pending_in_order``, ``a_mantissa_of_slot`` at step 10
   * - ``ctg_out_list``: the drain tests the burst queue's output register instead of its level (the writer before its fix)
     - ``a_idle_bursts_sent`` at step 6
   * - ``ctg_cube``: write-back grant limit one higher, list grant limit one higher, write-back idle level without the input buffer, list idle level without the data queue
     - ``a_wb_stop_at_limit``, ``a_list_stop_at_limit``, ``a_wb_idle_falls`` and ``a_wb_idle_nothing_open``, ``a_list_idle_falls``

The list writer's fault was a real one. After an abort in LIST the writer left LIST_DRAIN when its burst queue showed no valid head, while a length could still sit in the queue's read stage, so it went idle with a burst addressed and not sent. With no more records the burst was never sent and the abort never ended. The drain now waits for the queue's level, and the queue is cleared in idle. ``review_list_abort_second_burst_addressed`` hangs at ABORT offsets 142 and 143 on the writer before the fix, and passes every offset after it.

The cube buffer checker was reported to fire in the abort-over-backlog cases and in CFAR cases on commit 614cbe3, and was withdrawn then with the proofs. We could not make it fire again. The four ``review_abort_marker_backlog_*`` and three ``backend_cfar_*`` cases passed with it at seed 1 on that commit and on commit 40aa6c5, several at seeds 2 to 4 too, and the whole CI set passed with it in the ``.ci/run`` of commit 89d9caa. The checker's rules match the owner table of :doc:`interface` (Cube writes) one for one.

Commit 0d5d12b then strengthened the checker and the proof. Every owner event must make its change, a frame takes only its own buffer, each buffer keeps the settings of the frame that took it, and the proof takes full 32-bit frame numbers and covers ABORT in each phase. The proof passes on commits f7e26e0 and b7b8a05 (859b569, 21f430b). In simulation the stronger checker has run in the memory-port cases at seed 1 on commit 936cca0, the angle-fetch cases on 6f22ef3 and the latency cases on f7e26e0, all passing. At seed 1 on commit dea53a8 the four ``review_abort_marker_backlog_*`` and the three ``backend_cfar_*`` cases passed with it too. Other seeds were not run, and the earlier firing stays unexplained.

What is not proved:

- Nc = 16, where two segments share an exponent beat, in the ring proof. The fetch proof has tasks at Nc = 16 with S = 2 and 3.
- The crossing rules under ABORT and commit, which are asserted in simulation only (see :doc:`test_plan`, Formal properties).
- The full proof of ``ctg_fifo_async``. PDR ran for 13 minutes and had proved three of the seven assertions when it was stopped, so the target runs the bounded check. A step of the two-clock model is one tick of the solver's global time in which either clock may change, so 36 steps hold at most 18 rising edges of each clock. That reaches the release of both gates, a full FIFO and a tracked word leaving behind others (the cover task reaches them by step 27). The same check also passed to 40 steps once, outside the target.

Coverage
--------

Coverage comes from the test run itself. With ``coverage`` among the goals (``make test coverage`` in CI, or ``make coverage`` alone, which runs the tests first), ``scripts/run_tests.sh`` builds every Verilator model through ``dv/coverage/verilator_cov.sh``. The wrapper adds ``--coverage-line --coverage-user`` and binds ``ctg_coverage_dump`` into the testbench top. The dump module writes the model's counters from a ``final`` block, one file per model and process, into the folder named by ``CTG_COVERAGE_DIR``, because the harnesses never write them. The instrumented builds go to their own folders under ``$(BUILD)/coverage``, so a plain binary never stands in for an instrumented one. A plain ``make test`` builds without coverage.

The cases run as they do without coverage, with assertions on and random initial state. The runner keeps one queue with one slot per core. The model library and the head and full harness builds start first, then the unit suites and every case of the CI set, each case as a job of its own once its harness is built, longest first. Each unit suite and each top-level case writes its counters into its own folder under ``$(BUILD)/coverage/data``, and the runner lists every folder in ``manifest.tsv`` with its exit status, its number of files and its verdict (``passed``, ``failed`` or ``known``). Known issues are handled as in a plain run (see Continuous integration, Known issues).

``dv/coverage/run.sh`` then checks the run, merges the files with ``verilator_coverage`` and reports them per unit. The target fails when

- a unit suite or a top-level case left no counter file, unless the test run excused its failure as a known issue, because a run stopped by a failed assertion never reaches its final blocks,
- a file is not a whole Verilator coverage file (no header, or a line that does not parse) or the merge fails,
- a unit is below 90 % of lines or of branches,
- a cover point of the test plan was never hit,
- a source has no point at all and no exclusion, or an exclusion has no reason.

A second model in one process, such as the cascade slave, writes a file with no point, because the first model already wrote and cleared the counters they share. Such a file is accepted.

``dv/coverage/report.py`` sums each point over instances, builds and runs. Only sources under ``rtl/`` count, and the checkers under ``rtl/sva`` are left out. A unit is a folder under ``rtl``. Verilator 5.052 gives two kinds of point:

- line points, one per block of statements,
- branch points, one per arm of every ``if``, ``case`` and ``?:``.

Exclusions are listed in ``dv/coverage/exclusions.tsv`` with a file pattern, the lines (a range, ``*`` or ``function NAME``), the kinds of point and a written reason. No coverage pragma is placed in the RTL. The cover points of :doc:`test_plan` are cover properties in the checkers, listed in ``dv/coverage/cover_points.tsv`` with the case they stand for. A point is met when its property fired at least once in any run. The other cover properties of the checkers are listed with their counts for information.

The report is written to ``$(BUILD)/coverage/report.txt`` and the merged counters to ``$(BUILD)/coverage/merged.dat``. The log of every job is in ``$(BUILD)/logs/cases``, and its wall time in ``$(BUILD)/logs/times.tsv``.

Build settings
~~~~~~~~~~~~~~

The counter set-up of a model sits in its slow code, which runs once. The figures of this section were measured at commit 218535e. In the head harness one such file took the compiler 39 s at ``-O1`` against 6 s at ``-O0``. An ``-O`` level given through ``-CFLAGS`` reaches the slow code as well, so the wrapper moves it to the fast code and compiles the slow code without optimization. The top-level harness gives its level to the fast code itself. The set-up is then left in one function. Splitting every function at 1,000 statements, which had kept the set-up small, made the full harness run ``full_write_stall_random`` in 16.5 s of CPU time against 13.6 s without the split (best of three runs), and saved 48 s of its 255 s build.

The instrumented models take about twice the CPU time of the plain ones for the same case (``full_write_stall_random``, 13.6 s against 7.1 s). The full harness built at ``-O2`` took 651 s of CPU time against 264 s at ``-O1`` and ran that case no faster in three runs, so ``-O1`` is kept.

Results
~~~~~~~

The figures below are from ``make test coverage`` on a clean clone of commit 6eba896. It merged 207 files, 98 from the 97 cases of the CI set of both builds and 109 from the unit suites. Every case passed except ``angle_ar1_fetch_s12_nc16_one_vector``, which was then on the known-issue list. The figures are points hit against points counted. They predate most of the current RTL, and the per-unit figures were not taken again. In the ``.ci/run`` of commit 736ca34 the same target ran 136 top-level cases and the 7 unit suites with every unit at 90 % or more (lowest ctg_adc, 92.9 % of lines), 98.5 % of lines and 98.4 % of branches overall and 7 of 7 cover points hit, and the ``.ci/run`` of commit 89d9caa passed it again. In the ``.ci/run`` of commit 9932cef it ran 162 top-level cases and the 7 unit suites with every unit at 90 % or more (lowest ctg_adc, 94.3 % of lines), 98.6 % of lines and 98.5 % of branches overall and 7 of 7 cover points hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - adc
     - 57 / 62
     - 91.9
     - 73 / 76
     - 96.1
   * - aoa
     - 165 / 166
     - 99.4
     - 256 / 260
     - 98.5
   * - bfp
     - 36 / 37
     - 97.3
     - 37 / 38
     - 97.4
   * - cfar
     - 180 / 182
     - 98.9
     - 244 / 244
     - 100.0
   * - common
     - 62 / 62
     - 100.0
     - 102 / 102
     - 100.0
   * - cube
     - 75 / 75
     - 100.0
     - 114 / 114
     - 100.0
   * - dfft
     - 168 / 169
     - 99.4
     - 309 / 312
     - 99.0
   * - fft
     - 80 / 83
     - 96.4
     - 210 / 216
     - 97.2
   * - ifm
     - 87 / 89
     - 97.8
     - 134 / 136
     - 98.5
   * - out
     - 106 / 110
     - 96.4
     - 124 / 124
     - 100.0
   * - rfft
     - 157 / 158
     - 99.4
     - 236 / 240
     - 98.3
   * - seq
     - 270 / 274
     - 98.5
     - 280 / 283
     - 98.9
   * - tmg
     - 94 / 95
     - 98.9
     - 106 / 108
     - 98.1
   * - top
     - 1 / 1
     - 100.0
     - 2 / 2
     - 100.0
   * - all
     - 1,538 / 1,563
     - 98.4
     - 2,227 / 2,255
     - 98.8

Every unit is at 90 % or more on both counts. Without its exclusion the seq branches read 280 of 316 (88.6 %). That exclusion covers the 33 taken arms of the ``if`` statements in the register decode function, because Verilator 5.052 never counts an ``if`` arm that ends in ``return`` inside a function, even when it is taken. A three-line function shows the same. The else arms of the same statements are counted and stay in. The other exclusions are whole files with no point at all: the macro wrappers built only for synthesis, the unused clock gate, files of instances and continuous assignments only, and the packages.

All seven cover points were hit:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
     - Cycles hit
   * - ``c_fetch_during_acquisition``
     - BR6
     - 23,508
   * - ``c_reads_at_limit``
     - DR5
     - 1,192,736
   * - ``c_list_held_by_slave``
     - BR2
     - 6,081
   * - ``c_pause_in_doppler``
     - BR7
     - 16,984
   * - ``c_abort_in_backend``
     - BR8 and BR11
     - 30,299
   * - ``c_cube_drop``
     - BR3 and BR7
     - 9
   * - ``c_detections``
     - latency target
     - 74

``c_list_held_by_slave`` replaces a point that asked for a list burst waiting while write-back bursts were open. That cannot happen, because the list starts only after the last write-back response (BR1). The new point fires when the slave holds a list address while the next list burst waits in ctg_cube, which is the queue that BR2 builds. Run alone with the coverage build, ``review_br2_list_queued_last_record_slverr`` hit it in 5,991 cycles, while ``review_br1_last_write_back_queued`` and ``backend_cfar_arm_modes`` did not hit it.

Run time
~~~~~~~~

``make test coverage`` took 34 min 49 s of wall time and 67 min of CPU time on two cores at commit 6eba896 (``env -i HOME=$(mktemp -d) PATH=$PATH taskset -c 0,1 /usr/bin/time -v make test coverage JOBS=2``, with NumPy and SciPy on the path). The two slots were busy almost throughout, so the run is bound by its CPU time. Of the job time, the 97 top-level cases took 65 %, the head and full harness builds 13 % and the unit suites 21 %, the longest jobs being the full harness build (302 s), the head harness build (251 s) and the cube suite (250 s). The longest case took 176 s. The report itself takes 7 s.

For comparison, a plain ``make test`` took 24 min 4 s of wall time and 31 min of CPU time on two cores at commit ec6389b, and the earlier ``make coverage``, which built the CI set again and ran its cases one after another, took 47 min 31 s at commit 983f3aa. One instrumented run with the cases side by side now replaces the two.

The ``.ci/run`` of commit 9932cef, with 162 cases, took 30 min 26 s of wall time and 163 min of CPU time on eight cores shared with a gate-level run: 27 s for lint and elab, 1,018 s for test and coverage, 411 s for formal and 356 s for the mutants. The runs below are older.

All these runs are older than the CI set of 153 cases of commit 5f4f5d6. The whole ``.ci/run`` of commit 5f4f5d6, with lint, elab, formal and mutants besides, took 27 min 49 s of wall time and 134 min of CPU time on eight cores shared with a layout run. On two cores (``taskset -c 6,7`` in front of ``env -i HOME=$(mktemp -d) PATH=$PATH /usr/bin/time -v bash .ci/run``, the other six cores busy) the ``.ci/run`` of commit 04e819e, with 141 cases, took 60 min 28 s of wall time and 117 min of CPU time: 37 s for lint and elab, 2,641 s for test and coverage, 256 s for formal and 682 s for the mutants.
