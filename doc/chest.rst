oui_chest
=========

``oui_chest`` forms the least-squares channel estimate from the training symbols on the FFT tone
stream and keeps it in the H store, one word per used tone. The two long symbols give the
one-stream estimate for the header and the noise variance. The MTF symbols give the estimate
of every stream for the data. ``oui_sqrd`` reads the store in the ready order while the last
training symbol is still leaving the FFT, and ``oui_trk`` receives its own copy of the pilot
tones.

Notation
--------

A tone beat carries the four antennas of one FFT bin ``b`` of one symbol, with the symbol's
descriptor and block exponent ``e``. A beat value ``Y`` stands for ``Y * 2^e`` in the units of
a tone word at exponent 0. Only beats of used tones are used (``doc/interface.rst``, Packet
format), and ``u`` is the used-tone index of the beat's bin in the descriptor's bandwidth.
Beats of header and data symbols are ignored.

The house rounding is used throughout. ``rs(x, d)`` is ``(x + 2^(d-1)) >> d`` with an
arithmetic shift for ``d > 0``, and ``x`` for ``d = 0``. ``sat(x, w)`` clamps ``x`` to the
signed ``w``-bit range. ``L[u]`` is the LTF value of tone ``u`` and ``P[s][i]`` the MIMO
training cover, both from ``doc/interface.rst`` (Sequences).

Accumulators
~~~~~~~~~~~~

The H store holds, for each used tone, an accumulator ``A[u][s][a]`` for column ``s`` (0 to
``MAX_STREAMS-1``) and antenna ``a``, a signed 18-bit complex value. The accumulators are
kept without the LTF sign and without the division by the number of symbols. Both are
applied on the way out (see Read port). Every addition into an accumulator is saturated to
18 bits, re and im separately.

LTF estimate
------------

The two long symbols use column 0 only. Columns 1 and up are written as zero.

Long symbol 0 (descriptor kind LTF, index 0) with exponent ``e1`` writes its beat values,
``A[u][0][a] = Y1[u][a]``. It also starts a new packet in ``oui_chest``, so any state of an
earlier packet that did not finish is dropped.

Long symbol 1 (index 1) with exponent ``e2`` is first rotated back onto long symbol 0 by the
fine-CFO angle ``theta`` (``i_fine_angle``), which is the phase advance of the second long
symbol over the first in units of ``2 pi / 2^16``. The rotation factor ``(c, s)`` is computed
once per packet by the CORDIC below, and every value of long symbol 1 becomes

.. code-block:: text

   Z.re = rs(Y2.re * c + Y2.im * s, 14)
   Z.im = rs(Y2.im * c - Y2.re * s, 14)

which is ``Y2 * exp(-j theta)``. The two symbols are then brought to the common exponent
``E = max(e1, e2)`` and summed and differenced:

.. code-block:: text

   a = rs(Y1, E - e1)           (re and im separately)
   b = rs(Z,  E - e2)
   A[u][0][a] = sat(a + b, 18)
   D[u][a]    = a - b           (at most 18 bits, never saturates)

The LTF estimate is ``H[u][0][a] = L[u] (a + b) / 2`` at exponent ``E``, formed by the read
port with a shift of 1.

Rotation factor
~~~~~~~~~~~~~~~

``(c, s)`` are ``cos theta`` and ``sin theta`` in Q1.14, from 14 iterations of a rotation-mode
CORDIC in integer arithmetic. With ``theta`` a signed 16-bit value:

1. If bits 15 and 14 of ``theta`` differ, set ``theta' = theta - 2^15`` wrapped to 16 bits
   and ``neg = 1``. Otherwise ``theta' = theta`` and ``neg = 0``.
2. Set ``x = 39797``, ``y = 0``, ``z = theta'`` (``39797 = round(K 2^16)`` with ``K`` the
   CORDIC gain of 14 iterations, 0.6072529).
3. For ``i = 0`` to 13: if ``z >= 0``, ``x, y, z = x - (y >> i), y + (x >> i), z - T[i]``,
   otherwise ``x, y, z = x + (y >> i), y - (x >> i), z + T[i]``, with arithmetic shifts
   and all three updates taken from the old values.
4. ``c = rs(x, 2)`` and ``s = rs(y, 2)``, both negated if ``neg = 1``.

``T[i] = round(atan(2^-i) 2^16 / (2 pi))`` is 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41,
20, 10, 5, 3, 1.

The beats of long symbol 1 wait in the beat queue until ``(c, s)`` is ready. The queue holds a
whole symbol, and the CORDIC takes 16 cycles after ``i_fine_valid``, so you can send the angle
at any time before the last beat of long symbol 1. The first ``i_fine_valid`` after the first
beat of long symbol 0 is the one used.

Noise variance
--------------

The noise variance comes from the aligned difference of the two long symbols over every used
tone and antenna. The 46-bit unsigned sum

.. code-block:: text

   N = sum over u and a of (D[u][a].re^2 + D[u][a].im^2)

is exact. Each square of an 18-bit component is formed from its low 16 bits and its two high
bits, the square of the low part and the cross term in one stage and their sum in the next, so
no stage holds a multiplier wider than 16 x 16 bits. Because ``D`` holds the noise of two
symbols, ``N`` is about ``8 U sigma^2``, with ``U`` the number of used tones (114 or 56). The
normalization is a multiplication by a constant

.. code-block:: text

   o_sigma2 = min(2^32 - 1, (N * NORM + 2^19) >> 20)
   NORM = 18396 at 40 MHz, 37449 at 20 MHz      (round(2^21 / U))

``o_sigma2`` is ``sigma^2`` with 4 fraction bits (UQ28.4), in the squared units of the H word
at the LTF exponent ``E``, which ``o_sigma2_expo`` carries. It is the per-antenna variance of
the noise on one received tone. ``o_sigma2_valid`` is high for one cycle once the last beat
of long symbol 1 has been processed, together with ``o_sigma2_floor``, the ``sigma2_floor``
field of the packet context of the long symbols.

MTF estimate
------------

MTF symbol ``i`` (descriptor kind MTF, index ``i``) with exponent ``e_i`` adds into every
column. The accumulator exponent ``F`` starts at ``F = e_0`` with the accumulators taken as
zero, and each symbol moves it to ``F' = max(F, e_i)``:

.. code-block:: text

   A[u][s][a] = sat(rs(A[u][s][a], F' - F) + P[s][i] rs(Y_i[u][a], F' - e_i), 18)

for ``s`` from 0 to ``MAX_STREAMS-1``, so the cover needs no knowledge of the number of MTF
symbols while it accumulates. Symbol 0 writes ``P[s][0] Y_0`` directly. Multiplying by
``P[s][i] = -1`` negates the aligned value before the addition.

``oui_ctl`` later sends the training-complete event ``i_train`` with ``N_LTF`` (as
``n_ltf_log2``), ``Nss`` and the QR bank. The MTF estimate is then

.. code-block:: text

   H[u][s][a] = L[u] A[u][s][a] / N_LTF      at exponent F

formed by the read port with a shift of ``n_ltf_log2``, where ``F`` is the exponent after MTF
symbol ``N_LTF-1``. Only columns below ``Nss`` are meaningful.

Read port
---------

``oui_sqrd`` reads one used tone at a time with ``i_h_rd_en`` and ``i_h_rd_tone``, at most
once every four cycles, and the word arrives on ``o_h_rd_data`` ``H_RD_LAT = 8`` cycles later.
Each entry of a word is

.. code-block:: text

   H[s][a] = sat(rs(L[u] A[u][s][a], k), 16)

with ``k = 1`` for the LTF pass and ``k = n_ltf_log2`` for the MTF pass. The sign is applied
before the rounding, so ``-A`` is rounded, not ``A``.

When the ``smooth`` field of the packet context is set, the word returned for tone ``u`` is

.. code-block:: text

   S[u] = (H[u-1] + 2 H[u] + H[u+1] + 2) >> 2        (re and im separately)

where a neighbour that is not in the same contiguous half of the used tones is replaced by
``H[u]``. The halves are ``u = 0`` to ``U/2-1`` and ``U/2`` to ``U-1``, so at the four edge
tones (``u = 0``, ``U/2-1``, ``U/2`` and ``U-1``) the taps are 3/4 on the tone and 1/4 on
its one neighbour. Smoothing never crosses the DC gap or a band edge, and the result always
fits 16 bits.

Passes and progress
-------------------

The store serves one pass at a time. A pass begins in ``oui_chest`` when ``o_pass_valid`` is
high for one cycle, with the fields below, and ``o_ready_cnt`` then counts the tones of that
pass that are final.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Output
     - Header pass (LTF estimate)
     - Data pass (MTF estimate)
   * - ``o_pass_valid``
     - When the first beat of long symbol 1 is processed
     - When ``i_train`` has arrived and the first beat of MTF symbol ``N_LTF-1`` has been
       processed, whichever comes later
   * - ``o_pass.tag``
     - Packet tag of the long symbols
     - ``i_train.tag``
   * - ``o_pass.n_ltf_log2``
     - 1 (the read shift)
     - ``i_train.n_ltf_log2``
   * - ``o_pass.nss_m1``
     - 0
     - ``i_train.nss_m1``
   * - ``o_pass.qr_bank``
     - ``qr_bank`` of the long-symbol descriptor
     - ``i_train.qr_bank``
   * - ``o_pass_mtf``
     - 0
     - 1
   * - ``o_pass_expo``
     - ``E``
     - ``F``
   * - ``o_pass_bw40``, ``o_pass_smooth``
     - From the packet context
     - From the packet context

A tone is final once its last contribution is in the store and, with smoothing, so are those
of its neighbours. Because the FFT delivers the bins in bit-reversed order, the tones become
final in a fixed order for each bandwidth and smoothing setting, the ready order. It is
defined in ``doc/sqrd.rst`` together with its count table ``READY_CNT``. From the cycle of
``o_pass_valid`` on, ``o_ready_cnt`` is ``READY_CNT[bitrev7(b)]`` with ``b`` the last bin of the
pass's last symbol written so far, which is ``U`` after the last used bin. A tone counted by
``o_ready_cnt`` may be read in the same cycle. The count of the data pass includes the beats
of MTF symbol ``N_LTF-1`` processed before ``i_train`` arrived.

The header pass must have read its last tone before the first beat of MTF symbol 0 arrives,
because that beat overwrites the store. With the packet timing of ``doc/interface.rst`` that
leaves about 2,000 cycles after the pass can begin.

Pilot channel
-------------

``oui_trk`` keeps its own copy of the pilot tones of each estimate. Once every beat of the
last symbol of a pass has been written (and, for the data pass, the pass has begun),
``oui_chest`` sends one ``pilot_h_t`` per pilot, ``m = 0`` to ``MAX_PILOTS-1`` (4 at 20 MHz)
in ascending order, each with ``o_pil_valid`` high for one cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``mtf``
     - 0 for the header pass, 1 for the data pass
   * - ``tag``
     - ``o_pass.tag``
   * - ``pilot``
     - ``m``
   * - ``expo``
     - ``o_pass_expo``
   * - ``h``
     - ``H[s][a]`` of the pilot tone as the read port forms it, without smoothing, for every
       column (columns 1 and up are zero for the header pass)

Beat queue
----------

Training beats enter a queue of 128 beats in 1R1W RAM before they are written into the store.
The queue lets long symbol 1 wait for the fine-CFO angle and lets the read port of
``oui_sqrd`` take the H store whenever it asks. The store update takes the RAM read port in
every cycle that ``oui_sqrd`` does not use, so the queue never holds more than one symbol.
The first beat of long symbol 0 empties the queue.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``i_tone_valid``, ``i_tone``
     - in
     - Tone beats from ``oui_fft`` in bit-reversed bin order
   * - ``i_fine_valid``, ``i_fine_angle``
     - in
     - Fine-CFO angle between the long symbols, once per packet
   * - ``i_train_valid``, ``i_train``
     - in
     - Training-complete event
   * - ``o_pass_valid``, ``o_pass``, ``o_pass_mtf``, ``o_pass_expo``, ``o_pass_bw40``,
       ``o_pass_smooth``
     - out
     - Start of a pass and its parameters
   * - ``o_ready_cnt``
     - out
     - Tones of the ready order that are final, 0 to ``U``
   * - ``i_h_rd_en``, ``i_h_rd_tone``, ``o_h_rd_data``
     - in, in, out
     - H read port, latency ``H_RD_LAT``
   * - ``o_sigma2_valid``, ``o_sigma2``, ``o_sigma2_expo``, ``o_sigma2_floor``
     - out
     - Noise variance, once per packet
   * - ``o_pil_valid``, ``o_pil``
     - out
     - Pilot channel entries for ``oui_trk``

Reset
-----

Reset returns the pass state, the queue, the ready count and every valid output to zero. The
contents of the H store are not reset, and a read of a tone that is not final returns an
undefined word.

The registers below are reset as well, because their fields are decoded in every cycle and
masked only with a valid bit, which a netlist that starts from X does not always do. The reset
values never reach an output of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 20 10 40

   * - Register
     - Module
     - Flops
     - Reason
   * - ``beat_r`` except ``data``
     - ``oui_tone_beat_register`` (``u_in``)
     - 83
     - Descriptor, bin and marks of the input beat, decoded into the push and the used count
   * - ``sqrd_tone_r``
     - ``oui_chest``
     - 7
     - Tone of the smoothing reads on the shared read port
   * - ``skid_r[i].info``
     - ``oui_chest_queue``
     - 138
     - Beat fields of the skid entries, decoded by the update at the head

The tones of the input beat and of the skid entries, the stages of ``oui_chest_update``,
``oui_chest_read`` and ``oui_chest_noise``, and the read word of the H store are data behind
valid bits and are not reset.
