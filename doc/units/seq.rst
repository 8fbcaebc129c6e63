ctg_seq
=======

ctg_seq is the register port of Cotinga-RSP and the keeper of its sequencing state. It holds the AXI4-Lite slave, the shadow set and the two configuration banks, the commit controller, the abort sequence, the interrupt and error registers, the frame reports, the indirect table port and, in the full build, the cube buffer assignment. Everything runs on ``core_clk``.

The parameter ``FULL`` selects the build (0 for the head build, 1 for the full build). Registers of units that a build does not contain are left out of its map and answer DECERR.

Three more parameters exist only to build the unit at a reduced size for a layout run, and the shipped builds keep their defaults. Each keeps the first blocks of one group of shadow registers, with their bank fields and checks. The blocks past the count are absent from the map and answer DECERR, as registers of a missing unit do.

.. list-table:: Top parameters of ctg_seq
   :header-rows: 1

   * - Parameter
     - Default
     - What it sizes
   * - ``FULL``
     - 0
     - build (0 head, 1 full)
   * - ``PROFILE_BLOCKS``
     - 4
     - chirp profile blocks (PROFILE)
   * - ``SLOT_BLOCKS``
     - 12
     - TX slot blocks (SLOT)
   * - ``OFFSET_WORDS``
     - 16
     - DC-offset words (DC_OFFSET)

Ports
-----

No output depends combinationally on an input. ``seq_tmg_bank`` is a two-way select of the bank flops by a flop, and the AXI ready and valid signals are decoded from flops. Pulses are one ``core_clk`` cycle wide. Every input except ``ifm_seq_hits`` and the table port's busy levels is registered once before use, so an input pulse takes effect one cycle after it arrives. The frame fields of ``ctg_tmg`` are taken a cycle after frame_start, and the frame records see the start a cycle after that (see Inputs and loads).

.. list-table:: Clocks, resets and register port
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``core_clk``
     - in
     - 1
     - core clock
   * - ``core_rst_n``
     - in
     - 1
     - core reset, already through the core-domain reset synchronizer
   * - ``adc_rst_n``
     - in
     - 1
     - ADC-domain reset after the ADC-domain reset synchronizer, synchronized here with two flops
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_awaddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY, SLVERR or DECERR
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake
   * - ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 32, 2
     - read data and response
   * - ``irq``
     - out
     - 1
     - level interrupt

.. list-table:: Configuration and timing engine
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``cfg_bank0``, ``cfg_bank1``
     - out
     - ``ctg_fe_cfg_t``
     - front-end part of banks 0 and 1. A bank changes only when an APPLY is taken into it, and only while no chirp of its parity is in the front end.
   * - ``seq_tmg_bank``
     - out
     - ``ctg_bank_t``
     - bank of the commit in progress, stable from the toggle until the next APPLY is taken
   * - ``seq_tmg_apply_toggle``
     - out
     - 1
     - toggles once per commit, in the cycle after the bank is written
   * - ``seq_tmg_run``
     - out
     - 1
     - CTRL.RUN, held low while an abort is in progress
   * - ``seq_tmg_abort_toggle``
     - out
     - 1
     - toggles once per abort
   * - ``tmg_seq_adopt``
     - in
     - 1, pulse
     - the engine adopted the generation given by ``tmg_seq_engine_gen`` in the same cycle
   * - ``tmg_seq_abort_done``
     - in
     - 1, pulse
     - the engine has stopped after the last abort toggle
   * - ``tmg_seq_event``
     - in
     - ``ctg_adc_events_t``, pulses
     - frame_start, frame_overrun, frame_aborted, sync_timeout, fifo_overflow and chirp_skipped of the descriptor crossing
   * - ``tmg_seq_frame``
     - in
     - 32
     - number of the frame, valid with frame_start and in the cycle after it
   * - ``tmg_seq_frame_gen``
     - in
     - 8
     - generation of the frame, valid with frame_start and in the cycle after it
   * - ``tmg_seq_frame_time``
     - in
     - 64
     - timestamp of the frame, valid with frame_start and in the cycle after it
   * - ``tmg_seq_frame_skipped``
     - in
     - 1
     - the frame is skipped whole at the descriptor crossing, valid with frame_start and in the cycle after it
   * - ``tmg_seq_running``, ``tmg_seq_configured``
     - in
     - 1
     - engine state as the core sees it
   * - ``tmg_seq_engine_gen``
     - in
     - 8
     - generation the engine last adopted

.. list-table:: Front end
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``seq_fe_flush``
     - out
     - 1
     - level, high while the ADC domain is seen in reset and while an abort is in progress
   * - ``seq_fe_abort``
     - out
     - 1
     - level, high while an abort is in progress
   * - ``adc_seq_overflow``
     - in
     - 1, pulse
     - a sample beat found the crossing FIFO full
   * - ``ifm_seq_chirp_start``
     - in
     - 1, pulse
     - ctg_ifm took a chirp descriptor
   * - ``ifm_seq_start_gen``
     - in
     - 8
     - generation of that descriptor, valid with the pulse
   * - ``ifm_seq_chirp_drop``, ``ifm_seq_chirp``
     - in
     - 1 pulse, ``ctg_chirp_t``
     - ctg_ifm discarded a chirp on a flush
   * - ``ifm_seq_idle``
     - in
     - 1
     - ctg_ifm holds no chirp
   * - ``ifm_seq_hits``
     - in
     - 16 x 16
     - IFM_HITS of lane *r* at bits [16 *r* + 15 : 16 *r*], held by ctg_ifm (``ifm_seq_hits_valid`` is not needed here)
   * - ``rfft_seq_chirp_drop``, ``rfft_seq_chirp``
     - in
     - 1 pulse, ``ctg_chirp_t``
     - ctg_rfft discarded a chirp on a flush
   * - ``rfft_seq_overrun``
     - in
     - 1, pulse
     - CHIRP_OVERRUN event
   * - ``rfft_seq_idle``, ``bfp_seq_idle``
     - in
     - 1
     - the unit holds no chirp
   * - ``out_seq_chirp_done``, ``out_seq_chirp``
     - in
     - 1 pulse, ``ctg_chirp_t``
     - head: the last packet of the chirp was accepted at the stream port
   * - ``out_seq_chirp_drop``
     - in
     - 1, pulse
     - head: ctg_out discarded the chirp of ``out_seq_chirp`` during an abort
   * - ``out_seq_idle``
     - in
     - 1
     - head: ctg_out holds no chirp, used by the abort

.. list-table:: Indirect table port
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``seq_rfft_table_req``
     - out
     - 1, pulse
     - access to table 0, issued only when ``rfft_seq_busy`` was low in the previous cycle
   * - ``seq_rfft_table_write``
     - out
     - 1
     - 1 for a write, valid with the request
   * - ``seq_rfft_table_index``, ``seq_rfft_table_wdata``
     - out
     - 10, 16
     - entry and write data, valid with the request
   * - ``rfft_seq_busy``
     - in
     - 1
     - the range FFT uses its window
   * - ``rfft_seq_table_rvalid``, ``rfft_seq_table_rdata``
     - in
     - 1 pulse, 16
     - read data, exactly once per read request, at most 8 cycles after it
   * - ``seq_ifm_table_req``, ``seq_ifm_table_write``
     - out
     - 1
     - same for table 1
   * - ``seq_ifm_table_index``, ``seq_ifm_table_wdata``
     - out
     - 4, 16
     - entry and write data
   * - ``ifm_seq_busy``
     - in
     - 1
     - ctg_ifm is inside a chirp with IFM_CTRL.ENABLE set
   * - ``ifm_seq_table_rvalid``, ``ifm_seq_table_rdata``
     - in
     - 1 pulse, 16
     - read data, as for table 0

The request flop is set in the cycle after busy was seen low. An owner must therefore raise busy at least one cycle before its own use of the table begins, and serve a request that arrives in that cycle. The direction, index and data registers of an owner load on every access aimed at its table, refused or not, and the owner reads them only with the request. Read data is registered at the port before it is picked, so a TABLE_DATA read answers a cycle after the owner does.

.. list-table:: Cube memory port (full build, tied off in the head build)
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``cube_seq_chirp_done``, ``cube_seq_chirp``
     - in
     - 1 pulse, ``ctg_chirp_t``
     - the last write of the chirp was accepted into the write buffer
   * - ``cube_seq_chirp_drop``
     - in
     - 1, pulse
     - ctg_cube discarded the chirp of ``cube_seq_chirp``
   * - ``cube_seq_frame_done``, ``cube_seq_frame``
     - in
     - 1 pulse, 32
     - the last write response of the frame returned
   * - ``cube_seq_idle``
     - in
     - 1
     - ctg_cube holds no front-end chirp
   * - ``cube_seq_write_idle``
     - in
     - 4
     - bit *c*: client *c* has nothing queued in ctg_cube and no write response outstanding. The front end's bit counts for the abort and the flush, the write-back's for the end of DOPPLER and the list's for the back-end abort.
   * - ``cube_seq_axi_error``
     - in
     - 1, pulse
     - a write response was SLVERR or DECERR
   * - ``cube_seq_axi_error_client``, ``cube_seq_axi_error_resp``
     - in
     - ``ctg_client_e``, ``ctg_axi_resp_e``
     - client and response of that error
   * - ``cube_seq_axi_error_buffer``
     - in
     - 1
     - cube buffer of that write, used when the client is the front end
   * - ``seq_cube_buffer``
     - out
     - ``ctg_cube_cfg_t`` [2]
     - configuration latched for buffer A (index 0) and B (1) when the buffer was given to its frame, stable while the buffer is written
   * - ``seq_cube_owner``
     - out
     - ``ctg_cube_owner_t`` [2]
     - number and generation of the frame that took buffer A (index 0) and B (1), latched at the take, and ``writing`` until that frame ends. ctg_cube writes only the chirps of that frame.
   * - ``seq_cube_drop``, ``seq_cube_drop_frame``, ``seq_cube_drop_gen``
     - out
     - 1 pulse, 32, 8
     - the frame of that number and generation is dropped on a held buffer. ``ctg_cube_checker`` checks that nothing of it is written.
   * - ``seq_cube_committed``
     - out
     - 8
     - GENERATION.COMMITTED, with which ``ctg_cube_checker`` forgets older drops
   * - ``ifm_seq_take``, ``ifm_seq_take_desc``, ``ifm_seq_take_last``
     - in
     - 1, ``ctg_desc_t``, 1
     - taps of ctg_ifm's admission, for the last-beat stamp of LATENCY_CYCLES
   * - ``seq_be``
     - out
     - ``ctg_seq_be_out_t``
     - back-end configuration and frame facts, the start pulses, ``seq_be_abort`` and the table requests of tables 2 to 7, unpacked by name in the full top
   * - ``be_seq``
     - in
     - ``ctg_seq_be_in_t``
     - done, idle and busy levels of the back-end units, CFAR's count and overwrites, their table answers, and ``cube_seq_read_idle`` and the read-error report of ctg_cube

Submodules
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ctg_seq``
     - unit top, ADC reset synchronizer, input registers, event routing
   * - ``ctg_seq_pkg``
     - local sizes, the access and frame record types, the shadow word masks and reset values
   * - ``ctg_seq_axil``
     - AXI4-Lite slave, one access at a time
   * - ``ctg_seq_regmap``
     - address decode, CTRL, read-back, DECERR
   * - ``ctg_seq_shadow``
     - shadow words, the validity check, banks 0 and 1
   * - ``ctg_seq_commit``
     - APPLY queue, commit, generation numbers, chirps in flight per bank parity
   * - ``ctg_seq_abort``
     - abort sequence, ``seq_fe_flush``, ``seq_tmg_run``
   * - ``ctg_seq_frames``
     - frame slots, FRAME_STATUS and the other frame reports, ACQ_CYCLES, FRAME_CHIRPS, drops
   * - ``ctg_seq_cube``
     - cube buffer hold and the configuration latched per buffer (full build only)
   * - ``ctg_seq_backend``
     - back-end queue, phases, BAD flag, phase cycles, latency, list reports (full build only)
   * - ``ctg_seq_events``
     - IRQ_STATUS, IRQ_ENABLE, ERR_STATUS, ERR_COUNT, AXI_ERR_INFO, SKIPPED_CHIRPS, ``irq``
   * - ``ctg_seq_table``
     - TABLE_ADDR and the indirect table port

The checker ``ctg_seq_checker`` in ``rtl/sva`` is bound to ``ctg_seq`` by the bind statement at the end of its file.

Register port
-------------

The slave holds one write address, one write data and one read address. AW and W are taken in either order, and a write is performed once both are held. The write data and strobe registers load in every cycle that ``s_axil_wready`` is high, so the values of the handshake cycle are the ones kept and ``s_axil_wvalid`` loads only the held flag. A read is not taken while part of a write is held, so accesses are performed in arrival order and a read that arrives with a write is performed after it. Readies are low during ``core_rst_n`` and in the first cycle after its release. The response comes four cycles after the last handshake of the request, and a TABLE_DATA read adds the owner's read latency and one cycle. INDEX steps in the cycle after an issued access, from its registered request, which is before the response.

Reserved bits and registers absent from the build are constants, so they keep no flop. Byte strobes apply to every read-write register and to TABLE_ADDR. A write to ERR_COUNT or SKIPPED_CHIRPS clears the count when at least one strobe is set. SKIPPED_CHIRPS counts ``tmg_seq_event.chirp_skipped`` and saturates at 2^32 - 1. TABLE_DATA takes bits [15:0] of a write whatever the strobes.

Commit
------

We keep two banks and a shadow set. An APPLY request is taken when no commit is pending, no abort is in progress, the ADC domain is out of reset and the bank of the next generation holds no chirp in flight. A take also waits while the slave holds a write that it has accepted but not yet performed, and the validity check is two register stages behind the shadow words, so it waits until two cycles have passed without a shadow write. The bank therefore holds exactly the shadow writes accepted before the cycle of the take. A write accepted in that cycle or later goes to the next generation. An invalid set is refused under the same conditions (CONFIG_REFUSED, APPLY clears).

A take writes bank (generation mod 2), toggles ``seq_tmg_apply_toggle`` and moves the select of ``seq_tmg_bank`` in the same edge. The commit completes once ``tmg_seq_adopt`` has arrived for it and no chirp of the other parity is left in the front end. We count chirps per bank parity: ``ifm_seq_chirp_start`` adds one, and a done or drop pulse of ctg_out (head) or ctg_cube (full), ``ifm_seq_chirp_drop`` and ``rfft_seq_chirp_drop`` each take one away. Up to three chirps leave in one cycle. An adopt counts only when its generation is the one being committed. The counts are 10 bits wide, enough for a packet or write buffer full of the smallest chirps.

The rule is safe because the engine adopts at a frame boundary or while idle, and by then the first beat of every chirp of the old generation has reached ctg_ifm. Completion inferred from the core alone is not enough, because a cascade slave waiting for sync adopts late.

ABORT and the entry into an ADC-domain reset cancel a pending commit and a queued APPLY. An APPLY written with ABORT or during the abort is kept and taken when the abort ends. An APPLY written while the ADC domain is in reset is held until the reset ends, because the receiver would lose the toggle.

When an abort ends and the engine reports a configuration, LAST_TAKEN and COMMITTED take GENERATION.ENGINE. The next APPLY therefore goes into the bank the engine does not hold, whether or not the cancelled commit was adopted on the way. If it was not, the cancelled number is given again. After an ADC-domain reset the engine holds nothing, so the numbers run on, and the next take waits only for chirps of its parity still being delivered.

Abort
-----

A write of CTRL.ABORT clears RUN, toggles ``seq_tmg_abort_toggle`` and raises ABORT_BUSY and ``seq_fe_flush``. ``seq_tmg_run`` stays low during the abort. ``seq_fe_abort`` is high for the whole abort. The abort ends when the engine has answered with ``tmg_seq_abort_done`` (or the ADC domain has been seen in reset since the abort began), 256 cycles have passed since that answer so that the ADC pipeline has drained under the flush, and ``ifm_seq_idle``, ``rfft_seq_idle``, ``bfp_seq_idle`` and, head, ``out_seq_idle`` or, full, ``cube_seq_idle`` with every bit of ``cube_seq_write_idle`` are all high. The chirp counts restart from zero at that point.

Frames
------

Frames are kept in two slots indexed by frame number parity. FRAME_START loads the slot with number, generation, timestamp and the core cycle count. Each delivered chirp (a done pulse, not a drop) ORs its chirp_overrun, ifm_hit and frame_overrun flags into its frame's slot and counts its no_buffer and samples_lost flags. A frame ends:

* Done, at the delivery of its last_of_frame chirp (head) or at ``cube_seq_frame_done`` (full).
* Dropped, at its start, when it is skipped whole at the descriptor crossing, or when its cube buffer is held (full). Only a held buffer sends ``seq_cube_drop``, because a skipped frame has no chirp that could reach ctg_cube.
* Aborted, when it was active at an ABORT, at the entry into an ADC-domain reset or at a frame_aborted event from the engine, and the front end has since drained without delivering its last chirp. A frame that starts during an abort or an ADC-domain reset is aborted from the start. In the head build a slot still active when the frame two numbers later starts is ended as aborted.

One frame ends per cycle, done first. FRAME_STATUS, FRAME_NUMBER, FRAME_TIME, ACQ_CYCLES and FRAME_CHIRPS are written in one edge and the interrupt or error it raises is set one edge later. ACQ_CYCLES counts core cycles between the FRAME_START event and the end, both as they arrive at the ports of ctg_seq. FRAME_ABORTED is counted here once per frame that ends as aborted, so the frame_aborted event of the engine is used only to end frames.

Cube buffers
------------

Frame *f* gets buffer *f* mod 2 at its start unless the buffer is held. The buffer is then writing until the frame ends. A done frame keeps its buffer while CTRL.CUBE_HOLD is set, until CUBE_RELEASE. Clearing CUBE_HOLD releases every kept buffer. An aborted frame releases its buffer. The cube part and the back-end part of the frame's bank are latched for that buffer at the start, the back-end part with the list base of that buffer. The frame's number and generation are latched with them and go to ctg_cube with the writing state (``seq_cube_owner``), and ctg_cube writes a chirp only while the chirp's own frame writes its buffer. A dropped frame changes no entry, so its chirps are never written, whenever they arrive.

A buffer is held while it is writing, kept for software (``kept_q``) or held by the back end. With BACKEND.ENABLE set in the latched part, a done frame is queued instead of kept, and software's hold starts when its back end ends or is discarded. A frame done during an abort is kept or released at once. CUBE_RELEASE and CUBE_HOLD act on the software hold only, and an aborted frame is never kept.

Writing ends with the frame, so it relies on the end selection of ``ctg_seq_frames``. A done report wins over every other end in its cycle. A cancelled frame ends only once its cancel is registered and the front end has drained, and when a done frame or a dropped frame's record takes that cycle, it waits for the next cycle in which the front end is drained. We rely on ctg_cube to report a frame done only after its last front-end write response, one cycle before its front-end idle level can rise.

``ctg_seq_cube_checker`` is bound to ``ctg_seq`` in the full build. It checks every owner change of the interface against the event that allows it, and that each of these events makes its change:

* a done frame goes to the back end, or is kept or freed as CUBE_HOLD stands in the cycle of its last write response,
* a buffer that leaves the back end is kept or freed as CUBE_HOLD stands in the cycle of the release,
* DETECTIONS releases the buffer of the frame in LIST,
* an abort empties the queue in its first cycle and ends with no buffer in the back end,
* CUBE_RELEASE or CUBE_HOLD cleared frees a kept buffer,
* a frame takes only its own buffer, and only when it is not skipped.

The checker also holds each buffer's cube and back-end settings to those of the frame's generation at the take, unchanged until the next take. ``dv/formal/ctg_seq_cube.sby`` proves the owner rules, without the settings, on ``ctg_seq_abort``, ``ctg_seq_frames``, ``ctg_seq_cube`` and ``ctg_seq_backend`` together, with every other input free. It also proves that ``seq_cube_owner`` names the frame that took each buffer (number and generation parity) while that buffer is writing, and that its ``writing`` bit is the writing state.

Back end
--------

A frame that ends as done, with BACKEND.ENABLE set in its buffer's latched part, is queued in the cycle of its end. The queue has one entry per buffer and an order bit, so frames are taken in the order they were done. The entry keeps the frame facts of ``ctg_be_frame_t`` (BAD from its front-end writes) and the last-beat stamp of its buffer. A frame that becomes done during an abort is not queued and its buffer is released as at the end of a back end.

The back end takes the older entry when it is idle, no abort is in progress and CTRL.BACKEND_PAUSE is clear. It latches the buffer's back-end part into ``seq_be.cfg`` and the facts into ``seq_be.frame``, and pulses ``seq_dfft_start`` and ``seq_cfar_start`` together in the first cycle of DOPPLER. DOPPLER ends once ``dfft_seq_done`` and ``cfar_seq_done`` have both been seen and the write-back bit of ``cube_seq_write_idle`` is high. The write-back bit is read from the cycle after the done pulse arrives, because ctg_dfft may report done in the cycle its last record is taken. AOA starts with ``seq_aoa_start`` and ends with ``aoa_seq_done``. LIST starts with ``seq_out_start`` and ends with ``out_seq_done``. The inputs are registered, so each phase lasts at least two cycles.

``seq_be.frame.bad`` is set in the cycle after ctg_cube reports a write error of client 1 or 2 or a read error, taken from the unregistered report, while any phase runs. CFAR's count and overwrites are taken with its done pulse. At the end of LIST the report registers take DOPPLER_CYCLES, AOA_CYCLES, LIST_CYCLES (each counted from the entry into the phase), LATENCY_CYCLES, LIST_FRAME, LIST_COUNT and LIST_OVERWRITES, and one cycle later DETECTIONS is raised, with LIST_OVERFLOW when the overwrites are not zero. The buffer is then released, or kept while CUBE_HOLD is set.

LATENCY_CYCLES is the core cycle count at DETECTIONS minus the stamp of the frame's last beat. The stamp is taken in the cycle after a chirp's last sample enters the detection of ctg_ifm, when the descriptor its chirp opened with was the last of its frame, one stamp per buffer parity. The decision is registered first, so the stamp register holds the count of the cycle after, and the back end subtracts that cycle again when it starts the frame. The taps come from ctg_ifm's admission, because ctg_ifm takes a descriptor into its input register before the chirp opens.

ABORT raises ``seq_be_abort`` for the whole abort. Queued frames are discarded at once. The frame in progress is discarded once every back-end unit, the read path and the write-back and list clients of ctg_cube have been idle for three cycles, and the abort ends only after that. No DETECTIONS is raised and the report registers keep their values. Tables 2 and 3 are refused from the cycle DOPPLER is decided until it ends, and tables 4 to 7 from the cycle AOA is decided until it ends, in addition to the owners' busy levels.

Events
------

.. list-table::
   :header-rows: 1

   * - Error
     - Counted from
   * - CHIRP_OVERRUN
     - ``rfft_seq_overrun``
   * - FIFO_OVERFLOW
     - ``adc_seq_overflow`` (a chirp lost beats) and ``tmg_seq_event.fifo_overflow`` (a frame skipped chirps), two in one cycle count two
   * - FRAME_OVERRUN
     - ``tmg_seq_event.frame_overrun``
   * - FRAME_DROPPED
     - a dropped frame
   * - FRAME_ABORTED
     - a frame that ends as aborted
   * - AXI_ERROR
     - ``cube_seq_axi_error`` and the read-error report of ctg_cube (full), two in one cycle count two. A front-end error marks the frame of ``cube_seq_axi_error_buffer`` BAD, and any other marks the frame in the back end.
   * - LIST_OVERFLOW
     - a list written with a non-zero overwrite count (full), with DETECTIONS
   * - CONFIG_REFUSED
     - a refused APPLY and a refused table access, two in one cycle count two
   * - SYNC_TIMEOUT
     - ``tmg_seq_event.sync_timeout``

AXI_ERR_INFO is written by an AXI error that finds AXI_ERROR clear or being cleared in the same cycle. A write error and a read error of one cycle record the write error.

Inputs and loads
----------------

Every input that reached more than 32 flops in the same cycle is registered inside the unit or moved off the wide enables. The counts below are from the load counter of :doc:`../synthesis`, on the full build's sources, largest bit of each port. The last three rows were counted at commits 89e4be2 (before) and 3f7f309 (after). ``make loads LOADS_UNIT=ctg_seq`` builds the unit with its default FULL 0, and the full build takes ``LOADS_PARAMS="FULL 1"``.

.. list-table:: Inputs of ctg_seq with more than 32 loads, before and after
   :header-rows: 1

   * - Input
     - Loads before (direct, reach)
     - Loads after (direct, reach)
     - Change
   * - ``tmg_seq_event``
     - 106, 106
     - 1, 1
     - frame fields load a cycle after frame_start, from the registered event word
   * - ``rfft_seq_busy``, ``ifm_seq_busy``, the busy levels in ``be_seq``
     - 1, 139
     - 1, 9
     - the owner's direction, index and data registers load on any access aimed at it, and INDEX steps from the registered request
   * - ``rfft_seq_table_rvalid``, ``ifm_seq_table_rvalid``, the read answers in ``be_seq``
     - 1, 70
     - 1, 1
     - read answers registered at the port
   * - ``out_seq_chirp_done``, ``out_seq_chirp_drop`` (head build)
     - 2, 40
     - 1, 1
     - the chirp status register loads in every cycle, because it is read only with its registered pulse
   * - ``s_axil_wvalid``
     - 1, 38
     - 1, 2
     - the write data and strobe registers load whenever ``s_axil_wready`` is high
   * - ``ifm_seq_take_last`` (full build)
     - 1, 64
     - 1, 2
     - the stamp decision is registered per buffer parity before it enables a stamp
   * - ``cube_seq_frame_done`` (full build)
     - 33, 33
     - 1, 1
     - the frame number from ctg_cube loads in every cycle, because it is read only with the registered done

The frame number, generation, time and skip flag hold in ctg_tmg until the next frame start, so they are taken a cycle after frame_start, and the checker asserts that they do not change in that cycle. The frame records then see frame_start and frame_aborted a cycle later than before, in the same order as the events. The record counts the start from the cycle before, so ACQ_CYCLES is unchanged.

Counted again on commit 04e819e with both settings, no input of either build reaches more than 12 flops. The largest are ``s_axil_awvalid`` and ``s_axil_arvalid`` (12 each, the address registers of the slave) and the table busy levels (10 in the full build, 9 in the head build).

Reduced size
------------

ctg_seq is above 40,000 cells in both builds, and two thirds of the full build's cells are the shadow set with its banks. The table gives ``make synth-unit SYNTH_UNIT=ctg_seq`` at the shipped size and with PROFILE_BLOCKS, SLOT_BLOCKS and OFFSET_WORDS at 2 (for example ``SYNTH_PARAMS="FULL 1 PROFILE_BLOCKS 2 SLOT_BLOCKS 2 OFFSET_WORDS 2"``). Timing is OpenSTA on the synthesized netlist with ideal clocks, before placement. No placement was run at either size.

.. list-table:: ctg_seq synthesized alone
   :header-rows: 1

   * - Build
     - Blocks kept
     - Cells
     - Area (um\ :sup:`2`)
     - WC setup, core_clk (ps)
     - BC hold, core_clk (ps)
     - Commit
   * - FULL 1
     - 4, 12, 16 (shipped)
     - 51,988
     - 7,805
     - +1,359.5
     - +28.3
     - 3f7f309
   * - FULL 1
     - 2, 2, 2
     - 32,293
     - 4,658
     - +1,430.8
     - +30.8
     - 27da188
   * - FULL 0
     - 4, 12, 16 (shipped)
     - 43,290
     - 6,172
     - +1,375.2
     - +30.8
     - 27da188
   * - FULL 0
     - 2, 2, 2
     - 22,252
     - 3,018
     - +1,322.9
     - +28.3
     - 27da188

The split by submodule comes from one run of ``syn/run.sh synth`` at FULL 1 and the shipped size with every submodule kept as a module (``SYNTH_KEEP_MODULES``), on the RTL of commit 3f7f309. Keeping the modules blocks optimization across them, so the total is 59,500 cells rather than 51,988.

.. list-table:: Cells per submodule, FULL 1, shipped size, submodules kept
   :header-rows: 1

   * - Submodule
     - Cells
     - Area (um\ :sup:`2`)
   * - ``ctg_seq_shadow``
     - 34,559
     - 4,966
   * - ``ctg_seq_backend``
     - 5,083
     - 743
   * - ``ctg_seq_frames``
     - 4,023
     - 589
   * - ``ctg_seq_cube``
     - 3,986
     - 540
   * - ``ctg_seq_regmap``
     - 1,853
     - 189
   * - ``ctg_seq_events``
     - 1,313
     - 175
   * - ``ctg_seq_table``
     - 1,268
     - 198
   * - ``ctg_seq_axil``
     - 638
     - 99
   * - ``ctg_seq_commit``
     - 470
     - 58
   * - ``ctg_seq_abort``
     - 63
     - 10
   * - top level of ctg_seq
     - 6,244
     - 716

What other units must do
------------------------

* ctg_tmg answers every toggle of ``seq_tmg_abort_toggle`` with ``tmg_seq_abort_done``. It drops a received but not yet adopted configuration on an abort, and ``tmg_seq_engine_gen`` and ``tmg_seq_configured`` are settled when ``tmg_seq_abort_done`` arrives.
* ctg_tmg sends ``tmg_seq_adopt`` and ``tmg_seq_abort_done`` through synchronizers of the same latency, so an adopt launched before an abort answer never arrives after it.
* ctg_tmg holds the frame number, generation, time and skip flag in the cycle after frame_start.
* The toggles from ctg_seq are reset by ``core_rst_n`` only. The receiver takes their value at its own reset release as the reference.
* ``adc_rst_n`` at ctg_seq is the output of the ADC-domain reset synchronizer, so the core sees the release only once the ADC logic runs.
* Every unit reports a chirp's drop or delivery no later than the cycle its idle level rises.
* In the full build ctg_cube reports every chirp of a dropped frame with ``cube_seq_chirp_drop``. ctg_out and ctg_cube never raise done and drop in the same cycle.
* ctg_dfft raises ``dfft_seq_done`` no earlier than the cycle its last write-back record is taken by ctg_cube, and ctg_cfar keeps ``cfar_out_count`` and ``cfar_out_overwrites`` steady from ``cfar_seq_done`` to the next start.
* Every back-end unit answers ``seq_be_abort`` by raising its idle level within a bounded time and keeping it up while nothing of its own is in flight, because the abort ends only after all of them have been idle together for three cycles.
* ctg_aoa answers ``seq_aoa_start`` with ``aoa_seq_done`` also when AOA_CTRL.ENABLE is clear, and ctg_out raises ``out_seq_done`` only for the header's own response.
