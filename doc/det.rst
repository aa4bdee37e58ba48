oui_det
=======

``oui_det`` turns the tones of a header or data symbol into LLR beats. It starts a symbol once
the tone buffer of ``oui_fft`` holds all of it, the phase correction of ``oui_trk`` for that
symbol has arrived and the QR bank named in its descriptor is ready. It then reads the data
tones in ascending tone order together with their QR store words, forms one row of
``Q1^H y`` per cycle with four complex multipliers, aligns the result to the exponent of the
channel estimate, rotates it by the tracked phase and computes max-log LLRs against the
constellation scaled by ``r``. The LLRs are weighted by the SNR term of the QR store and the
packet's LLR scale, rounded and saturated to six bits, and written to the elastic buffer of
``oui_ctl`` on a credit basis, so the pipeline itself never stalls.

For one stream the QR store holds ``q = h/||h||`` and ``r = ||h||``, so the row is
``h^H y / ||h||`` and the detector performs maximum-ratio combining, as in *Design and ASIC
implementation of a 4x4 MIMO-OFDM 802.11n 600 Mbps transceiver* (section III.D, MIMO
Decoder), where MRC and the SQRD-MMSE SIC decoder share the same hardware.

For two to four streams the rows are detected by successive interference cancellation (SIC)
on the MMSE sorted QR decomposition of ``oui_sqrd``. The strongest layer is detected first,
its decision is cancelled from the layers below, and each layer is sliced with the
bias-removed gain of the MMSE decomposition. SIC sits between the rotation and the LLR stage,
one physical stage per layer, and changes nothing for one stream.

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
   * - ``i_tb_sym_valid``
     - in
     - 1
     - The tone buffer holds a complete symbol (Full state of ``doc/fft.rst``)
   * - ``i_tb_sym_desc``, ``i_tb_sym_expo``
     - in
     - ``sym_desc_t``, 4
     - Descriptor and exponent of that symbol
   * - ``o_tb_release``
     - out
     - 1
     - One-cycle pulse, the symbol has been read
   * - ``o_tb_rd_en``, ``o_tb_rd_bin``
     - out
     - 1, 7
     - Tone buffer read and bin, data two cycles later on ``i_tb_rd_data``
   * - ``i_tb_rd_data``
     - in
     - ``tone_word_t``
     - Four antennas of the bin
   * - ``i_corr_valid``, ``i_corr``
     - in
     - 1, ``trk_corr_t``
     - Phase correction of one symbol
   * - ``o_qr_rd_en``, ``o_qr_rd_bank``, ``o_qr_rd_tone``
     - out
     - 1, 1, 7
     - QR store read of used tone ``u``, data two cycles later on ``i_qr_rd_data``
   * - ``i_qr_rd_data``
     - in
     - ``qr_word_t``
     - QR store word
   * - ``i_qr_ready``, ``i_qr_info``
     - in
     - 2, ``qr_info_t`` x 2
     - Per bank, the pass is complete, and its tag, kind, stream count and exponents
   * - ``o_hold``
     - out
     - ``bank_hold_t``
     - Valid, QR bank and packet tag of the symbol that waits or is read
   * - ``i_credit_ret``
     - in
     - 1
     - One pulse per beat leaving the elastic buffer
   * - ``o_llr_valid``, ``o_llr``
     - out
     - 1, ``llr_beat_t``
     - LLR beat, at most one per cycle
   * - ``o_err_valid``, ``o_err_energy``
     - out
     - 1, 32 x ``MAX_STREAMS``
     - Error energy per stream of one symbol

Every output is driven from a register.

Symbols
-------

Start
~~~~~

The detector is idle until it starts a symbol. It starts the symbol held in the tone buffer in
a cycle in which all of these hold:

* ``i_tb_sym_valid`` is high and the detector has not yet started this symbol,
* the oldest correction it holds has the ``tag``, ``kind`` and ``idx`` of ``i_tb_sym_desc``
  (``tag`` compared with ``desc.ctx.tag``),
* for ``b = desc.qr_bank``, ``i_qr_ready[b]`` is high, ``i_qr_info[b].tag`` equals the
  symbol's tag and ``i_qr_info[b].mtf`` is high for a data symbol and low for a header symbol.

At the start the detector takes the descriptor, the exponent ``e_y = i_tb_sym_expo``, the
correction and the bank's ``h_expo`` and ``snr_shift`` for the whole symbol. A header symbol is
always detected as one stream of BPSK. A data symbol uses ``Nss = desc.nss_m1 + 1`` and the
modulation ``desc.modu``. The symbol ends with its release, and the detector is idle again
from the next cycle.

Corrections
~~~~~~~~~~~

``oui_trk`` sends one correction for every header and data symbol, including the symbols the
tone buffer drops, in symbol order. The detector keeps up to four of them in arrival order and
applies to each symbol the correction with its own tag, kind and index. The others are
discarded by these rules, which never discard a correction that a symbol in the tone buffer
still needs:

* A correction that arrives in the cycle a symbol starts, or while the detector is reading a
  symbol, is discarded, because its symbol reached the tone buffer while the buffer was busy
  and was dropped.
* When a symbol starts, its correction is taken and every correction queued behind it is
  discarded, for the same reason.
* While ``i_tb_sym_valid`` is high and the detector is idle, an oldest correction that does
  not match the symbol in the buffer is discarded, one per cycle.
* A correction that arrives while four are held is discarded.

QR banks
~~~~~~~~

``o_hold`` is valid in the cycle after any cycle in which ``i_tb_sym_valid`` is high and the
detector is idle, with the bank and tag of that symbol, and from the cycle after the start of a
symbol until the cycle after its release, with the bank and tag of the symbol being read.
Together with ``o_tb_hold`` of ``oui_fft`` this keeps a QR pass of another packet away from a
bank that a waiting or unread symbol still uses.

Tones
~~~~~

After the start the detector reads the data tones ``d = 0, 1, ...`` in ascending tone order,
108 at 40 MHz and 52 at 20 MHz (``desc.ctx.bw40``, always 20 MHz in the build with
``BW40_EN = 0``), skipping the pilots. For data tone ``d``
with signed tone number ``k`` and used tone index ``u`` (``doc/interface.rst``) it reads bin
``k mod 128`` of the tone buffer and word ``u`` of QR bank ``desc.qr_bank``, both in the same
cycle. A tone takes ``Nss`` cycles, one per row of ``Q1^H y``. One tone enters in every
cycle for one stream and every ``Nss`` cycles otherwise. The rows of a tone are formed in
layer order from ``l = Nss-1`` down to 0, which is the detection order.

Credit
~~~~~~

The detector counts the free places of the elastic buffer that no beat has claimed. The count
is ``LLR_BUF_DEPTH`` after reset. A tone enters the pipeline (its reads are issued) only in a
cycle in which the count at the start of the cycle is at least ``Nss``, which covers every beat
already in flight plus the tone's own, so the pipeline never stalls and never writes to a full
buffer. The count drops by ``Nss`` when a tone enters and rises by one for every
``i_credit_ret`` pulse. A return and an entry in the same cycle both take effect. If the credit
is short the tone waits, and reading resumes with it once the credit is there.

Release
~~~~~~~

``o_tb_release`` is high for one cycle, in the cycle after the reads of the last data tone
are issued. The tone buffer is then free for the next symbol while the last tones are still in
the pipeline.

Arithmetic
----------

The steps below are applied to every data tone of a symbol in this order. ``>>`` is the
arithmetic shift right, every rounding adds half an LSB before the shift, and ``sat_W(x)``
clamps ``x`` to ``-2^(W-1)`` and ``2^(W-1) - 1``. Products and sums not marked otherwise are
exact.

Row of Q1^H y
~~~~~~~~~~~~~

With ``y[a]`` the tone of antenna ``a`` (16-bit ``re`` and ``im``) and ``q[l][a]`` the Q1.14
entries of layer ``l`` of the QR word, the row of layer ``l`` is

.. code-block:: text

   S    = sum over a = 0..3 of conj(q[l][a]) y[a]
   z.re = sat_18((S.re + 2^13) >> 14)
   z.im = sat_18((S.im + 2^13) >> 14)

For one stream ``l = 0``, and ``z`` is ``h^H y / ||h||`` in the units of the tone word.

Exponent alignment
~~~~~~~~~~~~~~~~~~

``z`` is moved to the units of the H word at the bank's exponent, which are the units of
``r_diag``. With ``D = e_y - h_expo`` (-15 to +15):

.. code-block:: text

   D >= 0:  zA = sat_20(z * 2^D)
   D <  0:  zA = (z + 2^(-D-1)) >> -D

for ``re`` and ``im`` alike.

Phase rotation
~~~~~~~~~~~~~~

The tracked phase of tone ``k`` is ``theta = (phase + slope * k) mod 2^16`` in ``2^-16``
turn, with ``phase`` and ``slope`` from the symbol's correction. Because the rotation is common to
the antennas of a tone, it is applied to ``zA``. ``oui_sincos`` (``PHASE_W = 16``,
``OUT_W = 16``, arithmetic in ``doc/sync.rst``, "Shared arithmetic") gives ``cs`` and ``sn``
for ``theta``, and

.. code-block:: text

   v.re = (zA.re cs + zA.im sn + 2^14) >> 15
   v.im = (zA.im cs - zA.re sn + 2^14) >> 15

which is ``zA exp(-j theta)``. ``|v|`` stays below ``2^20``, so ``v`` is exact in 21 bits.

Interference cancellation
~~~~~~~~~~~~~~~~~~~~~~~~~

Layer ``l`` of the MMSE decomposition is ``v[l] = g[l] x[order[l]] + sum over j > l of
r(l, j) x[order[j]]`` plus the residue of the layers below and noise, where
``g[l] = r_ll - sigma^2 / r_ll`` is the bias-removed gain. The layers are detected from
``l = Nss-1`` down to 0. For one stream there is nothing to cancel and ``v~[0] = v[0]``.

The gain of layer ``l`` in H-word units is ``rg = r_diag[0]`` for one stream and
``rg = r_gain[l]`` from the QR word for ``Nss > 1``. It sets the half spacing of the layer:

.. code-block:: text

   d[l] = (rg Aq + 2^14) >> 15

with ``Aq`` from the table under LLRs. The decision of a layer is the nearest level per axis.
For an axis value ``x`` of ``v~[l]`` with ``a = |x|`` the level magnitude ``n`` is 1 for BPSK
and QPSK, 1 if ``a <= 2d`` else 3 for 16-QAM, and 1, 3, 5 or 7 for 64-QAM as ``a <= 2d``,
``<= 4d``, ``<= 6d`` or above. The level is ``lev = -n`` if ``x < 0`` and ``+n`` otherwise,
and the Q level of BPSK is 0. Write ``lev[j]`` for the complex level of layer ``j``.

The entries of ``R`` above the diagonal are scaled to level units once per tone and pair,

.. code-block:: text

   e(l, j).re = (r_off(l, j).re Aq + 2^14) >> 15
   e(l, j).im = (r_off(l, j).im Aq + 2^14) >> 15

and layer ``l`` is cancelled with the decisions of every layer above it,

.. code-block:: text

   t     = sum over j = l+1 .. Nss-1 of e(l, j) lev[j]          (complex, exact)
   v~[l] = sat_21(v[l] - t)                                     (re and im)

The decision of layer ``l`` is taken from ``v~[l]`` and ``d[l]``. The LLRs and the error
energy of stream ``order[l]`` are computed from ``v~[l]``, ``d[l]`` and ``snr[l]`` as stated
for one stream below, with ``v~[l]`` in place of ``v``.

LLRs
~~~~

The LLR of a bit is the max-log ratio ``(D0 - D1) / sigma^2``, where ``D0`` and ``D1`` are the
smallest squared distances from ``z`` to ``r x`` over the points ``x`` whose bit is 0 and 1,
so a positive LLR means the bit is more likely one. With the Gray mapping of
``doc/interface.rst`` it separates into I and Q, and each axis is a piecewise-linear function
of the axis value and of the half spacing ``d`` of the scaled constellation. No divider is
needed, because ``v`` is compared with multiples of ``d`` and the weight ``r / sigma^2`` comes
from the QR store. For a layer of the SIC the distances are taken to ``g[l] x``, and the
residue has the variance ``sigma^2 g[l] / r_ll`` of the unbiased MMSE output, so the weight is
still ``r_ll / sigma^2``.

The level scale ``A`` of the modulation is held as ``Aq = round(2^15 A)``:

.. list-table::
   :header-rows: 1

   * - Modulation
     - ``A``
     - ``Aq``
     - Bits per axis
   * - BPSK
     - 1
     - 32768
     - 1 (I only)
   * - QPSK
     - ``1/sqrt(2)``
     - 23170
     - 1
   * - 16-QAM
     - ``1/sqrt(10)``
     - 10362
     - 2
   * - 64-QAM
     - ``1/sqrt(42)``
     - 5056
     - 3

With ``d = d[l]`` from Interference cancellation (unsigned, below ``2^18``) and the weight
``w = snr[l]`` from the QR word,

.. code-block:: text

   c = (w Aq + 2^14) >> 15        unsigned 16-bit

For each axis value ``x`` (``v~.re``, and ``v~.im`` except for BPSK) let ``neg = (x < 0)`` and
``a = |x|``. The axis function ``g`` of each bit is

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Modulation
     - Bit on the axis
     - ``g``
   * - BPSK, QPSK
     - sign
     - ``a``
   * - 16-QAM
     - sign
     - ``a`` if ``a <= 2d``, else ``2a - 2d``
   * - 16-QAM
     - second
     - ``2d - a``
   * - 64-QAM
     - sign
     - ``a`` if ``a <= 2d``, ``2a - 2d`` if ``a <= 4d``, ``3a - 6d`` if ``a <= 6d``,
       else ``4a - 12d``
   * - 64-QAM
     - second
     - ``6d - 2a`` if ``a <= 2d``, ``4d - a`` if ``a <= 6d``, else ``10d - 2a``
   * - 64-QAM
     - third
     - ``a - 2d`` if ``a <= 4d``, else ``6d - a``

Each ``g`` is continuous, so the choice of ``<=`` at the breakpoints does not change it, and it
fits in 24 signed bits. ``4 A (r / sigma^2) g`` is the max-log LLR in nats, and the detector
forms it with the weight ``w 2^-snr_shift = r / sigma^2`` of ``doc/sqrd.rst`` and six
fractional bits:

.. code-block:: text

   p = g c                                     exact, 41 bits
   j = 8 - snr_shift
   j >= 0:  L = sat_18(p * 2^j)
   j <  0:  L = sat_18((p + 2^(-j-1)) >> -j)
   m = sat(-31, +31, (L llr_scale + 2^10) >> 11)

with ``llr_scale`` the 8-bit unsigned field of the packet context. An LLR LSB is then
``32 / llr_scale`` nats, and the value 32 gives one LSB per nat. ``snr_shift`` is the signed
field of ``qr_info_t`` taken as it is, and the formula holds for every value of ``j``. The
saturation of ``L`` never changes ``m``. For a sign bit the LLR is
``-m`` when ``neg`` is set and ``m`` otherwise, so it is odd in ``x``. For the other bits it is
``m``.

Beats
~~~~~

A tone of a stream gives one beat. LLR ``i`` of the beat is in bits ``6i+5:6i`` of ``data``:

.. list-table::
   :header-rows: 1

   * - Modulation
     - LLR 0
     - LLR 1
     - LLR 2
     - LLR 3
     - LLR 4
     - LLR 5
   * - BPSK
     - I sign
     - 0
     - 0
     - 0
     - 0
     - 0
   * - QPSK
     - I sign
     - Q sign
     - 0
     - 0
     - 0
     - 0
   * - 16-QAM
     - I sign
     - I second
     - Q sign
     - Q second
     - 0
     - 0
   * - 64-QAM
     - I sign
     - I second
     - I third
     - Q sign
     - Q second
     - Q third

.. list-table:: Fields of ``llr_beat_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``user.tag``
     - ``desc.ctx.tag``
   * - ``user.hdr``
     - 1 for a header symbol, 0 for a data symbol
   * - ``user.sym``
     - ``desc.idx``
   * - ``user.tone``
     - The signed tone number ``k`` of the data tone
   * - ``user.stream``
     - 0 to ``Nss - 1``. The beats of a tone leave in stream order, and the beat of stream
       ``s`` carries the LLRs of the layer ``l`` with ``order[l] = s``
   * - ``last``
     - Set on the beat of the last stream of the last data tone of the symbol
   * - ``data``
     - The six LLRs as above

Error energy
------------

For every data tone, header symbols included, the detector measures the error of ``v`` (or
``v~[l]``) against the nearest constellation point. With ``a`` and ``d`` as above and ``n`` the
level magnitude of the decision of Interference cancellation, which is 0 on the Q axis of
BPSK, the error of each axis is

.. code-block:: text

   e  = a - n d
   e' = sat_16((e + 8) >> 4)
   E  = e'.re^2 + e'.im^2

``E`` is summed exactly over the data tones of the symbol, per stream. For ``Nss > 1`` the
error of stream ``order[l]`` is measured on ``v~[l]`` against its decision with ``d[l]``.
Every symbol the detector starts, header or data, gives exactly one ``o_err_valid`` pulse, in
the cycle of its last beat. ``o_err_energy[s]`` then holds the sum of stream ``s`` clamped to
``2^32 - 1``, and the entries from ``Nss`` up are zero. The unit is the square of 16 LSBs of
the H word at the bank's exponent.

Timing
------

The figures below are for the RTL as built and are not part of the bit-exact behaviour.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - All start conditions hold
     - ``t``
   * - Reads of data tone ``d`` (one stream, credit available)
     - ``t + 2 + d``
   * - Beat of that tone on ``o_llr_valid``
     - 42 cycles after its reads, 34 in the minimum build
   * - ``o_tb_release``
     - 1 cycle after the reads of the last data tone
   * - Last beat of a symbol with ``D`` data tones and ``Nss`` streams, credit available
     - about ``t + Nss (D + 1) + 43``, which is ``t + 152`` for one stream and ``t + 479`` for
       four streams at 40 MHz

Pipeline
~~~~~~~~

The datapath runs at one row per cycle in the stages below. Every stage holds at most one
multiplier of 16 x 16 bits or one adder wider than 16 bits. A product larger than that is split
into the products of the low 16 bits and of the high bits of its wide operand, which are added
in the next stage. A variable shift, a rounding or a saturation that follows a product is given
a stage of its own. The 18 x 9 product of the packet scale and the 18 x 4 products of the
cancellation are smaller than a 16 x 16 product and are not split.

.. list-table::
   :header-rows: 1

   * - Step
     - Module
     - Cycles
   * - Tone buffer and QR store read
     - ``oui_det_ctrl``
     - 2
   * - Row of ``Q1^H y``, level spacing, weight and cancellation coefficients (18 x 16
       products split)
     - ``oui_det_row``
     - 6
   * - Exponent alignment and phase rotation (20 x 16 products split)
     - ``oui_det_rotate``
     - 6
   * - Interference cancellation
     - ``oui_det_sic``, a delay line for layer 0
     - 4 per layer, ``MAX_STREAMS`` layers
   * - Axis functions
     - ``oui_det_axis``
     - 3
   * - LLR weighting (24 x 16 product split), shift, rounding, saturation and packet scale
     - ``oui_det_weight``
     - 7
   * - Reorder to stream order
     - ``oui_det_out``
     - 2

Layer 0 has no layer below it, so its stage would subtract zero from every row, and it is
a delay line of four cycles. Entry ``j`` of the cancellation coefficients is needed only up to
the stage of layer ``j``, so each ``oui_det_sic`` passes on the entries ``1`` to
``MAX_STREAMS-2-i`` only, with ``i`` the stage number. Entry 0 is never formed.

The credit of a tone is taken when it enters the pipeline and comes back only when its beat
leaves the elastic buffer, so every beat in flight is counted whatever the depth of the
pipeline. If you change the depth, the credit needs no change.

Reset
-----

Reset returns the detector to idle, empties the correction queue, sets the credit to
``LLR_BUF_DEPTH`` and clears every strobe and ``o_hold``. A symbol that was being read is
abandoned without a release. The pipeline registers of the datapath are not reset and never
reach a valid beat.

The registers below are reset as well, because their fields are decoded in every cycle or
carried into the beat fields, and a netlist that starts from X does not always mask them with
the count or valid bit that guards them. The reset values never reach an output of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 32 18 10 40

   * - Register
     - Module
     - Flops
     - Reason
   * - ``correction_queue_r`` tag, kind and index
     - ``oui_det_ctrl``
     - 76
     - The head is matched against the held symbol in every cycle
   * - ``read_bin_r``, ``read_tone_r``
     - ``oui_det_ctrl``
     - 14
     - Read addresses of the tone buffer and the QR store
   * - ``row_meta_r``
     - ``oui_det_ctrl``
     - 12
     - Row, tone and marks that travel with each row to the beat
   * - ``buffer_tone_r``, ``buffer_last_r``
     - ``oui_det_out``
     - 16
     - Tone and last mark of a closed tone, read by the emit and the error strobe
   * - ``llr_r`` except ``data``
     - ``oui_det_out``
     - 27
     - TUSER and TLAST fields of the beat
   * - ``energy_sum_r``
     - ``oui_det_out``
     - 160 (80 in the minimum build)
     - Error sums restarted by ``first ? '0 : sum``, which a mapped adder need not mask

The phase and slope of the queued corrections, the LLR data of the beat and of the reorder
buffer, ``error_energy_r`` and the stages of the rotation, row, cancellation and LLR
pipelines are data behind valid bits and are not reset. ``oui_ctl`` copies the error energy
only with ``o_err_valid``. If you add a field to the row metadata or the beat, give it a reset
too.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_credit_range``, ``a_credit_return``
     - The credit never exceeds ``LLR_BUF_DEPTH``, and no credit returns that was not taken
   * - ``a_credit_entry``
     - No tone enters with less credit than its beats
   * - ``a_beats_per_symbol``
     - A symbol gives exactly ``Nss`` beats per data tone and one ``last``
   * - ``a_start_closed``, ``a_release_open``
     - One release per started symbol, and no start before it
   * - ``a_symbol_drained``
     - A symbol starts only once the beats of the previous one have left the pipeline
   * - ``a_qr_match``
     - The bank's stream count matches a data symbol's ``Nss``
   * - ``a_tb_kind``
     - The tone buffer holds only header and data symbols
   * - ``a_no_pilot_read``
     - No pilot tone is read
   * - ``a_rotation_range``
     - The rotated row fits in 21 bits
   * - ``a_sic_step``
     - The cancellation stages run in step with the row control
   * - ``a_emit_free``
     - A tone closes only once the beats of the previous tone have been sent
