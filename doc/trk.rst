oui_trk
=======

``oui_trk`` measures the common phase error of every header and data symbol from its pilot
tones and hands it to ``oui_det`` before the detector starts that symbol. It watches the tone
stream of ``oui_fft``, keeps its own copy of the pilot-tone channel from ``oui_chest``, forms
the pilot each antenna should have received, correlates the received pilots against it and
takes the angle of the sum with the shared vectoring CORDIC. The idea follows the phase
tracking block of *Design and ASIC implementation of a 4x4 MIMO-OFDM 802.11n 600 Mbps
transceiver* (section II.B, System's Architecture), which tracks the phase from the FFT output and
the estimated channel at the pilot subcarriers.

The slope fit across the pilots, the second-order loops on phase and timing drift, the NCO
trim and the window slip are not built yet. Their outputs are held inactive, as listed under
Ports, and the rules they will follow are given at the end of this document.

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
     - Configuration (``loop_gain`` is reserved for the loops and not used yet)
   * - ``o_corr_valid``, ``o_corr``
     - out
     - 1, ``trk_corr_t``
     - One-cycle strobe and correction of one header or data symbol
   * - ``o_trim_valid``, ``o_trim_freq``, ``o_trim_idx``
     - out
     - 1, 24, 16
     - NCO trim to ``oui_cfo``. Not built yet, held at zero
   * - ``o_slip_valid``, ``o_slip``
     - out
     - 1, 2
     - Window slip request to ``oui_ctl``. Not built yet, held at zero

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

Correlation
-----------

The correlation of a symbol is the exact complex integer

.. code-block:: text

   C = sum over m = 0 .. P-1, a = 0 .. 3 of y[m][a] conj(X[m][a])

Each term is below ``2^33`` in magnitude per component and there are at most 24 terms, so
``C.re`` and ``C.im`` are held as 40-bit two's complement numbers without rounding or
saturation.

Angle
-----

``C`` is normalized to the 24-bit input of the CORDIC by a shift that is common to its real
and imaginary parts. For a 40-bit value ``v`` let ``rs(v)`` be the number of bits below bit 39
that equal bit 39 before the first bit that differs (``rs(0) = rs(-1) = 39``). Then

.. code-block:: text

   sh   = min(rs(C.re), rs(C.im))
   x.re = bits 39:16 of (C.re << sh), as a signed 24-bit number
   x.im = bits 39:16 of (C.im << sh), as a signed 24-bit number

The shift is a plain 40-bit left shift and the 16 low bits are dropped without rounding. The
angle does not depend on the scale, and dropping the bits keeps ``x`` inside 24 bits without a
saturation. The normalized vector goes to ``oui_cordic`` with ``IN_W = 24``, ``ANGLE_W = 16``
and ``ITER = 14``, whose vectoring arithmetic is given in ``doc/sync.rst`` ("Shared
arithmetic"). Its angle ``phi`` is in units of ``2^-16`` turn, two's complement, so +90
degrees is 16384. A symbol whose ``C`` is zero gets the angle the CORDIC gives for ``(0, 0)``.

``phi`` is the phase of the received pilots relative to the expected ones, so ``oui_det``
rotates the symbol's data tones by ``-phi``.

Correction
----------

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
     - ``phi``, the common phase error in ``2^-16`` turn
   * - ``slope``
     - Phase step per tone in ``2^-16`` turn, zero until the slope fit is built

``o_corr_valid`` is high for one cycle per header or data symbol on the tone stream, in symbol
order, whether or not the tone buffer accepted the symbol. It comes 30 cycles after the beat
of the symbol's last pilot. At the beat rate of one every four cycles that is before the last
beat of the symbol, so the correction of a symbol is always out before its tone buffer entry
is complete.

Trim and slip
-------------

These outputs are not built yet and stay low. When the loops are added they will follow the
rules of ``doc/interface.rst``:

* A frequency trim derived from symbol ``n`` takes effect at sample 8 of the guard interval of
  symbol ``n+2`` and is included in the phase the loop predicts from that sample on.
  ``o_trim_idx`` will name that sample.
* A one-sample slip of the FFT window is carried by the descriptor of the first symbol whose
  window has not yet started. At most one slip is outstanding. From the request until the
  carrying symbol reaches the tracker, the fits of the symbols in between are made without the
  slip, and the threshold test counts the outstanding slip, so no second request is made.

The phase then becomes the residual after the predicted phase is removed, and ``slope`` the
fitted phase step per tone.

Reset
-----

Reset clears the capture state, the pass in progress and the output strobes. The pilot channel
copies are data and are not reset. A symbol whose tone stream is cut by reset gets no
correction.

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
     - Each symbol's terms open with its first term and close with its last, with none outside
   * - ``a_copy_tag``
     - The pilot channel copy used by a symbol carries the symbol's tag
   * - ``a_pil_index``
     - A pilot channel entry has a pilot index below ``MAX_PILOTS``
