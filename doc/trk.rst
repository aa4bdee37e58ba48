oui_trk
=======

``oui_trk`` measures the phase of every header and data symbol from its pilot tones and hands
it to ``oui_det`` before the detector starts that symbol. It watches the tone stream of
``oui_fft``, keeps its own copy of the pilot-tone channel from ``oui_chest``, correlates each
received pilot against the pilot the channel predicts and takes angles with the shared
vectoring CORDIC. For a data symbol it takes the angle of each pilot, and a least-squares line
through the pilot angles gives the common phase error and the phase slope across the tones that
a sampling offset causes. For a header symbol it takes a single angle, that of the correlation
summed over every pilot and antenna, which is the common phase error. The idea follows the
phase tracking block of *Design and ASIC implementation of a 4x4 MIMO-OFDM
802.11n 600 Mbps transceiver* (section II.B, System's Architecture), which tracks the phase
from the FFT output and the estimated channel at the pilot subcarriers.

Over the data symbols of a packet two second-order loops follow the phase and the timing
drift. They predict the phase and slope of the next symbol, so each fit only has to measure a
small residual. The frequency part of the phase loop is handed to the NCO of ``oui_cfo`` as a
trim, and when the timing drift passes half a sample the tracker asks ``oui_ctl`` to slip the
FFT window by one sample.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 6 16 58

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - Clock and synchronous active-low reset
   * - ``i_tone_valid``, ``i_tone``
     - in
     - 1, ``tone_beat_t``
     - Tone stream of ``oui_fft``, every symbol including those the tone buffer drops
   * - ``i_pil_valid``, ``i_pil``
     - in
     - 1, ``pilot_h_t``
     - Channel of one pilot tone from ``oui_chest``
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Configuration, of which only ``loop_gain`` is used
   * - ``o_corr_valid``, ``o_corr``
     - out
     - 1, ``trk_corr_t``
     - One-cycle strobe and correction of one header or data symbol
   * - ``o_trim_valid``, ``o_trim_freq``, ``o_trim_idx``
     - out
     - 1, 24, 16
     - NCO trim to ``oui_cfo``, a signed change of the increment and its landing sample
   * - ``o_slip_valid``, ``o_slip``
     - out
     - 1, 2
     - Window slip request to ``oui_ctl``, -1 or +1

Every output is driven from a register.

Pilot channel
-------------

``oui_chest`` sends the channel of each pilot tone on ``i_pil`` once per estimation pass, as
described in ``doc/chest.rst``. The tracker keeps two copies, each indexed by the pilot index
``m``:

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Copy
     - Written when
     - Content
   * - LTF copy ``HL[m][a]``
     - ``i_pil_valid`` with ``mtf`` low
     - Column 0 of ``i_pil.h`` (``h[0][a]``, antenna ``a``), used for header symbols
   * - MTF copy ``HM[m][s][a]``
     - ``i_pil_valid`` with ``mtf`` high
     - Every column ``s`` of ``i_pil.h`` (``h[s][a]``), used for data symbols

Each write replaces the entry of pilot ``i_pil.pilot`` in that copy and records ``i_pil.tag``.
A symbol uses the entries as they stand while its pilot beats arrive. ``oui_chest`` sends a
pass only between symbols, so the copies never change during a symbol. The exponent
``i_pil.expo`` is not used, because it scales every term of the correlation alike and the angle
does not depend on scale.

Pilot index ``m`` counts the pilot tones in ascending tone order, as in
``doc/interface.rst``:

.. list-table::
   :header-rows: 1

   * - Bandwidth
     - ``m = 0, 1, ...``
     - FFT bin
   * - 40 MHz
     - -53, -25, -11, 11, 25, 53
     - 75, 103, 117, 11, 25, 53
   * - 20 MHz
     - -21, -7, 7, 21
     - 107, 121, 7, 21

Pilot capture
-------------

A symbol is tracked when its descriptor on the tone stream has ``kind`` equal to ``SYM_HDR``
or ``SYM_DATA``. Training symbols are ignored. The bandwidth is ``desc.ctx.bw40`` of the
beat (always 20 MHz in the build with ``BW40_EN = 0``), and a beat is a pilot beat when its
``bin`` is one of the pilot bins of that bandwidth.
Every tone is taken from the beat as it stands, 16-bit ``re`` and ``im`` per antenna, and the
exponent ``expo`` of the beat is not used, for the reason given above. Writing
``y[m][a]`` for the tone of pilot ``m`` on antenna ``a``, a symbol has ``P = 6`` pilots at
40 MHz and ``P = 4`` at 20 MHz.

The pilots arrive in bit-reversed bin order, and the correlation below is an exact integer sum,
so their order has no effect on the result.

Expected pilots
---------------

The pilot value of stream ``s``, pilot ``m`` and symbol ``n`` is ``psi[s][m] pol[n]`` with
``psi[s][m] = 1 - 2 c[(16 s + 3 m + 64) mod 127]`` and ``pol[n] = 1 - 2 c[n mod 127]``,
where ``c`` is the PN sequence of ``doc/interface.rst``. The polarity index is ``n = idx`` for
a header symbol and ``n = idx + 2`` for a data symbol, with ``idx`` from the descriptor. Write
``sg(s, m, n) = psi[s][m] pol[n]``, which is +1 or -1.

The expected pilot on antenna ``a`` is an exact sum of up to four 16-bit values, so it needs
18 bits and is never rounded:

.. code-block:: text

   header symbol:  X[m][a] = sg(0, m, n) HL[m][a]
   data symbol:    X[m][a] = sum over s = 0 .. Nss-1 of sg(s, m, n) HM[m][s][a]

with ``Nss = desc.nss_m1 + 1`` from the descriptor of the data symbol. Entries of columns
``s >= Nss`` take no part.

Pilot correlation
-----------------

For each pilot ``m`` the tracker forms the exact complex integer

.. code-block:: text

   C[m] = sum over a = 0 .. 3 of y[m][a] conj(X[m][a])

A header symbol has no prediction to centre its pilot angles, so it is measured on the sum of
its pilot correlations instead:

.. code-block:: text

   CH = sum over m = 0 .. P-1 of C[m]

Each term is below ``2^33`` in magnitude per component and ``CH`` has at most 24 terms, so
``C[m]`` and ``CH`` are held as 40-bit two's complement numbers without rounding or
saturation.

Pilot angle
-----------

A data symbol gets one angle per pilot, taken from ``C[m]``. A header symbol gets a single
angle, taken the same way from ``CH`` in place of ``C[m]``. Each ``C[m]`` is normalized to the
24-bit input of the CORDIC by a shift that is common to its real and imaginary parts. For a
40-bit value ``v`` let ``rs(v)`` be the number of bits below bit 39 that equal bit 39 before
the first bit that differs (``rs(0) = rs(-1) = 39``). Then

.. code-block:: text

   sh   = min(rs(C[m].re), rs(C[m].im))
   x.re = bits 39:16 of (C[m].re << sh), as a signed 24-bit number
   x.im = bits 39:16 of (C[m].im << sh), as a signed 24-bit number

The shift is a plain 40-bit left shift and the 16 low bits are dropped without rounding. The
angle does not depend on the scale, and dropping the bits keeps ``x`` inside 24 bits without a
saturation. The normalized vector goes to ``oui_cordic`` with ``IN_W = 24``, ``ANGLE_W = 16``
and ``ITER = 14``, whose vectoring arithmetic is given in ``doc/sync.rst`` ("Shared
arithmetic"). Its angle ``phi[m]`` is in units of ``2^-16`` turn, two's complement, so +90
degrees is 16384. A pilot whose ``C[m]`` is zero gets the angle the CORDIC gives for
``(0, 0)``. The angle of ``CH`` is written ``phiH``.

Fit
---

Only data symbols are fitted. Every angle below is in ``2^-16`` turn, and ``wrap16(v)`` takes
``v`` modulo ``2^16`` as a signed 16-bit number. The symbol has a predicted phase ``Pp`` and a
predicted slope ``Sp``, both signed 16-bit and both zero outside the loops (see Loops). The
predicted phase of pilot ``m`` at tone number ``k[m]`` (-53 to 53, from the pilot table) is
removed from its angle:

.. code-block:: text

   r[m] = wrap16(phi[m] - wrap16(Pp + Sp k[m]))

The residuals are fitted with a line ``r = A + B k`` by least squares. The pilot tones are
placed symmetrically, so the sum of ``k[m]`` is zero and the fit needs only two constant
weights per bandwidth:

.. code-block:: text

   SR = sum over m of r[m]          (19-bit signed, exact)
   SK = sum over m of k[m] r[m]     (25-bit signed, exact)
   A  = sat16((SR WA + 2^15) >> 16)
   B  = sat16((SK WB + 2^23) >> 24)

.. list-table::
   :header-rows: 1

   * - Bandwidth
     - ``P``
     - Sum of ``k^2``
     - ``WA = round(2^16 / P)``
     - ``WB = round(2^24 / sum k^2)``
   * - 40 MHz
     - 6
     - 7110
     - 10923
     - 2360
   * - 20 MHz
     - 4
     - 980
     - 16384
     - 17120

``sat16`` clamps to -32768 to +32767. The shifts are arithmetic. ``A`` is the residual common
phase error and ``B`` the residual phase step per tone. A delay of ``tau`` samples between
the signal and the window gives a slope of ``-512 tau`` in these units, so half a sample is
256.

Correction
----------

The correction of a data symbol is the prediction plus the fit. The correction of a header
symbol is its summed angle with no slope:

.. list-table:: Fields of ``trk_corr_t``
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``tag``
     - ``desc.ctx.tag`` of the symbol
   * - ``kind``
     - ``SYM_HDR`` or ``SYM_DATA``
   * - ``idx``
     - ``desc.idx`` of the symbol
   * - ``phase``
     - ``wrap16(Pp + A)`` for a data symbol and ``phiH`` for a header symbol, the common
       phase error in ``2^-16`` turn
   * - ``slope``
     - ``sat16(Sp + B)`` for a data symbol and 0 for a header symbol, the phase step per tone
       in ``2^-16`` turn

A header symbol is not fitted. Without a prediction its pilot angles can lie on both sides of
the half turn at a large residual CFO, where their plain mean is wrong. The angle of ``CH``
has no such wrap, and it weights each pilot by its strength. Its timing has drifted by a few
hundredths of a sample at most since the long training, so it gets no slope.

``oui_det`` rotates tone ``k`` of the symbol by ``-(phase + slope k)``, as given in
``doc/det.rst`` ("Phase rotation").

``o_corr_valid`` is high for one cycle per header or data symbol on the tone stream, in symbol
order, whether or not the tone buffer accepted the symbol. It comes 40 cycles after the beat of
the symbol's last pilot. At the beat rate of one every four cycles that is before the last
beat of the symbol (the last pilot is beat 115 of 128 at 40 MHz and beat 112 at 20 MHz), so
the correction of a symbol is always out before its tone buffer entry is complete.

Loops
-----

The loops run over the data symbols of one packet. They start at every data symbol 0. A data
symbol ``n+1`` is in the loops when the symbol before it on the tone stream (of any kind,
dropped symbols included) is data symbol ``n`` of the same packet tag and was itself in the
loops. Every other symbol stops them, so after a break they stay off until the next data
symbol 0. A data symbol outside the loops is fitted with ``Pp = Sp = 0``. A symbol outside
the loops changes no loop state.

Loop state
~~~~~~~~~~

The state is held in fine units: ``2^-24`` turn for phase, ``2^-24`` turn per tone for slope
and ``2^-24`` turn per sample for frequency, the unit of the NCO.

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 56

   * - Name
     - Width
     - Value at data symbol 0
     - Meaning
   * - ``PH``
     - 24, mod ``2^24``
     - 0
     - Predicted phase of the next symbol
   * - ``SL``
     - 24, signed
     - 0
     - Predicted slope of the next symbol
   * - ``DR``
     - 24, signed
     - 0
     - Slope drift per symbol, the timing-loop integrator
   * - ``TP``
     - 24, signed
     - 0
     - Trim sent at the first beat of the current symbol
   * - ``Q``
     - 2, signed
     - 0
     - Outstanding slip, -1, 0 or +1
   * - gains
     - 4 x 2
     - ``loop_gain``
     - Shifts ``kp``, ``ki``, ``kt``, ``kd`` taken from ``i_cfg.loop_gain``

The gains are taken at the first beat of data symbol 0 and held for the packet, so a write to
``LOOP_GAIN`` applies from the next packet. The predictions of a symbol in the loops are

.. code-block:: text

   Pp = wrap16((PH + 2^7) >> 8)
   Sp = sat16((SL + 2^7) >> 8)

which for data symbol 0 gives zero.

Gains
~~~~~

``loop_gain`` is an 8-bit field of ``cfg_t``. ``oui_trk_loop`` holds it for the packet in
``gain_r``, whose fields are named in the table:

.. list-table::
   :header-rows: 1

   * - Bits
     - Symbol
     - Field of ``gain_r``
     - Meaning
   * - 1:0
     - ``kp``
     - ``phase_proportional``
     - Phase proportional gain ``2^-(1 + kp)``
   * - 3:2
     - ``ki``
     - ``phase_integral``
     - Phase integral gain ``2^-(3 + ki)``
   * - 5:4
     - ``kt``
     - ``timing_proportional``
     - Timing proportional gain ``2^-(1 + kt)``
   * - 7:6
     - ``kd``
     - ``timing_integral``
     - Timing integral gain ``2^-(3 + kd)``

The reset value of ``LOOP_GAIN`` should be ``0x99``, which gives proportional gains of 1/4
and integral gains of 1/32 on both loops. Each loop then has a damping of about 0.75 and a
time constant of about 7 symbols. The timing loop carries the slope drift of a 50 ppm sampling
offset (about 3.7 per symbol in ``2^-16`` turn per tone with the 0.4 us GI) without a standing
error.

Update at the fit
~~~~~~~~~~~~~~~~~

After the fit of data symbol ``n`` in the loops, with ``N = G + 128`` the symbol length in
samples (``G = 16`` when ``desc.ctx.gi_short`` is set, 32 otherwise) and every shift
arithmetic:

.. code-block:: text

   PH' = (PH + A 2^(7 - kp)) mod 2^24
   T   = (A RN + 2^(10 + ki)) >> (11 + ki)     RN = 455 for G = 16, 410 for G = 32
   DR' = sat24(DR + B 2^(5 - kd))
   SL' = sat24(SL + B 2^(7 - kt) + DR')
   SE  = SL' + 2^17 Q
   c   = -1 if SE > 2^16, +1 if SE < -2^16, otherwise 0

``RN = round(2^16 / N)``, so ``T`` is the integral part ``A 2^8 2^-(3 + ki)`` of the phase
loop, spread over the ``N`` samples of a symbol as a change of the increment per sample.
``sat24`` clamps to -2^23 to 2^23 - 1. ``SE`` is the predicted slope of symbol ``n+1`` with
the outstanding slip counted, and ``c`` is the slip that brings it back inside half a sample
(``2^16`` in fine units).

Update at the next symbol
~~~~~~~~~~~~~~~~~~~~~~~~~

When the first beat of data symbol ``n+1`` of the same packet reaches the tracker, with
``s = desc.slip`` of that beat and ``L = desc.last``:

1. The outstanding slip is carried by this symbol, so ``s`` must equal ``Q``, and ``Q``
   becomes 0.
2. If ``L`` is low, the trim ``T`` is sent (even when it is zero) and ``TS = T``.
   Otherwise nothing is sent and ``TS = 0``.
3. If ``L`` is low and ``c`` is not zero, the slip ``c`` is requested and ``Q = c``.
4. The phase and slope of symbol ``n+1`` are predicted:

.. code-block:: text

   PH = (PH' + ((2 (N + s) TS + (151 + 2 s) TP + 1) >> 1)) mod 2^24
   SL = sat24(SL' + 2^17 s)
   DR = DR'
   TP = TS

The last two terms of ``PH`` are the phase that the NCO has not yet taken out. A trim stands
for frequency that the loop has measured, so until it lands the derotated samples keep
turning by it. The trim sent at this symbol lands after the window of symbol ``n+1`` and
counts for all ``N + s`` samples between the windows of ``n`` and ``n+1``. The previous trim
lands ``140 + s`` samples after the first window sample of symbol ``n``, between the two
windows, and counts on average for ``75.5 + s`` samples of the distance between the two
windows taken sample by sample.

Trim and slip
-------------

The trim and the slip decided from data symbol ``n`` are sent together at the first beat of
data symbol ``n+1`` (steps 2 and 3 above), and only when ``n+1`` is not the last symbol of the
packet. The trim is sent with

.. code-block:: text

   o_trim_freq = T
   o_trim_idx  = (desc.win + 140 + c') mod 2^16

where ``desc.win`` is the window start of symbol ``n+1`` and ``c'`` the slip requested at the
same beat (0 when none). That is sample 8 of the guard interval of symbol ``n+2``, so the trim
derived from symbol ``n`` lands in symbol ``n+2`` as ``doc/cfo.rst`` ("NCO") requires. The
first beat of a symbol is on the tone stream about 44 cycles after the port strobe of the last
sample of its window (``doc/fft.rst``, Timing), and the trim and the slip request go out 3
cycles after that beat. At the highest sample rate the trim is therefore about 8 samples ahead
of its landing sample, and further ahead when samples are further apart. No trim is sent for
the last symbol or for a symbol whose successor is the last, so no trim lands after a packet
has completed.

A slip request (``o_slip``) is held by ``oui_ctl`` and carried by the next data descriptor
presented after it (``doc/ctl.rst``). Because the request leaves at the first beat of symbol
``n+1``, after that symbol's descriptor and before the issue sample of symbol ``n+2``
(``doc/ctl.rst``), the carrying symbol is always ``n+2``. The lead is small. With one sample
every ten cycles the request comes 36 cycles before the descriptor of ``n+2`` is presented, so
added latency in ``oui_cfo`` or ``oui_fft`` would break it. ``a_slip_carrier`` checks it in
every simulation. From the request until symbol ``n+2`` reaches the tracker the slip is
outstanding (``Q``). The fit of symbol ``n+1`` in between is made without it, because its
window did not move, and the threshold test after that fit counts it through ``SE``. No second
request can be made while one is outstanding, because a request is made only in step 3, after
step 1 has cleared ``Q``. The carrying symbol adds ``2^17 s`` to its predicted slope (one
sample is 512 in ``2^-16`` turn per tone) and ``s`` samples to the distance from the previous
window in the phase prediction.

A slip of -1 moves the window one sample earlier, which raises the slope by 512, and is
requested when the predicted slope is above half a sample. A slip of +1 does the reverse.

The tracker has no view of a pre-emption, so it may still send the trim of a pre-empted
packet's last data symbols, before or after the restart clears the NCO. The NCO drops that trim
in both cases, because it takes a trim only while the fine load of the current packet is in
place (``doc/cfo.rst``, NCO). A slip request of such a symbol is ignored by ``oui_ctl``
(``doc/ctl.rst``, Descriptors).

Reset
-----

Reset clears the capture state, the pass in progress, the loop state and the output strobes.
The pilot channel copies are data and are not reset. A symbol whose tone stream is cut by
reset gets no correction, and the loops restart at the next data symbol 0.

Every register whose value can reach a strobe, a tag, kind or index match, or a pilot select
is reset too, even where the RTL loads it before reading it. A netlist that starts from X does
not always mask such a register with the valid bit that guards it. The sums restarted by
``first ? '0 : sum`` are reset for the same reason. A mapped adder need not mask every old sum
bit at the restart, so an unknown sum could keep X bits in every later angle. The reset values
never reach an output of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 32 16 10 42

   * - Register
     - Module
     - Flops
     - Reason
   * - ``sum_re_r``, ``sum_im_r``
     - ``oui_trk_corr``
     - 80
     - Pilot correlator sums, restarted at the first term of each pilot or header
   * - ``residual_sum_r``, ``moment_sum_r``
     - ``oui_trk_fit``
     - 44
     - Fit sums, restarted at the first angle of a symbol
   * - ``beat_r`` except ``data``
     - ``oui_tone_beat_register`` (``u_beat``)
     - 83
     - Descriptor, bin and marks of the beat, decoded into the pilot match and the symbol
   * - ``capture_number_r``
     - ``oui_trk``
     - 18 (12 in the minimum build)
     - Pilot numbers, which select the channel, the signs and the tone in every cycle
   * - ``pass_tag_r``, ``pass_kind_r``, ``pass_index_r``
     - ``oui_trk``
     - 19
     - Symbol of the pass, copied into the correction
   * - ``correction_r`` except ``phase`` and ``slope``
     - ``oui_trk``
     - 19
     - Tag, kind and index of ``o_corr``, matched by ``oui_det`` against the held symbol
   * - ``event_desc_r``
     - ``oui_trk_loop``
     - 70
     - Descriptor of the next symbol, decoded into start, continue and send
   * - ``current_tag_r``, ``current_index_r``
     - ``oui_trk_loop``
     - 16
     - Symbol in the loops, compared with the next one
   * - ``slip_slope_r``
     - ``oui_trk_loop``
     - 26
     - Slope for the slip decision, which sets ``o_slip_valid``
   * - ``trim_index_r``, ``slip_r``
     - ``oui_trk_loop``
     - 18
     - Sample of the trim and the slip direction

The captured pilot tones, the pilot channel copies, the correlator products, the angle and fit
stages, the header phase and the loop products are data behind valid bits and are not reset.
The term marks of the correlator and the fit travel in delay lines without reset. Their inputs
come from reset registers, so they are known before reset is released. If you add a sum that
restarts with a first mark, give it a reset too.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_pilot_count``
     - A tracked symbol delivers exactly ``P`` pilot beats before its last beat
   * - ``a_pass_done``
     - The correlation of a symbol has finished before the first beat of the next symbol
   * - ``a_term_order``
     - Each sum of terms (a pilot of a data symbol, every pilot of a header symbol) opens with
       its first term and closes with its last, with none outside
   * - ``a_copy_tag``
     - The pilot channel copy used by a symbol carries the symbol's tag
   * - ``a_pilot_index``
     - A pilot channel entry has a pilot index below ``MAX_PILOTS``
   * - ``a_fit_before_next``
     - The loop update of a symbol is complete before the first beat of the next symbol
   * - ``a_prediction_ready``
     - The prediction of a symbol is in place before its first pilot residual
   * - ``a_one_slip``
     - No slip is requested while one is outstanding
   * - ``a_slip_carrier``
     - A data symbol that carries a slip carries exactly the outstanding one
   * - ``a_slip_value``
     - A slip request is -1 or +1
   * - ``a_pilot_order``
     - The fit of a symbol opens with its first angle and closes with its last

The cover property ``c_slip_with_trim`` records a data symbol that carries a slip and sends a
trim at its first beat. It is counted only in a testbench built with Verilator's
``--coverage-user``, which ``make coverage`` sets.
