ctg_bfp
=======

ctg_bfp turns the range bins of each chirp into block-floating-point records. It sits between ctg_rfft and the output unit, which is ctg_out in the head build and ctg_cube in the full build. The encoder and decoder are separate modules, so the Doppler and angle units can use them on their own.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ctg_bfp``
     - unit top and record builder, with one encoder and two-entry buffers (``ctg_skid_buffer``) for chirp statuses and records
   * - ``ctg_bfp_encoder``
     - one group (16 lanes of one bin) per cycle to 32 mantissa bytes and a 4-bit exponent, two pipeline stages
   * - ``ctg_bfp_decoder``
     - one group per cycle from mantissa bytes and exponent back to 16-bit values, one pipeline stage

Everything runs on ``core_clk``. The arithmetic is the one in the Block floating point section of :doc:`../datapath`.

Ports
-----

.. list-table:: ctg_bfp
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and synchronized core reset
   * - ``seq_fe_flush``
     - in
     - 1
     - front-end flush level, not acted on (see Flush and abort)
   * - ``rfft_bfp_chirp_valid``, ``rfft_bfp_chirp_ready``
     - in, out
     - 1
     - chirp status handshake, taken only between chirps
   * - ``rfft_bfp_chirp``
     - in
     - ``ctg_chirp_t``
     - status of the next chirp
   * - ``rfft_bfp_bin_valid``, ``rfft_bfp_bin_ready``
     - in, out
     - 1
     - range bin handshake
   * - ``rfft_bfp_bin``
     - in
     - ``ctg_bin_t``
     - R bins per chirp in bin order, first and last flags
   * - ``bfp_out_chirp_valid``, ``bfp_out_chirp_ready``
     - out, in
     - 1
     - chirp status handshake toward the output unit
   * - ``bfp_out_chirp``
     - out
     - ``ctg_chirp_t``
     - the status as received
   * - ``bfp_out_record_valid``, ``bfp_out_record_ready``
     - out, in
     - 1
     - record handshake
   * - ``bfp_out_record``
     - out
     - ``ctg_record_t``
     - record bytes (byte 0 at bits [7:0]), exponent byte, pair index from 0, first and last flags
   * - ``bfp_seq_idle``
     - out
     - 1
     - no chirp is held between the status input and the last record output

.. list-table:: ctg_bfp_encoder and ctg_bfp_decoder
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and synchronized core reset
   * - ``in_valid``, ``in_ready``, ``out_valid``, ``out_ready``
     - 
     - 1
     - valid/ready handshakes. A stage loads when it is empty or its group moves on, so a group is accepted every cycle unless ``out_ready`` holds the output.
   * - ``in_i``, ``in_q`` (encoder), ``out_i``, ``out_q`` (decoder)
     - 
     - 16 x 16
     - lane *r* at bits [16 *r* + 15 : 16 *r*], as in ``ctg_bin_t``
   * - ``out_mantissa`` (encoder), ``in_mantissa`` (decoder)
     - 
     - 32 x 8
     - byte 2 *r* is the I mantissa and byte 2 *r* + 1 the Q mantissa of lane *r*, the record byte order
   * - ``out_exponent`` (encoder), ``in_exponent`` (decoder)
     - 
     - 4
     - group exponent
   * - ``in_tag``, ``out_tag``
     - 
     - ``TAG_W`` (parameter, default 1)
     - caller's sideband, carried with the group

Encoder
-------

The encoder has two stages. The first finds the group exponent and the second rounds and saturates.

For each value v we compute an 8-bit mask whose bit e is set when round(v, e) falls outside -128 to 127. Bit 0 tests v against -128 and 127 directly. For e from 1 to 7 the test uses the identity that round(v, e) is in range exactly when v >>> (e - 1) is in -257 to 254, so each bit is a compare of wired bits against two constants and no adder is needed. The masks are thermometer codes, because a value that fits at e also fits at e + 1. The group maximum is therefore the bitwise OR of the 32 masks, and E is the index of the highest set bit plus one (0 for an empty mask). A group whose values need more than 7 gets E = 8, which covers the case where nothing fits.

The second stage computes round(v, E) as (((2 v) >>> E) + 1) >>> 1 on 17 bits. This equals (v + 2\ :sup:`E-1`) >> E for E >= 1 and v for E = 0, so the formula has no special case. The result is then saturated to 8 bits. Saturation is reached only for E = 8 and v >= 32,640.

A group accepted in cycle *t* is presented on ``out_valid`` in cycle *t* + 2.

Decoder
-------

The decoder sign-extends each mantissa to 16 bits and shifts it left by E. The encoder never writes an exponent above 8. An exponent of 9 to 15, which can only come from a corrupted record, is decoded as 8 so that the result still fits in 16 bits. A group accepted in cycle *t* is presented in cycle *t* + 1.

Record builder
--------------

Bins are encoded one per cycle. The encoder's input stage loads whenever it can take a group, so ``rfft_bfp_bin_valid`` reaches only its valid flop. The even group of each pair waits in its own register, and the odd group completes the record in one of two output entries of a ``ctg_skid_buffer``, written and read in turn by two pointers. The encoder is stalled only while the entry to be written is still full and the next group is odd, which the entry flags tell a cycle ahead, so ``bfp_out_record_ready`` moves only the buffer's state and the chirp state and never reaches the encoder. The buffer keeps its state once per 72 data bits, eight groups for the 531-bit record. Records can leave back to back under back-pressure and one record per two cycles leaves at full input rate. A record is presented three cycles after its odd bin is accepted.

The pair index counts records from the first flag, so it runs 0 to R / 2 - 1 within a chirp. The record takes its first flag from the even bin and its last flag from the odd bin.

Chirp statuses and records are kept in one order at both ends:

* A chirp status is accepted only after the previous chirp's last bin, and the chirp's bins only after its status. ctg_rfft must therefore keep its bin channel independent of the status channel.
* The status goes into a two-entry ``ctg_skid_buffer``, whose free entry loads in every cycle, so ``rfft_bfp_chirp_valid`` reaches only its flags and ``bfp_out_chirp_ready`` only its flags, its read pointer and the chirp state. It is offered downstream only after the previous chirp's last record has been taken, and the chirp's records are offered only after its status has been taken.

``bfp_seq_idle`` is high when no status is waiting in the buffer and no chirp is open at either end. No bin can then be in the encoder or the output entries.

Input loads
-----------

The loads of every input come from ``make loads LOADS_UNIT=ctg_bfp``, the load counter of :doc:`../synthesis`, which gives the direct loads of the largest bit of each port and the flop and macro pins it reaches in the same cycle. On commit 04e819e no input reaches more than 25 pins. The next largest are ``bfp_out_chirp_ready`` and ``rfft_bfp_chirp_valid`` (11 each), and the bin data bits have up to 19 direct loads in the encoder's exponent stage. One input changed with the record buffer's wider groups (574d9cb), and the counts before are from its parent, commit 3bd1586:

.. list-table::
   :header-rows: 1

   * - Input
     - Before (direct, reach)
     - After (direct, reach)
     - Change
   * - ``bfp_out_record_ready``
     - 2, 37
     - 2, 25
     - the record buffer keeps its state once per 72 data bits instead of 48 (574d9cb)

Flush and abort
---------------

ctg_bfp never drops anything. It completes every chirp whose status it has taken, also while ``seq_fe_flush`` is high, and it relies on ctg_rfft never stopping a chirp in the middle of its bins. A chirp that is inside ctg_bfp when an abort begins is therefore delivered whole to the output unit. There it is discarded and reported with ``out_seq_chirp_drop`` (head) or ``cube_seq_chirp_drop`` (full), so every chirp is still reported exactly once. ``bfp_seq_idle`` stays low until such a chirp has left, which keeps the flush high until the output unit has taken it.

A core reset clears the unit. Valid outputs are low during the reset and in the first cycle after it, and no chirp survives.

Assertions
----------

``ctg_bfp_checker`` is bound to ctg_bfp in ``rtl/sva/ctg_bfp_checker.sv``. It checks:

* the valid/ready rules on all four channels (``ctg_handshake_checker``);
* a status is taken only between chirps, bins only inside one, the first flag is on the first bin and every chirp has an even number of bins;
* downstream, a status only after the previous chirp's last record, records only after their status, pair indices counting from 0 with the first flag on pair 0, and group exponents of at most 8;
* ``bfp_seq_idle`` only with the encoder, the even register and the output entries empty.

Both buffers carry ``ctg_skid_buffer_checker``, which compares the entries with a reference queue, asserts that an entry once presented stays until it is taken and that the producer is stalled only with both entries full.

Unit test
---------

``make -C dv/unit/bfp test`` builds a Verilator testbench of the encoder and decoder side by side and checks every output against a reference written in the test from :doc:`../datapath`. The stimulus holds all-zero groups, every value next to each exponent boundary (alone in every position, filling a group, and among small values), -32,768 and 32,767, halfway rounding points at every exponent and 20,000 random groups at random scales. The decoder sees every mantissa at every exponent code 0 to 15, and the encoder's output for random groups. Each set runs at full rate and with random gaps and back-pressure, and the encoder run is repeated with a reset in mid-traffic. The handshake checker is bound to both outputs. The test ends with the line ``N passed, N failed`` and exits non-zero on a failure. With seed 1 it reports 53,190 passed and 0 failed.
