oui_sqrd
========

``oui_sqrd`` turns the channel estimate in the H store of ``oui_chest`` into the QR store that
``oui_det`` reads. For one stream it forms ``q = h/||h||`` and ``r = ||h||`` with no
regularization, so maximum-ratio combining is the one-stream case of the same detector. For
two to four streams it computes the MMSE sorted QR decomposition of the augmented matrix
``[H; sigma I]`` by modified Gram-Schmidt, as described in the 4x4 MIMO-OFDM 802.11n 600 Mbps
transceiver paper, section III.D (MIMO Decoder). Each pass reads the tones in the order in
which their estimate becomes final, so it can finish while the FFT is still delivering the last
training symbol. The noise variance from ``oui_chest`` is turned into ``sigma`` and
``1/sigma^2`` once per packet, and every reciprocal square root comes from one pipelined unit
built from a seed table and Newton steps.

QR store
--------

The QR store holds two banks. Each bank holds one ``qr_word_t`` per used tone ``u``, written
by one pass and read by ``oui_det``. Layer ``l`` is column ``l`` of the sorted decomposition.
Layer 0 is the stream picked first by the sort, which is the weakest, and the detector
starts from the last layer ``Nss-1``. With ``y`` the received tone of the four antennas,
aligned to the H exponent of the bank, the decomposition gives

.. code-block:: text

   z[l] = sum over a of conj(q[l][a]) y[a]
        = r_diag[l] x[order[l]] + sum over j > l of r_off(l, j) x[order[j]] + noise

where ``x[s]`` is the symbol of stream ``s`` at unit average power, scaled into the received
units by the channel. Layers from ``Nss`` up to ``MAX_STREAMS-1`` are written as zero, with
``order[l] = l``, so ``order`` is always a permutation of ``0`` to ``MAX_STREAMS-1``.

.. list-table:: Fields of ``qr_word_t``
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Format
     - Meaning
   * - ``q[l][a]``
     - Q1.14, signed 16-bit ``re`` and ``im``
     - Entry of the antenna rows of ``Q`` for layer ``l`` and antenna ``a``, value
       ``q[l][a] / 2^14``. For one stream it is ``h[a]/||h||``. Every entry lies in the
       range -1 to +1, and the column norm is 1 within the bound given under Accuracy.
   * - ``r_diag[l]``
     - unsigned 18-bit integer
     - Diagonal of ``R`` for layer ``l``, in the units of the H word at the bank's
       ``h_expo`` (one LSB of ``h_t``). It is at least 1 for every layer below ``Nss``. For
       one stream it is ``||h||``.
   * - ``r_gain[l]``
     - unsigned 18-bit integer
     - Gain of layer ``l`` once the MMSE bias is removed, ``r_diag[l] - sigma^2 / r_diag[l]``
       in the same units (see Sorted QR). It equals ``r_diag[0]`` for one stream.
   * - ``r_off[k]``
     - signed 18-bit integer ``re`` and ``im``
     - Entry ``r(i, j)``, ``i < j``, of ``R``, in the same units as ``r_diag``. The index is
       ``k = i (2 MAX_STREAMS - i - 1) / 2 + j - i - 1``, which for four streams orders the
       pairs (0,1), (0,2), (0,3), (1,2), (1,3), (2,3). Zero for one stream.
   * - ``order[l]``
     - 2-bit stream index
     - Stream detected on layer ``l``
   * - ``snr[l]``
     - unsigned 16-bit
     - The LLR weight of layer ``l``, ``r_diag[l] / sigma^2 = snr[l] * 2^(-snr_shift)``
       with ``sigma^2`` in the squared units of the H word and ``snr_shift`` from the bank's
       ``qr_info_t``. Zero for layers from ``Nss`` up.

The LLR weight is ``r/sigma^2`` rather than ``r^2/sigma^2`` because ``oui_det`` forms its
distances from ``z`` against constellation points scaled by ``r_diag``. Its max-log LLR of a
bit is then ``(snr[l] * 2^(-snr_shift)) * (d0 - d1)`` with ``d0 - d1`` the difference of the
nearest distances, in the units of ``z``. How ``oui_det`` applies the weight and the LLR scale
is stated in ``doc/det.rst``.

.. list-table:: Fields of ``qr_info_t`` (one per bank)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Format
     - Meaning
   * - ``tag``
     - 4-bit
     - Packet tag of the pass that wrote the bank
   * - ``mtf``
     - 1-bit
     - 0 for the header pass over the LTF estimate, 1 for the data pass over the MTF estimate
   * - ``nss_m1``
     - 2-bit
     - Stream count of the pass minus one, 0 for the header pass
   * - ``h_expo``
     - unsigned 4-bit
     - Exponent of the H estimate. A value ``v`` in H-word units is ``v * 2^h_expo`` in the
       units of a tone word at exponent 0.
   * - ``snr_shift``
     - signed 7-bit
     - Exponent of the ``snr`` field. The formula under Single-stream pass keeps it within
       -35 to +56, which the field holds without clamping or wrapping.

Read port
~~~~~~~~~

``oui_det`` reads one word per cycle at most. A read issued with ``i_qr_rd_en`` high,
``i_qr_rd_bank`` and ``i_qr_rd_tone`` (the used-tone index ``u``) in cycle ``t`` returns the
word on ``o_qr_rd_data`` in cycle ``t+2``, held until the next read returns. A read of a bank
whose ``o_qr_ready`` is low returns an undefined word, and so does a read of a tone past the
bandwidth's used tones.

Ready flags and banks
~~~~~~~~~~~~~~~~~~~~~

``oui_ctl`` names the bank of each pass. The header pass writes the bank in the ``qr_bank``
field of the LTF descriptors, and the data pass writes the bank in the training-complete
event. The tone buffer and ``oui_det`` each report the symbol they hold on ``i_tb_hold`` and
``i_det_hold`` (a valid bit, the symbol's QR bank and its packet tag). A pass into bank ``b``
begins once no symbol of another packet holds bank ``b``. A symbol of the pass's own packet
never holds the pass off, because that symbol waits for the pass. The header pass also waits
until ``1/sigma^2`` of its packet is ready, because ``sigma^2`` needs every LTF tone. While a
pass waits, the bank keeps its old contents and its ``o_qr_ready`` bit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Behaviour
   * - ``o_qr_ready[b]``
     - Falls in the cycle after a pass into bank ``b`` begins, and rises in the cycle after
       the last word of that pass is written. While it is high every used tone of bank ``b``
       holds the result of that pass.
   * - ``o_qr_info[b]``
     - Loaded together with the fall of ``o_qr_ready[b]``, so it is valid whenever
       ``o_qr_ready[b]`` is high
   * - ``o_qr_done``
     - High for one cycle, together with the rise of ``o_qr_ready``, when any pass completes

A symbol may be detected from bank ``b`` once ``o_qr_ready[b]`` is high and
``o_qr_info[b].tag`` and ``mtf`` match the symbol (``mtf`` low for header symbols), and
``oui_det`` reports that symbol on ``i_det_hold`` from the time it is waiting until its last
read of the bank. Only one pass runs at a time, and passes run in the order ``oui_chest``
starts them.

The hold is decided by comparing packet tags. The tag is four bits wide, and no symbol of a
packet sixteen packets older can still be held. An older symbol released under backpressure in
the cycle before a new symbol is accepted lets the pass begin two cycles later.

Ready order
-----------

A pass reads the tones of its estimate in the ready order, the order in which they become
final while the last training symbol leaves the FFT. The FFT delivers the bins of a symbol
in bit-reversed order, so the beat of bin ``b`` is beat number ``bitrev7(b)`` of the symbol.
The key of used tone ``u`` is the beat number of its bin, or with smoothing the largest beat
number among the bins of ``u`` and of its neighbours in the same half of the used tones
(``doc/chest.rst``, Read port). The ready order lists the used tones by ascending key, ties
broken by ascending ``u``, and ``READY_CNT[p]`` is the number of used tones whose key is at
most ``p``, for ``p = 0`` to 127.

There is one order and one count table for each bandwidth and smoothing setting. They are
generated by ``scripts/gen_ready_order.py`` into ``rtl/chest/oui_ready_order_pkg.sv``
(``READY_40``, ``READY_40_SM``, ``READY_20``, ``READY_20_SM`` and the matching ``READY_CNT_``
tables), which is committed with the script. At 40 MHz the last tone becomes final with beat
125, and at 20 MHz with beat 127.

A pass issues the read of entry ``n`` of its order once ``i_ready_cnt > n``. A one-stream pass
reads at least four cycles after its previous read and takes at least 456 cycles at 40 MHz.
A sorted pass reads only in the first cycle of each eight-cycle slot of a free-running grid and
takes at least 912 cycles.

Reciprocal square root
----------------------

One pipelined unit computes ``1/sqrt(x)`` for an unsigned 44-bit ``x >= 1``. It returns a
mantissa ``y`` and an exponent ``j`` with ``1/sqrt(x) = y 2^(-15-j)``, and the normalized
input ``m`` that the callers use to form ``sqrt(x)``.

1. Let ``p`` be the bit position of the leading one of ``x`` and ``j = p >> 1``. Then
   ``m = x << (14 - 2j)`` when ``2j <= 14``, and ``m = x >> (2j - 14)`` (truncated)
   otherwise, so ``2^14 <= m < 2^16`` and ``m / 2^14`` lies in [1, 4).
2. The seed is ``y0 = SEED[m >> 10]``, with ``SEED[i] = round(131072 / sqrt(i + 0.5))`` for
   ``i = 16`` to 63, the value of ``1/sqrt`` at the middle of each interval in UQ1.15. The
   table runs from 32268 at ``i = 16`` to 16448 at ``i = 63``.
3. Two Newton steps follow, each computing from ``y``:

   .. code-block:: text

      t  = (y * y + 2^14) >> 15
      v  = 3 * 2^14 - ((m * t + 2^14) >> 15)
      y' = min(65535, (y * max(v, 0) + 2^14) >> 15)

The result ``y`` is the value after the second step. With ``y`` in UQ1.15 the first line is
``y^2``, the second ``3 - m y^2`` in UQ2.14, and the third ``y (3 - m y^2) / 2``. The seed is
within 1.6% of the true value, and after two steps ``y 2^(-15-j) sqrt(x)`` lies within
``2^-13`` of 1 over the whole input range, a bound the unit testbench checks.

Noise terms
-----------

``sigma^2`` is the variance of the complex noise on one received tone of one antenna,
``E|n|^2`` with both axes together. Once per packet, when ``i_sigma2_valid`` is high, it is
floored and turned into ``sigma`` and ``1/sigma^2``:

.. code-block:: text

   x      = max(i_sigma2, 16 * i_sigma2_floor, 1)      (UQ28.4, H-word units squared)
   y, j, m = rsqrt(x)
   sigma  = min(2^20 - 1, (m * y + 2^(26-j)) >> (27 - j))      (UQ16.4)
   w      = y * y
   if w >= 2^29:  inv_m = min(65535, (w + 2^13) >> 14),  inv_e = 12 + 2j
   else:          inv_m = min(65535, (w + 2^12) >> 13),  inv_e = 13 + 2j

so that ``1/sigma^2 = inv_m 2^(-inv_e)`` in the H-word units of the LTF exponent
``i_sigma2_expo``, and ``sigma`` gives the augmented rows of the sorted QR. The floor field
counts whole H-word units squared, and ``16 * floor`` is the floor in the units of
``i_sigma2``. The floor keeps ``1/sigma^2`` finite for a noise-free input and bounds the LLR
weight of the strongest tones. For the sorted QR it also bounds every ``r_kk`` from below, so
a rank-deficient channel still gives finite LLRs. The reset value of 16 (a noise amplitude of
4 LSB, about 72 dB below a full-scale H entry) leaves every realistic noise level untouched.

The terms are ready 22 cycles after ``i_sigma2_valid``, and they stay in use for every pass
until the next ``i_sigma2_valid``. A header pass request marks them stale until the noise
variance of its packet has been converted, so the header pass waits for them.

Single-stream pass
------------------

A pass with ``nss_m1 = 0`` uses column 0 of the H word, ``h[a] = H[0][a]`` for antennas 0 to
3, as returned by the read port of ``oui_chest``. Every tone is computed the same way:

.. code-block:: text

   n2   = sum over a of (h[a].re^2 + h[a].im^2)                (34-bit, exact)
   y, j, m = rsqrt(max(n2, 1))
   q[0][a].re = sat((h[a].re * y + 2^j) >> (j + 1), 16)          (Q1.14, same for im)
   r_diag[0]  = max(1, min(2^18 - 1, (m * y + 2^(28-j)) >> (29 - j)))
   snr[0]     = min(65535, (r_diag[0] * inv_m + 2^16) >> 17)

``q`` is ``h y 2^(-15-j)`` in Q1.14, ``r_diag`` is ``sqrt(n2)`` rounded, ``r_gain[0] = r_diag[0]``
and ``snr`` is ``r_diag / sigma^2``. All other layers, ``r_off`` and ``snr`` entries are zero
and ``order`` is ``0, 1, 2, 3`` (``0, 1`` in the two-stream build). The exponent of the pass is

.. code-block:: text

   snr_shift = inv_e - 17 + 2 (i_sigma2_expo - h_expo)

with ``h_expo`` the ``i_pass_expo`` of the pass, because ``sigma^2`` was measured at the LTF
exponent. For the header pass the last term is zero. Because ``x`` is below ``2^32``, ``j`` is
at most 15 and ``inv_e`` lies in 12 to 43, and with both exponents in 0 to 15 the shift lies
in -35 to +56.

Passes and banks
----------------

``oui_sqrd`` takes one pass request at a time from ``i_pass_valid`` and holds it until it can
begin, as described under Ready flags and banks. For a data pass the noise terms are always
ready, because they come from the long symbols. The ``o_qr_info`` of the bank is loaded with
the tag, ``mtf``, ``nss_m1``, ``h_expo = i_pass_expo`` and ``snr_shift``. The pass then reads
the tones in the ready order and writes each result to the bank at address ``u``. A
one-stream result is written 35 cycles after its read is issued, so the one-stream pass at
40 MHz takes at least 4 x 113 + 36 = 488 cycles from its first read. You must not send a new
pass request before the previous pass has completed.

Sorted QR
---------

A pass with ``nss_m1 > 0`` computes the MMSE sorted QR decomposition of the augmented matrix
by modified Gram-Schmidt. The ``Nss = nss_m1 + 1`` streams occupy slots ``s = 0`` to
``Nss-1``, and slots from ``Nss`` up are empty. Entries are signed with 2 fraction bits
(units of a quarter H-word LSB) and 20 bits wide. ``rs`` and ``sat`` are the rounding shift
and saturation of ``doc/chest.rst`` (Notation), and every product is exact before them.

Augmented matrix
~~~~~~~~~~~~~~~~

With ``d = i_sigma2_expo - h_expo``, ``sigma`` the UQ16.4 value of Noise terms and ``x`` the
floored input of its reciprocal square root, the pass forms once

.. code-block:: text

   sigma_v = min(2^19 - 1, sigma << (d - 2))   if d >= 2,   else rs(sigma, 2 - d)
   floor_v = min(2^44 - 1, x << 2d)            if d >= 0,   else rs(x, -2d)

which are ``sigma`` and ``sigma^2`` in the units of the entries. Each tone gives eight rows
of four slots,

.. code-block:: text

   a[r][s]   = 4 H[s][r]                      rows r = 0 to 3, slots s < Nss
   a[4+t][s] = sigma_v if s = t, else 0       rows 4 to 7, slots s < Nss (real)

and zero in the empty slots. The starting norms are ``n[s] = sum over rows of |a[r][s]|^2``,
exact in 44 bits, and the empty slots are marked done.

Column steps
~~~~~~~~~~~~

Step ``k``, for ``k = 0`` to ``Nss-1``, takes these actions in order.

1. Pick the pivot ``p``, the slot that is not done with the smallest ``n[p]``, the lowest slot
   on a tie, and set ``order[k] = p``.
2. Accumulate ``P[s] = sum over rows of conj(a[r][p]) a[r][s]`` for every slot, exact in
   44 bits per component. ``P[p]`` is the norm of the pivot accumulated afresh.
3. Take ``y, j, m = rsqrt(max(P[p].re, floor_v, 1))`` and form

   .. code-block:: text

      r_diag[k] = max(1, min(2^18 - 1, (m y + 2^(30-j)) >> (31 - j)))
      r_gain[k] = max(0, r_diag[k] - rs(rs(floor_v, j) y, 17))
      snr[k]    = min(65535, (r_diag[k] inv_m + 2^16) >> 17)

   The subtracted term is ``sigma^2 / r_kk`` in H-word units, with ``sigma^2`` the floored
   value ``floor_v``.

4. For every slot ``s`` that is not done and not ``p``, form the entry of ``R`` in entry units

   .. code-block:: text

      c[s]   = rs(P[s], j)                          (re and im)
      rv[s]  = sat(rs(c[s] y, 15), 23)              (re and im)

   and ``rv[s] = 0`` for the other slots. Then ``n[s] = max(0, n[s] - rv[s].re^2 -
   rv[s].im^2)`` for those slots, and ``p`` is marked done. The downdated norms serve the next
   pivot only.
5. For every row, ``g[r] = sat(rs(2 a[r][p] y, j), 18)`` (re and im, Q1.16), and for every slot
   ``s`` that is not done

   .. code-block:: text

      a[r][s] = sat(a[r][s] - rs(rv[s] g[r], 16), 20)     (complex product, re and im)

   while ``a[r][p]`` becomes zero. Column ``k`` of ``Q1`` is ``q[k][a] = sat(rs(g[a], 2), 16)``
   for the antenna rows ``a = 0`` to 3.

The entries of ``R`` above the diagonal are ``r_off(l, k) = sat(rs(rv_l[order[k]], 2), 18)``
for ``l < k``, with ``rv_l`` the ``rv`` of step ``l``, which puts them in H-word units. Layers
from ``Nss`` up are zero with ``order[l] = l``, and so are their ``r_off`` entries.

Structure
~~~~~~~~~

The H word of a tone enters a norm stage, which forms the starting norms and the first pivot
and streams the eight rows one per cycle through one stage group per column step. Reads are
issued on a fixed eight-cycle grid. Each step accumulates ``P`` as the rows go in, writes
them to a row buffer of 1R1W RAM, and reads them back once ``rv`` is known, about 30 cycles
later. The norms, the stream order and the entries of ``R`` found so far travel with the tone
through a small 1R1W RAM in each step. A step passes row ``r`` on 38 cycles after it took it,
which is 6 modulo 8, so the four steps use the shared reciprocal square root in four
different cycles of the tone slot. Each step writes its own layer of the QR store, whose
words are split into one RAM per layer and read in parallel, so the read port stays as stated
under QR store. The RAM of layer ``l`` holds only the ``l`` entries ``r_off(j, l)``, ``j < l``,
that the layer can have, and a read returns the others as zero.

A tone's last layer is written 168 cycles after its read (92 in the two-stream build). In the
ready order the last of 114 tones is read about 1,210 cycles after the last training sample, so
the pass ends at about 1,385 cycles, before the first data symbol leaves the FFT at about 1,460
cycles with the 0.4 us GI.

Column slots
~~~~~~~~~~~~

Step ``k`` can only work on the columns that are not yet done, which are its pivot and
``MAX_STREAMS - k - 1`` others, so it holds ``W = MAX_STREAMS - k`` column positions and no
more. The mathematics above is written on the stream index ``s``. The hardware works on
positions, and each position carries the stream index of its column with the tone.

In the norm stage, position ``i`` holds stream ``i``, and the empty streams of a pass with
fewer than ``MAX_STREAMS`` streams are marked done. The norm stage hands step 0 its ``W``
positions and the pivot index among them, and every step does the same for the step after it.
Step ``k`` permutes the positions in its input register, with the pivot index taken with row 0
and held for rows 1 to 7:

- Position 0 takes the pivot.
- Position ``1 + i`` takes the ``i``-th position other than the pivot, in ascending position
  order.

Each position is filled by one multiplexer on the pivot index, without a search. Step ``k``
passes on positions 1 to ``W - 1`` only, so the pivot it took never reaches the next step.

Every position carries its column's entries, its downdated norm, its done mark, its stream
index and the entries ``rv`` that the earlier steps formed for that column, the entry of step
``l`` at index ``l``. Because the positions other than the pivot keep their relative order,
and the norm stage puts the streams in ascending order, the positions stay in ascending
stream order. The pivot search takes the lowest position on a tie, and therefore the lowest
stream, as stated under Column steps. Empty streams sit behind every live one and
are never picked. When no position is live, the search returns position 0 and the
permutation leaves the order as it is.

With the pivot in position 0, step ``k`` has these products:

- ``P[p]`` is the pivot norm, accumulated from the two squares of ``a[r][p]``, because its
  imaginary part is zero.
- ``P``, ``c``, ``rv``, the downdate squares and the row update exist for positions 1 to
  ``W - 1`` only, because ``rv[p]`` is zero and the pivot column becomes zero.
- ``g`` and ``q`` come from position 0 without a multiplexer.

The last step, ``k = MAX_STREAMS - 1``, holds its pivot alone (the second step of the
two-stream build). It has no row update and passes nothing on.

Step ``k`` writes ``order[k]`` as the stream index of its position 0, ``r_diag[k]``,
``r_gain[k]``, ``snr[k]`` and ``q[k]`` from position 0, and ``r_off(l, k)`` for ``l < k`` from
the ``rv`` entries that position 0 carries. A step of a pass with ``Nss <= k`` finds no live
column and writes the zero layer with ``order[k] = k``, so layers from ``Nss`` up still carry
``order[l] = l``.

No result changes with the positions. Every product, rounding and comparison of a column is
the same as on its stream slot, only the place where it is computed moves. The multipliers of
each step, counted as ``oui_sqrd_mul`` instances in the Yosys elaboration (a complex product
is four), are:

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Step
     - Positions (default build)
     - Multipliers (default build)
     - Positions (two-stream build)
     - Multipliers (two-stream build)
   * - 0
     - 4
     - 40
     - 2
     - 16
   * - 1
     - 3
     - 28
     - 1
     - 4
   * - 2
     - 2
     - 16
     -
     -
   * - 3
     - 1
     - 4
     -
     -

Each step also has four inline partial products for ``g`` and the product ``m y``, which the
table does not count. Before this layout every step had 50 in the default build and 26 in the
two-stream build.

Pipeline
~~~~~~~~

For 400 MHz every register stage of the unit holds at most one multiplier or one adder wider
than 16 bits. A product wider than 16 by 16 bits is split over two stages, the partial
products of the low and high half of one operand in the first and their shifted sum in the
second (``oui_sqrd_mul``), and a complex product takes three stages, the partial products,
the four real products and the two sums (``oui_sqrd_cmul``). A variable shift, rounding or
clamp that follows a product has its own stage, and a rounding ``rs(x, d)`` with a variable
``d`` is split into the bias ``x + 2^(d-1)`` and the shift. Because every result is exact
before its rounding, the pipeline changes no bit of any result. Valid and payload
delay lines are built from ``oui_delay``. A column step is ``oui_sqrd_step``, which carries
the rows, accumulates ``P`` and updates the rows, and ``oui_sqrd_coef``, which asks the shared
unit and forms the per-tone terms ``rv``, ``r_diag``, ``r_gain``, ``snr`` and the squared
entries of the downdate. The product ``r_diag inv_m``, its rounding and its clamp to ``snr``
are one module, ``oui_sqrd_snr``, which both ``oui_sqrd_coef`` and the one-stream path use.

In a column step, with row 0 entering in cycle 0, the paths are:

.. list-table::
   :header-rows: 1
   :widths: 24 12 40 24

   * - Path
     - Stages
     - Stages in order
     - Result in cycle
   * - Permutation
     - 1
     - One multiplexer per position on the pivot index, into the input register
     - Row ``r`` in ``r + 1``
   * - ``conj(a[r][p]) a[r][s]`` and ``P``
     - 4
     - Partial products, products, sums, accumulation, the pivot norm from two squares in
       the same stages
     - ``P`` complete in 12
   * - Request of the shared unit
     - 1
     - Clamp of the pivot norm by ``floor_v``
     - Asked in 13, answer ``R`` in 30
   * - ``c = rs(P, j)``, ``rs(floor_v, j)``
     - 3
     - ``j`` from the leading one (as in the shared unit), bias, shift
     - 16, while the shared unit runs, then held in a two-entry buffer until ``R``
   * - ``rv``
     - 3
     - Partial products and product ``c y`` (44 by 16), rounding and saturation
     - ``R + 3``
   * - ``r_diag``
     - 3
     - ``m y``, bias, shift and clamp
     - ``R + 3``
   * - ``r_gain``
     - 4
     - Partial products and product ``rs(floor_v, j) y`` (24 by 16), rounding, difference
     -
   * - ``snr``
     - 3 after ``r_diag``
     - Partial products and product ``r_diag inv_m`` (18 by 16), rounding and clamp
     - ``R + 6``
   * - Downdate and next pivot
     - 3 after ``rv``, then 2
     - Partial products and squares of ``rv`` (23 by 23), sum, then the downdate and the next
       pivot, with all pairs of positions compared at once
     - Downdate in ``R + 6``, next pivot in ``R + 7``
   * - ``g``
     - 3
     - ``a[r][p] y`` (20 by 16), bias, shift and saturation
     - ``R + 1`` to ``R + 3`` for row 0
   * - Row update
     - 5
     - Partial products, products, sums (23 by 18), rounding, subtraction and saturation
     - Row 0 leaves in ``R + 8 = 38``

The rounding of ``P`` by ``j`` runs while the shared unit computes ``y`` rather than after its
answer, which holds the step latency at 38 cycles. The other paths of the unit are:

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Path
     - Cycles
     - Stages in order
   * - Norm stage
     - 6
     - Squares of every entry, and their sum in separate stages, ``sigma_v^2`` (20 by 20) over
       two stages, and the first pivot with all pairs compared at once
   * - One-stream path
     - 6 after the answer of the shared unit
     - ``h y`` and ``m y``, the rounding biases, the shifts and clamps of ``q`` and ``r_diag``,
       and the product ``r_diag inv_m`` over two stages with its rounding and clamp
   * - Noise terms
     - 3 after the answer of the shared unit
     - ``y^2`` and ``m y``, the biases, the shifts and clamps
   * - ``sigma_v`` and ``floor_v``
     - 3 from a change of the noise terms or the pass exponent
     - The exponent difference, the shifts up and the biases, the shifts down and the clamps
   * - Shared reciprocal square root
     - 17
     - One multiplier or one adder in each stage

Accuracy
--------

The unit testbench (``make test-unit-sqrd``) is built and run on the default and the minimum
build, with the same scenarios and seeds. It compares the one-stream pass and the reciprocal
square root with a double-precision computation on the same inputs. It checks
``|y 2^(-15-j) sqrt(x) - 1| <= 2^-13``, ``| |q|^2 - 1 | <= 2^-11`` for ``n2 >= 2^16``,
``|r_diag - sqrt(n2)| <= 1 + 2^-13 sqrt(n2)``, ``r_diag >= 1`` and a relative ``snr`` error
within ``2^-10`` plus one LSB.

The sorted pass is checked bit for bit against an integer model of Sorted QR, and that model
against a double-precision decomposition of the same augmented matrix in the same column
order, on 8 cases per build (114 tones in the default build and 56 in the minimum build).
Let ``s`` be the largest column norm of the matrix and ``c = s / min r_kk`` the spread of the
layers. The checks and the worst values seen by ``make test-unit-sqrd`` on both builds are:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Bound
     - Worst seen
   * - ``r_diag`` and ``r_off``
     - ``2 + 2^-9 s``
     - ``1.1e-3 s``
   * - ``q``, when ``c <= 64``
     - ``2^-13 + 2^-9 c``
     - inside the bound
   * - ``Q^H Q - I`` of the augmented ``Q``, largest entry, when ``c <= 64``
     - ``2^-9 c``
     - ``1.3e-3 c``
   * - ``order``
     - a permutation
     - always

The reciprocal square root, good to about ``2^-13.7``, dominates these errors, so a layer
much weaker than the strongest column (a nearly rank deficient channel, ``c > 64``, which
the test draws on purpose for about 15% of its tones) has ``r_kk`` and ``q`` dominated by
rounding. Its ``r_kk`` never falls below the ``sigma^2`` floor, so its LLRs stay finite.

Reset
-----

Every valid, state, pointer and count register of the unit has a synchronous reset. Registers
that carry the payload of a tone have none. Some of them hold a control field, and every
decision that reads one is qualified by a valid bit that is reset or by a load that precedes
it, so an unknown value before the first load cannot reach a decision. These registers are:

.. list-table::
   :header-rows: 1
   :widths: 34 28 38

   * - Register
     - Control field
     - Qualified by
   * - Read tag delay of ``oui_sqrd``
     - Bank, last mark and tone of a read
     - Its own valid, ``rd_valid``
   * - ``next_tone_r``
     - H read address
     - ``o_h_rd_en``, and it is loaded in every cycle from reset registers
   * - Tag delay of the shared reciprocal square root
     - Requester and the one-stream tone metadata
     - Its own valid
   * - Row index delays of each step
     - Row index
     - The valid of the same delay line
   * - ``pivot_held_r`` of each step
     - Pivot index of rows 1 to 7
     - Loaded with row 0 of the same tone
   * - Side RAM, ``side_r``, ``side_held_r`` and ``layer_meta_r`` of each step
     - Bank, last mark and tone of a layer
     - ``o_layer_valid`` of the step, and the pass completion that reads it
   * - Two-entry buffer of ``oui_sqrd_coef``
     - Exponent ``j`` and the active mark of a tone
     - The pointers of the buffer, which are reset

The row index that a step passes on (``out_idx_r``) is reset. The next step loads it in every
cycle into its own row index register, so without the reset that register would be unknown
after reset for steps 1 and up. It reached no decision without its valid, and no result
changes. The bank and tag of ``i_tb_hold`` and ``i_det_hold`` can be unknown until the first
symbol, and the unit reads them only together with their valid bit.

The sums of ``P`` in each step (``pivot_sum_r`` and the ``sum_re_r`` and ``sum_im_r`` of every
other position) are reset too, although they are data. Each is restarted at row 0 by
``(row == 0) ? 0 : sum``, and a mapped adder need not mask every bit of an unknown old sum
with that select, so a netlist started from X could carry the unknown into the first tone's
``R`` and ``Q``. The resets cost 176 flops in the two-stream build and 704 in the default
build.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Description
   * - ``i_pass_valid``, ``i_pass``, ``i_pass_mtf``, ``i_pass_expo``, ``i_pass_bw40``,
       ``i_pass_smooth``
     - in
     - Pass request from ``oui_chest``
   * - ``i_ready_cnt``
     - in
     - Final tones of the ready order
   * - ``o_h_rd_en``, ``o_h_rd_tone``, ``i_h_rd_data``
     - out, out, in
     - H read port of ``oui_chest``
   * - ``i_sigma2_valid``, ``i_sigma2``, ``i_sigma2_expo``, ``i_sigma2_floor``
     - in
     - Noise variance of the packet and its floor
   * - ``i_tb_hold``, ``i_det_hold``
     - in
     - Valid, QR bank and packet tag of the symbol held by the tone buffer and by ``oui_det``
   * - ``i_qr_rd_en``, ``i_qr_rd_bank``, ``i_qr_rd_tone``, ``o_qr_rd_data``
     - in, in, in, out
     - QR read port, two cycles
   * - ``o_qr_ready``, ``o_qr_info``, ``o_qr_done``
     - out
     - Bank state
