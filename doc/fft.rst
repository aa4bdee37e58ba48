oui_fft
=======

``oui_fft`` turns the derotated sample stream into tones. The guard interval is removed by the
window descriptors that ``oui_ctl`` sends ahead of each symbol. The four antennas of each window
are transformed in one 128-point single-delay-feedback (SDF) pipeline, and the result is scaled
by a block exponent chosen from the window's input energy. The tones leave in two ways, as a
stream of tone beats to ``oui_chest`` and ``oui_trk`` and through a one-symbol tone buffer that
``oui_det`` reads in natural bin order.

The pipeline is the radix-2² SDF form, time-shared by the four antennas through dataflow
scheduling as in *A MIMO OFDM Digital Baseband Receiver Design and FFT Processor Hardware
Implementation for IEEE 802.16 WMAN*, section 6.4.1 (Concept of Dataflow Scheduling), which
also sets the 44 dB SQNR bar in section 6.5.1. The antennas are interleaved value by value, so
every delay line holds all four antennas and one butterfly per stage serves them all. The bins
leave in bit-reversed order and the reorder is folded into the write address of the tone
buffer, as in the 4x4 MIMO-OFDM 802.11n 600 Mbps transceiver paper, section III.B (Single Mode
128-Point Bit-reversed IFFT/FFT), which also places a 64-tone symbol in the outer 32+32 bins.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - Clock and synchronous active-low reset
   * - ``i_rot_valid``
     - in
     - 1
     - Derotated sample set, at most one every ten cycles
   * - ``i_rot_data``
     - in
     - ``smp_set_t``
     - Four antennas of 12-bit I and Q
   * - ``i_rot_idx``
     - in
     - 16
     - Sample index of the set, wrapping, consecutive from set to set
   * - ``i_desc_valid``, ``o_desc_ready``
     - in, out
     - 1, 1
     - Window descriptor handshake
   * - ``i_desc``
     - in
     - ``sym_desc_t``
     - Window descriptor (``win`` and ``kind`` are used, every field travels on)
   * - ``o_tone_valid``
     - out
     - 1
     - One-cycle strobe of a tone beat
   * - ``o_tone``
     - out
     - ``tone_beat_t``
     - Tone beat: descriptor, exponent, bin, first, last, four antennas
   * - ``o_flush_valid``
     - out
     - 1
     - One-cycle pulse when the flush of a symbol begins
   * - ``o_flush_desc``
     - out
     - ``sym_desc_t``
     - Descriptor of that symbol, held until the next pulse
   * - ``o_tb_sym_valid``
     - out
     - 1
     - The tone buffer holds a complete accepted symbol
   * - ``o_tb_sym_desc``, ``o_tb_sym_expo``
     - out
     - ``sym_desc_t``, 4
     - Descriptor and exponent of that symbol
   * - ``i_tb_release``
     - in
     - 1
     - One-cycle pulse, the reader is done with the symbol
   * - ``i_tb_rd_en``, ``i_tb_rd_bin``
     - in
     - 1, 7
     - Tone buffer read request and bin
   * - ``o_tb_rd_data``
     - out
     - ``tone_word_t``
     - Four antennas of the bin, two cycles after the request
   * - ``o_tb_drop``
     - out
     - 1
     - One-cycle pulse when a header or data symbol is dropped from the tone buffer
   * - ``o_tb_hold``
     - out
     - ``bank_hold_t``
     - Valid, QR bank and packet tag of the accepted symbol in the tone buffer

Every output is driven from a register.

Windows
-------

Input FIFO
~~~~~~~~~~

Every set that arrives on ``i_rot_valid`` is written to an input FIFO of 64 sets, held in
1R1W RAM through ``oui_ram_1r1w`` (64 words of 96 bits, 6,144 bits). A set is stored as it
arrives and carries the index ``i_rot_idx``. The FIFO always keeps the newest sets. When a set
arrives while the FIFO holds 64, the oldest set is discarded first. While no window is queued
the FIFO therefore holds the 64 newest sets, which is the look-back that fine timing needs.
You can send a descriptor whose window starts up to 62 sets before the newest set held in the
cycle it is accepted, provided no other window is queued or being read at that time. A window
whose flush is running does not count, so the descriptor of the first data symbol can arrive a
few samples after its window start while the last training symbol is flushed.

Descriptors
~~~~~~~~~~~

Descriptors are taken on ``i_desc_valid`` and ``o_desc_ready`` into a queue of two. The
descriptor at the head of the queue is the current window, and ``o_desc_ready`` is high while
the queue holds fewer than two. It is low in reset and in the first cycle after reset. You may
withdraw a descriptor that waits for ``o_desc_ready`` (for example at a packet abort), but you
must not change it while ``i_desc_valid`` stays high. The window of a descriptor is the 128
sets with indices ``win`` to ``win + 127`` (modulo 2^16).

Sets are compared with ``win`` by the 16-bit wrapping difference ``d = (idx - win) mod 2^16``
read as a signed number. While a window is current, a set at the head of the FIFO with
``d < 0`` is older than the window and is discarded, one set per cycle. This removes the guard
interval and any samples between windows. A set with ``d >= 0`` is read into the pipeline. The
window is complete when 128 sets have been read, and the next descriptor in the queue becomes
current.

No set is read while a flush runs, so when a window starts right after the previous one (as
the two long symbols do) about 52 sets collect in the FIFO before reading resumes.

Windows must not overlap and their start sample must still be held when they become current.
If either rule is broken the window begins at the oldest set held and its tones are not the
transform of ``win`` to ``win + 127``. This never happens within the budgets of a packet, and
the assertions ``a_fifo_no_overflow`` and ``a_window_start`` fail in simulation if it does.

Transform
---------

Scheduling and flush
~~~~~~~~~~~~~~~~~~~~

The pipeline takes one value per push. A window is pushed set by set, antenna 0 to 3 of a set
in four consecutive cycles. Sets are read from the FIFO as fast as one set every four cycles,
so a backlog drains at one value per cycle. A frame is the 512 values of one window, in the
order ``4n + a`` for sample ``n`` (0 to 127) of the window and antenna ``a``.

In the cycle after the last value of a window, the pipeline starts a flush frame of 512 zero
values at one value per cycle. The flush pushes the window's results out, so every tone of a
symbol leaves after the symbol's last input. ``o_flush_valid`` is high for one cycle, in the
cycle of the first flush value, with the window's descriptor on ``o_flush_desc``. No window
value is pushed while a flush runs. Real and flush frames therefore alternate, and frames of
the pipeline are counted from reset with the first one a real frame.

Stages
~~~~~~

The arithmetic is given here as a decimation-in-frequency transform on an array, which is what
the pipeline computes. For each antenna, let ``A[q]`` (``q`` = 0 to 127) hold complex integers,
initially ``A[n] = x[n]``, the 12-bit I and Q of window sample ``n``. Seven butterfly stages
``s = 1..7`` follow, each with half size ``h = 2^(7-s)``. For every ``q`` with bit ``7-s`` of
``q`` clear (so ``q`` and ``q+h`` are a pair):

.. code-block:: text

   u = A[q]
   v = A[q + h]
   if s is even and bit (8-s) of q is set:  v = -j v,  that is (re, im) = (v.im, -v.re)
   A[q]     = u + v
   A[q + h] = u - v

After stages 2, 4 and 6 every element is multiplied by a twiddle. For stage ``s`` let
``M = 2^(9-s)`` (128, 32, 8), ``r = q mod M``, ``k1`` = bit ``log2(M)-1`` of ``r``, ``k2`` =
bit ``log2(M)-2`` of ``r`` and ``n3 = r mod (M/4)``. The twiddle index is
``e = n3 (k1 + 2 k2) (128 / M)``, which is 0 to 93, and

.. code-block:: text

   p.re = A.re T[e].re - A.im T[e].im
   p.im = A.re T[e].im + A.im T[e].re
   A.re = sat_Ws((p.re + 2^13) >> 14)
   A.im = sat_Ws((p.im + 2^13) >> 14)

where ``>>`` is the arithmetic shift right and ``sat_W`` clamps to ``-2^(W-1)`` to
``2^(W-1) - 1``. The products and sums are exact (32 to 36 bits). After stage 7,
``A[q] = X[bitrev7(q)]`` up to the rounding of the twiddle products, where ``bitrev7``
reverses the seven bits of ``q``.

.. list-table::
   :header-rows: 1

   * - Level
     - Width of I and Q (signed bits)
     - Delay line per antenna
     - Storage (4 antennas)
   * - Input ``x``
     - 12
     - 
     - 
   * - After stage ``s`` (1 to 7)
     - ``13 + s``
     - 
     - 
   * - Stage 1
     - 
     - 64 values of 14 bits
     - 1R1W RAM, 64 words of 112 bits
   * - Stages 2 to 7
     - 
     - 32, 16, 8, 4, 2, 1 values of ``13 + s`` bits
     - Flops, 3,840 bits in stage 2

Every element at level ``s`` satisfies ``|re|, |im| <= |A| <= 2^s 2048 sqrt(2) < 2^(12+s)``,
so the widths hold every value of a 12-bit input without saturation and the additions never
wrap. The clamp after the twiddle products is kept as a guard and never acts on a 12-bit
input.

Twiddles
~~~~~~~~

``T[e] = (round(2^14 cos(2 pi e / 128)), round(-2^14 sin(2 pi e / 128)))``, rounded to the
nearest integer (no value falls on a tie), 16-bit signed. The trivial twiddles are exact, with
``T[0] = (16384, 0)`` and ``T[32] = (0, -16384)``. The RTL keeps the quarter table
``e`` = 0 to 31 in ``rtl/fft/oui_fft_twiddle_pkg.sv``, generated by ``scripts/gen_twiddle.py``,
and builds the other quarters by the exact rotations
``T[e + 32] = (T[e].im, -T[e].re)``.

Block exponent
--------------

The exponent of a symbol is set from the energy of its window,

.. code-block:: text

   E = sum over the 128 samples and 4 antennas of (re^2 + im^2)

an unsigned integer of up to 33 bits, and is the number of thresholds 2^26, 2^28, 2^30 and
2^32 that ``E`` reaches or exceeds, so ``expo`` is 0 to 4. The mean of ``|X[k]|^2`` over bins
and antennas is ``E / 4``, so the rule keeps the mean tone power below 2^24 (a tone magnitude of
4,096 rms) and above 2^22 whenever ``expo > 0``. The exponent is common to the four antennas,
is final four cycles after the last value of the window is pushed and is in place before the
first tone of the symbol is scaled.

Tones
-----

Tone word
~~~~~~~~~

Each element of the final array, I and Q separately, becomes a tone word by

.. code-block:: text

   t = A                          if expo = 0
   t = (A + 2^(expo-1)) >> expo   if expo > 0
   tone = clamp(t, -32767, 32767)

so ``tone * 2^expo`` approximates ``X[k] = sum_n x[n] exp(-j 2 pi n k / 128)`` of the 12-bit
integer window samples. Because the clamp is symmetric, a tone can be negated without
overflow. Saturation is possible only at ``expo < 4``, when the energy of a window is
concentrated in a few bins (a single tone of amplitude 300, for example). The tones of a
20 MHz packet are in the outer bins 0 to 31 and 96 to 127, and the middle 64 bins carry only
noise.

Tone beats
~~~~~~~~~~

The ``q``-th beat of a symbol (``q`` = 0 to 127) carries bin ``bitrev7(q)`` for all four
antennas, antenna ``a`` in ``data[a]``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``desc``
     - The window's descriptor
   * - ``expo``
     - The symbol's exponent
   * - ``bin``
     - ``bitrev7(q)``, so the beats carry bins 0, 64, 32, 96, 16, ...
   * - ``first``, ``last``
     - Set on ``q = 0`` (bin 0) and ``q = 127`` (bin 127)
   * - ``data``
     - ``tone_word_t``, the four antennas of the bin

Every symbol, training symbols included, sends its 128 beats. The beats leave one every four
cycles. Beat ``q`` is on ``o_tone`` in cycle ``F + LAT + 4q``, where ``F`` is the cycle of the
symbol's ``o_flush_valid`` and ``LAT`` is given under Timing.

Tone buffer
-----------

The tone buffer holds one symbol, 128 bins with one ``tone_word_t`` (128 bits) per bin, in
1R1W RAM through ``oui_ram_1r1w``. A beat is written at address ``bin`` in the cycle it is on
``o_tone``, so the bit-reversed stream lands in natural order and ``oui_det`` reads bins in
any order with no reorder stage. Only header and data symbols (``SYM_HDR``, ``SYM_DATA``) enter
the buffer. Training symbols (``SYM_LTF``, ``SYM_MTF``) feed the tone stream only.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves on
   * - Empty
     - No symbol held
     - First beat of a header or data symbol, to Filling
   * - Filling
     - Beats of the accepted symbol are written
     - Its last beat, to Full
   * - Full
     - The complete symbol waits for its reader
     - ``i_tb_release``, to Empty

A header or data symbol is accepted when its first beat is on ``o_tone`` and the buffer is
empty in that cycle. A release in cycle ``t`` empties the buffer from cycle ``t + 1``. If the
buffer is not empty, the whole symbol is dropped. None of its beats is written, but it still
goes out on the tone stream, and ``o_tb_drop`` is high for one cycle, the cycle after its first
beat. An unread tone is never overwritten.

``o_tb_sym_valid`` is high in the Full state, from the cycle after the last beat of the
accepted symbol until the cycle after ``i_tb_release``, and ``o_tb_sym_desc`` and
``o_tb_sym_expo`` hold that symbol's descriptor and exponent. ``i_tb_release`` must come only
in the Full state. Elsewhere it is ignored and flagged by an assertion. ``o_tb_hold`` is valid
in the Filling and Full states and then carries the held descriptor's ``qr_bank`` and packet
tag.

A read with ``i_tb_rd_en`` high in cycle ``t`` returns bin ``i_tb_rd_bin`` on
``o_tb_rd_data`` in cycle ``t + 2``, and the data stay until the next read returns. The RAM
word is taken at the end of cycle ``t``, and the earliest write of a new symbol comes in the
cycle after the release. A read requested in the cycle of the release or before therefore
returns the released symbol's data, so you can release right after the last read request.
Reads are meant for the Full state. In other states they return whatever the RAM holds.

Timing
------

The bit-exact model needs no cycle timing, because within a window the tones depend only on
samples. The figures below are in cycles and hold for the RTL as built.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Last set of a window on ``i_rot_valid``, FIFO otherwise empty
     - ``t``
   * - ``o_flush_valid``
     - ``t + 8``
   * - Beat ``q`` on ``o_tone``
     - ``F + LAT + 4q`` with ``F`` the flush cycle
   * - Last beat (``q = 127``)
     - ``F + LAT + 508``
   * - ``o_tb_sym_valid`` rises
     - one cycle after the last beat

``LAT`` is 23. When sets are still waiting in the FIFO as the last set of a window arrives,
that set is read later, at one set every four cycles behind the backlog, and the flush follows
it by the same margin.

Implementation
--------------

The unit is split as below (file list ``rtl/fft/fft.f``). Every pipeline stage holds at most
one adder or multiplier wider than 16 bits, and every RAM word is registered before it is used.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Cycles
   * - ``oui_fft_in``
     - Input FIFO, descriptor queue, window reads, set shifter, flush counter
     - 
   * - ``oui_fft_expo``
     - Squares, their sum, the energy accumulator and the threshold count
     - 4
   * - ``oui_fft_bf_ram``
     - Stage 1, delay line in RAM, one delay word of four antennas per set, read a set ahead
     - 1
   * - ``oui_fft_bf``
     - Stages 2 to 7, delay lines in flops (shift registers), ``-j`` on even stages
     - 1 each
   * - ``oui_fft_twiddle``
     - Twiddle lookup, the complex product, then rounding and clamp. After stage 2 the product
       is ``oui_cmul`` (two cycles). After stages 4 and 6 the level is wider than 16 bits, so
       it is split at bit 16, the partial products are added in the next stage and the product
       takes three cycles
     - 4 after stage 2, 5 after stages 4 and 6
   * - ``oui_fft_out``
     - Rounding add, shift and clamp, gathering four antennas into a beat
     - 3
   * - ``oui_fft_tbuf``
     - Tone buffer RAM, its state and the read register
     - 

From the last window value (antenna 3 of set 127, pushed in cycle ``F - 1``) to beat 0 the
path is 1 + 6 + 14 + 3 = 24 cycles, which gives ``LAT = 23`` after ``F``.

Reset
-----

Reset empties the FIFO, the descriptor queue and the tone buffer, and returns the pipeline to
the start of a real frame. Delay-line and RAM contents are not reset and never reach a valid
beat, because only the results of real frames are sent. The RAMs are neither written nor read
while ``i_rst_n`` is low, whatever the state before reset. No descriptor is accepted during
reset (``o_desc_ready`` is low), and sets on ``i_rot_valid`` are ignored.

The old words of the delay lines reach only the flush frame ahead of the first window. In a
netlist simulated from X, the mapped multiplexer of the sum, the difference and the raw value
lets unknown old bits into the words stored for the first window, and the tones of the first
symbol were unknown in ``make gate-replay-x``. This is pessimism of the cell models, and
``make gate-replay`` therefore starts every flop and register-file word at a random 0 or 1
(``doc/synthesis.rst``).

Every register that holds a descriptor, a bank, a tag, a bin or a first or last mark is reset
as well, although the RTL loads each before a valid bit lets it out. The downstream units
decode these fields in every cycle and mask them only with the valid bit, which a netlist that
starts from X does not always do. The tone buffer hold is one such case. It copies the bank and
tag of ``desc_r`` in every idle cycle, so without the reset ``o_tb_hold`` would carry an unknown
bank and tag from reset to the first symbol.

.. list-table::
   :header-rows: 1
   :widths: 32 18 10 40

   * - Register
     - Module
     - Flops
     - Reason
   * - ``desc_queue_r``, ``done_desc_r``
     - ``oui_fft_in``
     - 210
     - The head window is compared with the head index in every cycle, and the finished
       descriptor feeds the flush
   * - ``flush_desc_r``
     - ``oui_fft_in``
     - 70
     - Descriptor of ``o_flush_desc``
   * - ``desc_r``
     - ``oui_fft_out``
     - 70
     - Descriptor of the beats of a symbol
   * - ``tone_r`` except ``data``
     - ``oui_fft_out``
     - 83
     - Descriptor, exponent, bin and marks of the beat on the tone stream
   * - ``write_address_r``
     - ``oui_fft_bf_ram``
     - 6
     - Delay RAM write address
   * - ``desc_r``
     - ``oui_fft_tbuf``
     - 70
     - Descriptor of the held symbol, whose bank and tag reach ``o_tb_hold``

The FIFO set ``set_r``, the pushed value, the butterfly and twiddle stages, the squares of the
exponent and the read word of the tone buffer are data behind valid bits and are not reset.
The tone buffer keeps its exponent ``exponent_r`` in its own register without reset. It is
read only with ``o_tb_sym_valid`` and only scales the data. If you add a register that carries
a descriptor or a mark of the tone stream, give it a reset too. A register that loads the whole
beat whenever the beat is valid can be an ``oui_tone_beat_register``, as in ``oui_chest`` and
``oui_trk``. ``tone_r`` keeps its own process, because ``oui_fft_out`` fills it one antenna at a
time and sets its valid bit only with the last antenna.

Assertions
----------

The assertions are compiled in simulation only (outside ``SYNTHESIS``).

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_fifo_no_overflow``
     - A set that a queued window still needs is never discarded by a full FIFO
   * - ``a_window_start``
     - The first set read for a window has index ``win``
   * - ``a_index_step``
     - ``i_rot_idx`` advances by one from set to set
   * - ``a_desc_stable``
     - A descriptor waiting for ``o_desc_ready`` is withdrawn or held unchanged
   * - ``a_flush_rate``
     - A flush pushes one value in every cycle
   * - ``a_flush_alone``
     - No window value is pushed during a flush
   * - ``a_prefetch``
     - The stage-1 delay word of a set is in its register when the set starts
   * - ``a_twiddle_quadrant``
     - Twiddle indices stay below 96, in the first three quadrants of the table
   * - ``a_energy_gap``
     - The energy of one window is complete before the next window's first value
   * - ``a_exponent_ready``
     - The exponent of a symbol is final before its first tone is scaled
   * - ``a_exponent_hold``
     - The exponent does not change while a symbol is scaled
   * - ``a_desc_ready``
     - The descriptor of a symbol is in place before its first beat
   * - ``a_tb_no_overwrite``
     - The tone buffer is written only at an accepted first beat in the Empty state and in the
       Filling state, so no unread tone is overwritten
   * - ``a_tb_fill_order``
     - A first beat never arrives while the buffer is Filling
   * - ``a_tb_release``
     - ``i_tb_release`` comes only in the Full state

The cover property ``c_tone_while_read`` records a first beat of a header or data symbol that
arrives in the Full state after the reader has started reading the held symbol, which drops
the new symbol. It is counted only in a testbench built with Verilator's
``--coverage-user``.

Measured results
----------------

The unit testbench (``make test-unit-fft``) compares every tone word and every exponent with a
model written from this document, and measures the SQNR of ``tone * 2^expo`` against a
double-precision DFT of the same 12-bit window samples. The input is a 64-QAM OFDM symbol per
antenna (114 used tones, and 56 for 20 MHz symbols), scaled so that the rms magnitude of the
complex samples is ``2048 * 10^(L/20)`` at level ``L`` dBFS, then rounded and clipped to 12
bits.

The table gives the results of ``make test-unit-fft``, scenario ``levels``, with six symbols
per level, of which four are 40 MHz and two are 20 MHz symbols. The target fails if any level
falls below the required 44 dB.

.. list-table::
   :header-rows: 1

   * - Input rms (dBFS)
     - Exponent
     - SQNR (dB)
   * - -3
     - 2
     - 74.9
   * - -6
     - 2
     - 72.4
   * - -9
     - 1 or 2
     - 69.9
   * - -12
     - 1
     - 67.9
   * - -18
     - 0
     - 62.5
   * - -24
     - 0
     - 56.6
   * - -30
     - 0
     - 50.5

The lower levels come from the scenario ``sweep`` of the same target, run with seed 2, with six
40 MHz symbols per level from -30 to -42 dBFS. The target fails if a level from -36 dBFS up
falls below 44 dB. The levels below -36 dBFS are printed without a pass mark, because the FFT
does not reach 44 dB there. Run by hand over seeds 1 to 60
(``build/unit-fft/Vtb_fft_top sweep <seed>``), the SQNR at -36 dBFS lies between 44.3 and
44.7 dB, so the margin at the low end of the range is under 1 dB.

.. list-table::
   :header-rows: 1

   * - Input rms (dBFS)
     - SQNR (dB), scenario ``sweep``
   * - -33
     - 47.5
   * - -36
     - 44.6
   * - -39
     - 41.5
   * - -42
     - 38.6

The 44 dB figure is therefore claimed for windows whose complex samples have an rms magnitude
of at least 33 (about -36 dBFS on this scale), and the SQNR falls by about 1 dB per dB below
that. At such levels the rounding after the twiddle products, which keeps integer precision,
weighs more against the signal. At -36 dBFS the 12-bit input itself carries only about 38 dB
of quantization SNR.
