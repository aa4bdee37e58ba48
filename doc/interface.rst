Ouidah-RX interface
===================

Ouidah-RX runs on one 400 MHz clock with one synchronous active-low reset. You give it four
antennas of 12-bit I/Q samples at 40 Msps and it gives you six 6-bit LLRs per tone and stream
on an AXI4-Stream port. For every packet you must also return the decoded header on the
header-return port. The arithmetic of each unit is given in its own document
(``doc/sync.rst`` to ``doc/ctl.rst``), and these documents together with this one define the
reference model.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - 400 MHz clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_smp_valid``
     - in
     - 1
     - Sample strobe, one cycle wide, at most once every ten cycles
   * - ``i_smp_data``
     - in
     - 4 x 24
     - Antenna ``a`` in ``i_smp_data[a]``, I in bits 23:12, Q in bits 11:0, two's complement
   * - ``o_gain_lock``
     - out
     - 1
     - High from detection to the end or abort of the packet, for the AGC. It is the gain lock
       of ``oui_sync`` (``doc/sync.rst``), with no further register
   * - ``o_llr_tvalid``, ``i_llr_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake
   * - ``o_llr_tdata``
     - out
     - 36
     - Six LLRs, LLR ``i`` in bits ``6i+5:6i``
   * - ``o_llr_tuser``
     - out
     - 26
     - Packet tag, header flag, symbol, tone and stream (see below)
   * - ``o_llr_tlast``
     - out
     - 1
     - Last beat of a symbol
   * - ``i_hdr_valid``, ``o_hdr_ready``
     - in, out
     - 1, 1
     - Header-return handshake
   * - ``i_hdr_tag``
     - in
     - 4
     - Packet tag, copied from the TUSER of the header LLRs
   * - ``i_hdr_ok``
     - in
     - 1
     - Header passed its check
   * - ``i_hdr_nss``
     - in
     - 3
     - Stream count, 1 to 4
   * - ``i_hdr_mod``
     - in
     - 2
     - Modulation, 0 BPSK, 1 QPSK, 2 16-QAM, 3 64-QAM
   * - ``i_hdr_len``
     - in
     - 12
     - Number of data symbols, 1 to 4,095
   * - ``i_apb_*``, ``o_apb_*``
     - in, out
     - 12-bit address, 32-bit data
     - APB4 slave (``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``,
       ``pprot``, ``prdata``, ``pready``, ``pslverr``)
   * - ``o_irq``
     - out
     - 1
     - Level interrupt

Every output is driven from a register. The build parameters are set by the defines
``OUI_MAX_STREAMS`` (4, or 2 for the minimum build) and ``OUI_BW40_EN`` (1, or 0 for the
minimum build) in the file lists ``rtl/oui_rx.f`` and ``rtl/oui_rx_min.f``. The minimum build
returns an unsupported-stream abort for a header with more than two streams and never
detects in 40 MHz mode.

Samples
-------

A sample set is taken in every cycle in which ``i_smp_valid`` is high, provided at least ten
cycles have passed since the last accepted strobe. Accepted sample sets are numbered by a
16-bit counter that wraps. A set is counted as clipped when any of its eight components is
-2048 or +2047.

Packet format
-------------

The waveform keeps 802.11n numerology on a 40 Msps, 128-point grid, so tones are 312.5 kHz
apart in both bandwidths. Tone ``k`` (-64 to 63) sits in FFT bin ``k mod 128``. A 20 MHz packet
uses the outer 32+32 bins and the middle 64 bins are ignored.

.. list-table::
   :header-rows: 1

   * - Bandwidth
     - Used tones
     - Pilot tones
     - Data tones
   * - 40 MHz
     - -58 to -2 and 2 to 58 (114)
     - -53, -25, -11, 11, 25, 53
     - 108
   * - 20 MHz
     - -28 to -1 and 1 to 28 (56)
     - -21, -7, 7, 21
     - 52

Used tones are numbered ``u`` = 0 to 113 (or 55) in ascending tone order, pilots ``m`` = 0 to 5
(or 3) and data tones ``d`` = 0 to 107 (or 51), both in ascending tone order.

Packet sample ``p`` counts samples from ``p = 0``, the first sample of the first long symbol.

.. list-table::
   :header-rows: 1

   * - Field
     - Packet samples
     - Content
   * - STF
     - -384 to -65
     - Ten 32-sample periods
   * - LTF
     - -64 to 255
     - A 64-sample GI2, then two 128-sample long symbols
   * - HDR
     - 256 to 575
     - Two symbols of 32+128 samples, one stream, BPSK
   * - MTF
     - 576 to 576+160 N_LTF-1
     - N_LTF symbols of 32+128 samples, N_LTF = 1, 2, 4 for 1, 2, 3 or 4 streams
   * - DATA
     - from 576+160 N_LTF
     - N_SYM symbols of G+128 samples, G = 16 or 32 by the configured data GI

Sequences
~~~~~~~~~

Every sequence is taken from one 127-bit PN sequence ``c[n]``, the output of the generator
``x^7 + x^4 + 1`` started from the all-ones state. At each step the new bit is
``b = s[6] xor s[3]``, the state becomes ``{s[5:0], b}`` and ``c[n] = b``, so the sequence
begins 0, 0, 0, 0, 1, 1, 1, 0. Indices are taken modulo 127.

.. list-table::
   :header-rows: 1

   * - Field
     - Frequency-domain value
   * - STF
     - On tones ``k = 4j``, ``j != 0``, ``|k| <= 56`` (28 at 20 MHz), numbered ``i`` in ascending
       order: ``(1+j)(1-2c[i+32])``
   * - LTF
     - On used tone ``u``: ``L[u] = 1-2c[u]``
   * - Pilots
     - Stream ``s``, pilot ``m``, symbol ``n``: ``psi[s][m] pol[n]`` with
       ``psi[s][m] = 1-2c[16s+3m+64]`` and ``pol[n] = 1-2c[n]``
   * - MTF
     - Symbol ``i``, stream ``s``, every used tone: ``P[s][i] L[u]``

Symbol ``n`` of the polarity counts the header and data symbols of a packet. The header symbols
are 0 and 1, and data symbol ``j`` is ``j+2``. The MIMO training cover is

.. code-block:: text

   P = [ +1 -1 +1 +1 ]
       [ +1 +1 -1 +1 ]
       [ +1 +1 +1 -1 ]
       [ -1 +1 +1 +1 ]

with row ``s`` for stream ``s`` and column ``i`` for MTF symbol ``i``. A time-domain symbol is
the 128-point inverse DFT of its tones, preceded by its last ``G`` samples as guard interval.
The STF, LTF and header are sent from transmit antenna 0. Stream ``s`` of the MTF and data is
sent from transmit antenna ``s``, each stream at ``1/Nss`` of the total power.

Header
~~~~~~

The header carries 32 information bits ``info``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 1:0
     - ``Nss-1``
   * - 3:2
     - Modulation
   * - 15:4
     - Length in data symbols
   * - 23:16
     - Zero
   * - 31:24
     - CRC-8

The CRC-8 has the polynomial ``x^8 + x^2 + x + 1``. Its register starts at zero and takes
``info[0]`` to ``info[23]`` in that order, each step
``crc = (crc << 1) xor (crc[7] xor bit ? 0x07 : 0)`` on eight bits, with no reflection and no
final inversion. Bit ``i`` of the result is ``info[24+i]``. For example, four streams of 64-QAM
and a length of 100 give ``info = 0x4F00064F``. Coded bit ``j`` of the header, counting the
data tones of the first symbol and then the second, is ``info[j mod 32] xor c[j]``. The header
is BPSK and always uses the bandwidth of the packet.

Constellations
~~~~~~~~~~~~~~

Bits map to I and Q levels by the Gray code below, with the first half of a tone's bits on I
and the second half on Q. BPSK places ``2b0-1`` on I. Levels are scaled by ``1/sqrt(2)``,
``1/sqrt(10)`` and ``1/sqrt(42)`` for QPSK, 16-QAM and 64-QAM.

.. list-table::
   :header-rows: 1

   * - Bits on one axis
     - Level
   * - QPSK ``b``
     - ``2b-1``
   * - 16-QAM ``b0 b1``: 00, 01, 11, 10
     - -3, -1, +1, +3
   * - 64-QAM ``b0 b1 b2``: 000, 001, 011, 010, 110, 111, 101, 100
     - -7, -5, -3, -1, +1, +3, +5, +7

A data tone of stream ``s`` carries bits ``b0`` to ``b(M-1)`` of that stream in data-tone order.

Reception
---------

The receiver searches for a plateau of the lag-32 auto-correlation. At detection it raises
``o_gain_lock``, copies the packet context from the registers and assigns the next packet tag.
It then loads the coarse CFO into the derotator before the LTF, finds the end of GI2 by
cross-correlation (its estimate of ``p = 0``) and measures the fine CFO over the two long
symbols. The fine CFO takes effect at packet sample 264, in the guard interval of the first
header symbol. The exact rules are in ``doc/sync.rst`` and ``doc/cfo.rst``.

The FFT window of each symbol starts ``WIN_BACKOFF = 4`` samples before the end of its guard
interval:

.. list-table::
   :header-rows: 1

   * - Symbol
     - First window sample
   * - Long symbol ``i`` (0, 1)
     - ``128 i - 4``
   * - Header symbol ``h`` (0, 1)
     - ``256 + 160 h + 28``
   * - MTF symbol ``i``
     - ``576 + 160 i + 28``
   * - Data symbol ``j``
     - ``576 + 160 N_LTF + j (G+128) + G - 4``, plus the slips taken so far

The tracking loop corrects each header and data symbol by the phase measured on its own pilots.
A frequency trim derived from symbol ``n`` takes effect at sample 8 of the guard interval of
symbol ``n+2`` and is included in the phase the loop predicts from that sample on. A one-sample
slip of the window is carried by the descriptor of the first symbol whose window has not yet
started, and at most one slip is outstanding.

The gain lock is released at the last data sample, at an abort, or when the search fails, and
the search re-arms at the same sample. A stronger packet can pre-empt the current one, as
described under Errors and collisions.

Packet context
~~~~~~~~~~~~~~

Bandwidth, data GI, smoothing, the sigma² floor and the LLR scale are copied from the registers
at detection and travel with every symbol of the packet. If you write one of them during a
packet, the new value takes effect from the next detection. The detection threshold and
plateau length are read live while searching. A new threshold therefore takes effect at once,
even on a receiver that has found nothing since reset.

Header return
-------------

``o_hdr_ready`` is high in every cycle outside reset, and a transfer takes place in a cycle
with ``i_hdr_valid`` and ``o_hdr_ready`` both high. The receiver awaits your header from the
fine-timing event of a packet until a header is accepted or the deadline passes. The deadline
is the 160th cycle after the strobe of packet sample 735, the last sample of the first MTF
symbol. A transfer on that cycle is on time, and a transfer one cycle later finds no header
awaited.

.. list-table::
   :header-rows: 1

   * - Transfer
     - Outcome
   * - Awaited, tag matches, ``i_hdr_ok`` high, ``1 <= nss <= MAX_STREAMS``, ``len != 0``
     - Accepted, the MTF and data symbols are issued
   * - Awaited, tag matches, ``i_hdr_ok`` low
     - Packet aborted, cause header invalid
   * - Awaited, tag matches, stream count out of range
     - Packet aborted, cause unsupported
   * - Awaited, tag matches, length zero
     - Packet aborted, cause header invalid
   * - Tag differs, or no header awaited
     - Discarded and counted
   * - None by the deadline
     - Packet aborted, cause header timeout, at the end of the deadline cycle

The last header LLR leaves the block a fixed number of cycles after the last header sample
when ``i_llr_tready`` is held high. The decoder budget, the number of cycles from that beat to
the deadline at 40 Msps, is measured by ``make test`` and given in the README.

LLR stream
----------

Every header and data symbol that is accepted into the tone buffer yields exactly one block of
beats. Within a block the tones come in ascending tone order and every tone gives ``Nss``
beats, streams 0 to ``Nss-1``. ``o_llr_tlast`` marks the last beat of the block. With
``i_llr_tready`` held high, the last LLR of a symbol leaves at most 1,200 cycles after the port
strobe of the symbol's last sample, in every mode of both builds.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Field
   * - 25:22
     - Packet tag
   * - 21
     - Header flag
   * - 20:9
     - Symbol, 0 and 1 for the header, 0 to N_SYM-1 for data
   * - 8:2
     - Tone number ``k``, two's complement
   * - 1:0
     - Stream

LLR ``i`` belongs to bit ``b_i`` of the tone. An LLR is a two's complement value from -31 to
+31, positive where the bit is more likely a one. LLRs above the modulation's bit count are
zero. The scale is set in ``doc/det.rst``.

Post-detection SNR
~~~~~~~~~~~~~~~~~~

``ERR_ENERGY0`` to ``ERR_ENERGY3`` hold the error energy ``E[s]`` of each stream ``s`` over the
data tones of the last symbol that ``oui_det`` finished, taken against the nearest constellation
point in the squared units of 16 LSBs of the H word (``doc/det.rst``, Error energy). They change
when the last beat of a symbol enters the LLR buffer. With ``i_llr_tready`` held high you can
therefore read them from the ``o_llr_tlast`` beat of a block until four cycles before that of
the next block is presented.

The post-detection SNR of stream ``s`` over the data symbols of a packet is

.. code-block:: text

   SNR[s] = 10 log10( (sum of rg^2 / 256) / (sum of E[s]) )

with ``E[s]`` summed over the data symbols and ``rg^2 / 256`` over the data tones of the same
symbols. ``rg`` is the gain of the layer that carries stream ``s`` on the tone, ``r_diag[0]``
for one stream and ``r_gain[l]`` with ``order[l] = s`` otherwise. Every constellation has unit
mean energy, so ``rg^2`` is the mean energy of the scaled points that the error is measured
against. The figure is the ratio of signal to decision error at the detector output, with each
tone weighted by its layer gain. A wrong decision counts as a small error.

The layer gains are not held in a register. ``make accuracy-rtl`` takes them from the reference
model of the same sample stream and the error energies from the RTL over APB. The
double-precision model forms the same figure from its unbiased outputs ``x`` and layer gains
``g`` as the sum of ``g^2`` over the sum of ``g^2 |x - q(x)|^2``, where ``q(x)`` is the nearest
constellation point. Note that ``make accuracy`` uses another measure on the C model, the
unbiased estimate of each tone against the sent point, which no register gives.

Errors and collisions
---------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Strobe less than ten cycles after the last accepted one
     - Sample dropped, sticky error set
   * - No fine-timing peak in its window, or detection too late for the coarse CFO
     - False alarm, gain lock released, search re-armed
   * - A packet stronger than the current one by more than ``2^RESTART_RATIO`` in power
     - The current packet is aborted as pre-empted. The gain lock is held low for
       ``AGC_SETTLE`` samples with the search off, so the AGC can set the gain for the new
       packet, and the search then resumes on the rest of its STF (``doc/sync.rst``). From the
       current packet's MTF on, the new packet must also carry most of the detector window's
       power, so a multi-stream packet whose MTF and data carry much more power than its STF
       can keep a stronger packet out (``doc/sync.rst``, Restart on a stronger packet).
   * - A symbol reaches the tone buffer while the previous one is still being read
     - The new symbol is dropped whole and the overflow flag is set. Its LLR block is missing,
       which the symbol numbers in TUSER show, and the packet goes on.
   * - A QR pass would overwrite the bank that a waiting or unread symbol still uses
     - The pass waits for that symbol to be read, so no symbol is detected with another
       packet's channel
   * - Any datapath at full scale
     - Saturates, never wraps

After an abort, symbols whose FFT flush has begun complete and give their LLRs, and no
further symbol of that packet is issued.

Reset
-----

The block has one clock domain and one synchronous reset, sampled at the rising edge. At every
edge at which ``i_rst_n`` is low, every register of control state takes its reset value, so
``o_hdr_ready``, ``o_llr_tvalid``, ``o_apb_pready``, ``o_gain_lock`` and ``o_irq`` are low from
the first such edge until reset ends. The output beat register is reset as well, so
``o_llr_tlast``, ``o_llr_tdata`` and ``o_llr_tuser`` are zero from that edge until the first beat
is presented.

Reset ends at the first edge at which ``i_rst_n`` is high. That edge already takes a sample
strobe, because the input stage has no ready, and it raises ``o_hdr_ready`` and
``o_apb_pready``. A header return, an APB transfer and ``i_llr_tready`` are therefore taken
from the next edge on, which closes the first cycle after reset. The receiver leaves reset
searching with the reset configuration.

Registers
---------

You reach the registers through the APB4 port. Addresses are byte offsets and registers are
32 bits wide. The slave completes every transfer in its access phase, because
``o_apb_pready`` is high in every cycle outside reset. Address bits 1:0 and ``pprot`` are
ignored. ``pstrb`` selects the bytes that a write changes, and a write with ``pstrb`` zero
changes nothing. A read of an unmapped address returns zero with ``pslverr``, and a write to
it changes nothing and also completes with ``pslverr``. A write to a read-only register is
ignored and completes without error. Bits not listed read as zero. The timing of reads and
writes is given under Register races.

Configuration fields marked "copied" belong to the packet context, and the others are read
live by their units. Access types are RO (read only), RW (read and write), W1C (write one to
clear) and WO (write only, reads zero).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 14 42

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Field and meaning
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0x4F555258
     - Block identifier
   * - 0x004
     - ``VERSION``
     - 31:0
     - RO
     - 0x00010000
     - Major version in 31:16, minor in 15:0
   * - 0x008
     - ``BUILD``
     - 2:0
     - RO
     - 4 (2)
     - ``MAX_STREAMS``, default (minimum) build
   * -
     -
     - 4
     - RO
     - 1 (0)
     - ``BW40_EN``
   * -
     -
     - 25:16
     - RO
     - 864 (208)
     - ``LLR_BUF_DEPTH`` in beats
   * - 0x010
     - ``CTRL``
     - 0
     - RW
     - 1
     - ``ENABLE``, live. The sync searches for packets only while it is set
   * -
     -
     - 1
     - RW
     - 1 (0)
     - ``BW40``, copied. 40 MHz packets when set, 20 MHz when clear
   * -
     -
     - 2
     - RW
     - 1
     - ``GI_SHORT``, copied. Data GI of 0.4 us (16 samples) when set, 0.8 us when clear
   * -
     -
     - 3
     - RW
     - 0
     - ``SMOOTH``, copied. 3-tap frequency smoothing of the channel estimate
   * - 0x014
     - ``DET_THR``
     - 15:0
     - RW
     - 0x1800
     - Detection threshold on ``|C|^2 / (P Pd)`` in units of 2^-16, live, see ``doc/sync.rst``
   * - 0x018
     - ``PLATEAU_LEN``
     - 7:0
     - RW
     - 32
     - Consecutive samples above the threshold for a detection, and consecutive stronger
       samples for a restart, live, 0 acts as 1. See ``doc/sync.rst``
   * - 0x01C
     - ``RESTART_RATIO``
     - 3:0
     - RW
     - 3
     - Restart ratio, live. A packet is pre-empted when the detector window power exceeds the
       packet's restart reference by more than a factor 2^RESTART_RATIO, and 15 turns the
       restart off. The reference is the power at detection. Use 2 or more, because at 0 and
       1 a packet's own long training can pre-empt it. See ``doc/sync.rst``
   * - 0x020
     - ``AGC_SETTLE``
     - 15:0
     - RW
     - 64
     - Samples without search after a restart, live, 0 acts as 1. See ``doc/sync.rst``
   * - 0x024
     - ``SIGMA2_FLOOR``
     - 15:0
     - RW
     - 16
     - Floor on the noise variance, copied, format in ``doc/sqrd.rst``
   * - 0x028
     - ``LLR_SCALE``
     - 7:0
     - RW
     - 32
     - LLR scale, copied, format in ``doc/det.rst``
   * - 0x02C
     - ``LOOP_GAIN``
     - 7:0
     - RW
     - 0x99
     - Tracking loop gains, taken by ``oui_trk`` at data symbol 0 and held for the packet, so a
       write applies from the next packet. Format in ``doc/trk.rst``
   * - 0x040
     - ``STATUS``
     - 0
     - RO
     - 0
     - ``BUSY``, a packet has been detected and has not ended
   * -
     -
     - 1
     - RO
     - 0
     - ``HDR_WAIT``, the header of the running packet is awaited
   * -
     -
     - 2
     - RO
     - 0
     - ``GAIN_LOCK``, the level of ``o_gain_lock``
   * -
     -
     - 3
     - RO
     - 0
     - ``LLR_PENDING``, the elastic buffer or the output register holds a beat
   * - 0x044
     - ``LAST_PKT``
     - 3:0
     - RO
     - 0
     - ``TAG`` of the last packet that ended
   * -
     -
     - 6:4
     - RO
     - 0
     - ``CAUSE`` of that end: 0 completed, 1 false alarm, 2 pre-empted, 3 header invalid,
       4 unsupported, 5 header timeout
   * -
     -
     - 8
     - RO
     - 0
     - ``VALID``, a packet has ended since reset
   * - 0x048
     - ``LAST_HDR``
     - 2:0
     - RO
     - 0
     - ``NSS`` of the last accepted header
   * -
     -
     - 5:4
     - RO
     - 0
     - ``MOD`` of that header
   * -
     -
     - 19:8
     - RO
     - 0
     - ``LEN`` of that header, in data symbols
   * -
     -
     - 27:24
     - RO
     - 0
     - ``TAG`` of that packet
   * -
     -
     - 31
     - RO
     - 0
     - ``VALID``, a header has been accepted since reset
   * - 0x04C
     - ``SYNC_POWER``
     - 31:0
     - RO
     - 0
     - Detection power of the last packet, taken at detection
   * - 0x050
     - ``COARSE_FREQ``
     - 31:0
     - RO
     - 0
     - Coarse CFO increment of the last packet, sign-extended from 24 bits
   * - 0x054
     - ``FINE_FREQ``
     - 31:0
     - RO
     - 0
     - Fine CFO increment of the last packet, sign-extended from 24 bits
   * - 0x060
     - ``IRQ_STATUS``
     - 6:0
     - W1C
     - 0
     - Sticky events: 0 ``DONE`` packet completed, 1 ``ABORT`` packet ended as header
       invalid, unsupported, header timeout or pre-empted, 2 ``FALSE_ALARM``, 3 ``OVERFLOW``
       symbol dropped from the tone buffer, 4 ``HDR_DISCARD`` header transfer discarded,
       5 ``SMP_ERR`` sample strobe too early, 6 ``LLR_OVF`` beat lost at the full LLR buffer
   * - 0x064
     - ``IRQ_ENABLE``
     - 6:0
     - RW
     - 0
     - ``o_irq`` is high while a bit is set here and in ``IRQ_STATUS``
   * - 0x070
     - ``DROP_CNT``
     - 15:0
     - RO
     - 0
     - Symbols dropped from the tone buffer, saturating
   * - 0x074
     - ``DISCARD_CNT``
     - 15:0
     - RO
     - 0
     - Header transfers discarded, saturating
   * - 0x078
     - ``CLIP_CNT``
     - 15:0
     - RO
     - 0
     - Clipped sample sets, saturating
   * - 0x07C
     - ``CNT_CLEAR``
     - 2:0
     - WO
     - 0
     - Writing one clears a counter: 0 ``DROP_CNT``, 1 ``DISCARD_CNT``, 2 ``CLIP_CNT``
   * - 0x080 + 4s
     - ``ERR_ENERGY0`` to ``ERR_ENERGY3``
     - 31:0
     - RO
     - 0
     - Error energy of stream ``s`` from the last symbol that ``oui_det`` reported, scale
       in ``doc/det.rst``. Streams from ``MAX_STREAMS`` up read zero

The reset values let a 40 MHz packet with the 0.4 us data GI and no smoothing be received from
the first cycle out of reset.

Register races
~~~~~~~~~~~~~~

Cycles are counted between rising edges of ``i_clk``. A register that changes in cycle *c* takes
its new value at the edge that ends cycle *c* and holds it from cycle *c* + 1. A transfer has
one setup cycle *S*, with ``psel`` high and ``penable`` low, and one access cycle *A* = *S* + 1,
with ``psel``, ``penable`` and ``o_apb_pready`` high. ``o_apb_prdata`` and ``o_apb_pslverr``
are valid in the access cycle and are taken at the edge that ends it.

A read returns what the register holds in its setup cycle *S*, and a write, including a clear
through ``IRQ_STATUS`` or ``CNT_CLEAR``, takes effect at the edge that ends its access cycle
*A*. A read takes every field of the register from the same cycle *S*, and the fields of
``LAST_PKT`` and of ``LAST_HDR`` change together at one edge, so a read of either never mixes
two packets. Separate registers are not captured together, and ``ERR_ENERGY0`` to ``ERR_ENERGY3``
read one after another can come from two different symbols. The outcomes are:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Counter read, the counter increments in cycle *c* = *S* or *c* = *A*
     - The read returns the value before the increment, and the increment is kept
   * - Counter read, the counter increments in cycle *S* - 1
     - The read returns the incremented value
   * - Status field read, the field changes in cycle *c* = *S* or *c* = *A*
     - The read returns the value before the change, and the change is kept
   * - Status field read, the field changes in cycle *S* - 1
     - The read returns the new value
   * - ``CNT_CLEAR`` write, the counter increments in cycle *A*
     - The counter is 1 from cycle *A* + 1, also when it was saturated. The event is counted
       after the clear, so no event is lost
   * - ``CNT_CLEAR`` write, the counter increments in cycle *A* - 1
     - The increment is cleared with the rest of the count, and the counter is 0 from
       cycle *A* + 1
   * - ``CNT_CLEAR`` write, the counter increments in cycle *A* + 1
     - The counter is 0 in cycle *A* + 1 and 1 from cycle *A* + 2
   * - ``IRQ_STATUS`` bit written with one, its event sets it in cycle *A*
     - The bit stays set
   * - ``IRQ_ENABLE`` bit written with one, its ``IRQ_STATUS`` bit is set in cycle *A*
     - ``o_irq`` is high from cycle *A* + 2

A clear bit of ``CNT_CLEAR`` and a bit of ``IRQ_STATUS`` act only with ``pstrb[0]`` high. The
``STATUS`` bits are levels, read as they stand in cycle *S*. The cycle *c* in which a field
changes follows from its event as given below, where *H* is the cycle of a header transfer
(``i_hdr_valid`` and ``o_hdr_ready`` high), *T* the cycle of a sample strobe and *e* the cycle
in which a packet ends. A packet ends in its header transfer cycle when the header is invalid
or unsupported and in the deadline cycle on a header timeout.

.. list-table::
   :header-rows: 1
   :widths: 45 35 20

   * - Field
     - Event
     - Changes in
   * - ``DISCARD_CNT``, ``IRQ_STATUS.HDR_DISCARD``
     - Header transfer discarded
     - *H*
   * - ``LAST_HDR``
     - Header transfer accepted
     - *H*
   * - ``STATUS.HDR_WAIT``
     - Header transfer accepted, packet end
     - *H*, *e*
   * - ``STATUS.BUSY``
     - Packet end without a detection in the same cycle
     - *e*
   * - ``LAST_PKT``, ``IRQ_STATUS.DONE``, ``ABORT`` and ``FALSE_ALARM``
     - Packet end
     - *e* + 1
   * - ``CLIP_CNT``
     - Accepted strobe of a clipped sample set
     - *T* + 1
   * - ``IRQ_STATUS.SMP_ERR``
     - Strobe dropped as too early
     - *T* + 1
   * - ``DROP_CNT``, ``IRQ_STATUS.OVERFLOW``
     - Symbol dropped from the tone buffer. *D* is 45 cycles after the port strobe of the
       dropped symbol's last window sample, later when earlier sets still wait in the FFT
       input FIFO
     - *D*
   * - ``IRQ_STATUS.LLR_OVF``
     - Beat lost at the full LLR buffer, the cycle *L* in which ``llr_valid`` of ``oui_rx`` is
       high with the buffer full
     - *L* + 1

``STATUS.BUSY`` falls one cycle before ``LAST_PKT`` changes, and two reads are at least two
cycles apart, so a read of ``LAST_PKT`` after a ``STATUS`` read that returned ``BUSY`` low
always returns the packet that ended.
