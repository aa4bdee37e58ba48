Synchronizer (oui_sync)
=======================

``oui_sync`` accepts the sample sets from the input port, finds the packet, measures the
carrier frequency offset and the start of the long training, and controls the derotator in
``oui_cfo``. It follows the receiver partition of the 4x4 MIMO-OFDM 802.11n 600 Mbps
transceiver paper (Section II.B, System's Architecture): a delayed auto-correlation for coarse
detection and CFO, and a cross-correlation with the long training for fine timing. The
estimator structure is that of the MIMO-OFDM 802.16 receiver thesis (chapter on the inner
receiver design, section Synchronization for Acquisition).

The unit has four parts, each in its own file:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``oui_sync_in``
     - Strobe spacing check, clip flag, sample index, registered sample set
   * - ``oui_sync_acorr``
     - Lag-32 auto-correlation and power over the four antennas, threshold compare. It runs
       on every sample, whatever the state of the receiver.
   * - ``oui_sync_tim``
     - Reduced-width copy of the derotated stream, cross-correlation with the long training
       signs, energy, and the peak search
   * - ``oui_sync_fcfo``
     - Lag-128 auto-correlation of the derotated stream over the two long symbols
   * - ``oui_sync_seq``
     - Search state, plateau counts, detection, restart, gain lock, NCO loads, events and
       ``o_info``

``oui_sync`` itself holds these and one CORDIC shared by the coarse and the fine CFO.

Notation
--------

Every quantity below is an integer. ``rnd(v, s)`` is the house rounding,
``(v + 2^(s-1)) >> s`` with an arithmetic shift. ``v >> s`` alone is an arithmetic shift that
truncates toward minus infinity. ``sat_w(v)`` clamps ``v`` to ``[-2^(w-1), 2^(w-1)-1]``.
Sample indices are the 16-bit indices of ``o_in_idx``, and sums and differences of indices
are taken modulo 2^16. ``x_a[n]`` is the input sample of antenna ``a`` at index ``n`` and
``y_a[n]`` is the same sample after ``oui_cfo``. Real and imaginary parts carry the suffixes
``.re`` and ``.im``. Every history of the unit is zero after reset, so the formulas hold from
the first sample after reset with zeros in place of samples before it.

Shared arithmetic
-----------------

Two library modules are shared with other units. You can model each from this section alone.

CORDIC (oui_cordic)
~~~~~~~~~~~~~~~~~~~

``oui_cordic`` gives the angle and the scaled magnitude of a complex input by a vectoring
CORDIC. It is fully pipelined, takes one input per cycle, and ``o_valid`` follows ``i_valid``
by exactly ``ITER + 2`` cycles (16 cycles with the defaults).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``IN_W``
     - 24
     - Width of the signed inputs ``i_re`` and ``i_im``
   * - ``ANGLE_W``
     - 16
     - Width of the signed ``o_angle``, a full turn is 2^ANGLE_W
   * - ``ITER``
     - 14
     - Number of iterations, one pipeline stage each

Internally ``x`` and ``y`` are signed with ``W = IN_W + 4`` bits, of which the two least
significant are guard bits, and the angle ``z`` is signed with ``ANGLE_W + 2`` bits. Let
``Z = ANGLE_W + 2``. The steps are:

1. Fold. If ``re < 0`` then ``x = -re * 4``, ``y = -im * 4`` and ``z = -2^(Z-1)`` (a half
   turn). Otherwise ``x = re * 4``, ``y = im * 4`` and ``z = 0``.
2. Iterate for ``i = 0`` to ``ITER-1``. If ``y >= 0`` then ``x' = x + (y >> i)``,
   ``y' = y - (x >> i)`` and ``z' = z + A[i]``. Otherwise ``x' = x - (y >> i)``,
   ``y' = y + (x >> i)`` and ``z' = z - A[i]``. Both updates use the values before the
   iteration, and ``z`` wraps modulo 2^Z.
3. Output. ``o_angle = rnd(z, 2)`` taken modulo 2^ANGLE_W as a signed value, and
   ``o_mag = x >> 2``, which is never negative and fits ``IN_W + 1`` bits.

The angle table is ``A[i] = floor(atan(2^-i) / (2 pi) * 2^Z + 0.5)``, evaluated in double
precision at elaboration. For the defaults it is 32768, 19344, 10221, 5188, 2604, 1303, 652,
326, 163, 81, 41, 20, 10, 5.

``o_angle`` is ``atan2(im, re)`` in units of 2^-ANGLE_W turns. ``o_mag`` is the magnitude times
the CORDIC gain, about 1.64676 for 14 iterations, and is not compensated. For inputs of
magnitude 2^13 or more the angle is within 3 LSB of the exact value. The error grows for
smaller inputs, because the shifts truncate, to about 5 LSB at 2^11 and 37 LSB at 2^8 (worst
cases over 60,000 random inputs of the bit-exact model). Feed it values that use most of
``IN_W`` where the angle matters. An input of zero gives ``rnd(sum A[i], 2)``, which is 18182
for the defaults.

Sine and cosine (oui_sincos)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``oui_sincos`` reads a quarter-wave table that a constant function builds at elaboration. It
takes one phase per cycle and ``o_valid`` follows ``i_valid`` by exactly 4 cycles.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``PHASE_W``
     - 16
     - Width of the unsigned ``i_phase``, a full turn is 2^PHASE_W
   * - ``OUT_W``
     - 16
     - Width of the signed ``o_cos`` and ``o_sin``

The phase is first rounded to ``T = min(PHASE_W, 12)`` bits. With ``D = PHASE_W - T``,
``u = ((i_phase + 2^(D-1)) >> D) mod 2^T`` when ``D > 0`` and ``u = i_phase`` otherwise. The
quadrant is ``q = u >> (T-2)`` and the offset ``k = u mod 2^(T-2)``. With ``N = 2^(T-2)``
(1,024 for ``T = 12``) the table holds ``N + 1`` magnitudes

``S[j] = floor((2^(OUT_W-1) - 1) * sin(pi j / (2 N)) + 0.5)`` for ``j = 0`` to ``N``,

evaluated in double precision, so ``S[0] = 0`` and ``S[N] = 32767`` for ``OUT_W = 16``. The
outputs are:

.. list-table::
   :header-rows: 1

   * - ``q``
     - ``o_cos``
     - ``o_sin``
   * - 0
     - ``S[N-k]``
     - ``S[k]``
   * - 1
     - ``-S[k]``
     - ``S[N-k]``
   * - 2
     - ``-S[N-k]``
     - ``-S[k]``
   * - 3
     - ``S[k]``
     - ``-S[N-k]``

The amplitude is ``2^(OUT_W-1) - 1``, so neither output ever reaches ``-2^(OUT_W-1)``. The
error of each output against the exact sine and cosine of ``i_phase`` is at most half an
output LSB plus the effect of a phase error of at most half a step of 2^-T turns.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 6 16 58

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_smp_valid``, ``i_smp_data``
     - in
     - 1, 4 x 24
     - Sample strobe and sample set from the top port
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Configuration, of which ``enable``, ``bw40``, ``det_thr``, ``plateau_len``,
       ``restart_ratio`` and ``agc_settle`` are used
   * - ``i_arm``
     - in
     - 1
     - Pulse that ends the current packet and starts a new search
   * - ``i_rot_valid``, ``i_rot_data``, ``i_rot_idx``
     - in
     - 1, ``smp_set_t``, 16
     - Derotated sample set from ``oui_cfo``
   * - ``o_in_valid``, ``o_in_data``, ``o_in_idx``
     - out
     - 1, ``smp_set_t``, 16
     - Accepted sample set and its index
   * - ``o_smp_err``
     - out
     - 1
     - Pulse for every dropped strobe
   * - ``o_smp_clip``
     - out
     - 1
     - High with ``o_in_valid`` when the set is clipped
   * - ``i_hdr_accepted``, ``i_hdr_streams``
     - in
     - 1, 2
     - The header of the running packet is accepted, and its ``Nss - 1``, from ``oui_ctl``
   * - ``o_nco_clear``, ``o_nco_load``, ``o_nco_fine``, ``o_nco_freq``
     - out
     - 1, 1, 1, 24
     - NCO control, with ``o_in_valid`` of the sample they apply to. ``o_nco_fine`` marks the
       fine load
   * - ``o_gain_lock``
     - out
     - 1
     - Gain lock to the AGC
   * - ``o_det_valid``
     - out
     - 1
     - Detection event
   * - ``o_tim_valid``
     - out
     - 1
     - Fine timing event, ``o_info.p0`` is valid
   * - ``o_fine_valid``, ``o_fine_angle``
     - out
     - 1, 16
     - Fine CFO event and the angle between the two long symbols
   * - ``o_fail_valid``
     - out
     - 1
     - False alarm, the search has been re-armed
   * - ``o_restart_valid``
     - out
     - 1
     - The packet is pre-empted by a stronger one, the AGC settle time begins
   * - ``o_info``
     - out
     - ``sync_info_t``
     - Packet start, power and frequencies

Input stage
-----------

A strobe on ``i_smp_valid`` is accepted when at least ten cycles have passed since the last
accepted strobe, that is when the last accepted strobe was in cycle ``t - 10`` or earlier. The
first strobe after reset is always accepted. An accepted set is registered and appears on
``o_in_data`` with ``o_in_valid`` in the next cycle, with ``i_smp_data[a]`` in
``o_in_data[a]``, I in ``.re`` and Q in ``.im``. ``o_in_idx`` is 0 for the first set after
reset and counts up by one per accepted set, wrapping at 2^16. A strobe that is not accepted
is dropped and ``o_smp_err`` pulses for one cycle in the next cycle, and ``oui_ctl`` keeps the
sticky flag. ``o_smp_clip`` is high with ``o_in_valid`` when any of the eight components of
the set is -2048 or +2047. Strobes are ignored during reset.

Every later rule is stated per sample. The only cycle-level inputs are ``i_arm`` and the live
configuration, and the rule for each says which sample it reaches.

Auto-correlation detector
-------------------------

For every accepted sample ``n`` the detector forms, with ``x_a[n-32]`` from a 32-set history,

.. code-block:: text

   c.re[n] = sat_16(rnd(sum_a (x_a[n].re x_a[n-32].re + x_a[n].im x_a[n-32].im), 10))
   c.im[n] = sat_16(rnd(sum_a (x_a[n].im x_a[n-32].re - x_a[n].re x_a[n-32].im), 10))
   p[n]    = rnd(sum_a (x_a[n].re^2 + x_a[n].im^2), 10)

The sums over the four antennas are exact (26 bits) before the rounding. ``p[n]`` lies in 0
to 32,768 and needs no saturation. The window sums over the last 64 samples are kept as
running sums with a 64-entry history of ``c`` and ``p``:

.. code-block:: text

   C[n] = C[n-1] + c[n] - c[n-64]      (22-bit signed, re and im)
   P[n] = P[n-1] + p[n] - p[n-64]      (22-bit unsigned)

so ``C[n]`` is exactly the sum of ``c[n-63]`` to ``c[n]``, and likewise ``P[n]``. Neither can
overflow. ``P`` is the power of the newer samples of the correlation, so the ratio stays low
while only the newer half of the lag holds the packet.

The normalized compare avoids a division. It measures ``|C|^2`` against the product of the
powers of the two windows that ``C`` correlates, ``P[n]`` and ``Pd[n] = P[n-32]`` (zero for the
first 32 samples after reset), so the ratio cannot exceed 1 and stays low on both edges of a
packet. ``C``, ``P`` and ``Pd`` are scaled by one power of two that puts the top bit of the
larger power at bit 14. With ``L(v)`` the bit length of ``v`` (0 for ``v = 0``) and
``s = L(max(P[n], Pd[n])) - 15``, a shift by ``s`` means an arithmetic right shift by ``s`` when
``s >= 0`` and a left shift by ``-s`` otherwise.

.. code-block:: text

   Pn = P[n] shifted by s,  Pdn = Pd[n] shifted by s      (15-bit unsigned)
   Cr = sat_16(C[n].re shifted by s),  Ci = sat_16(C[n].im shifted by s)
   A  = Cr^2 + Ci^2                                       (32-bit unsigned)
   B  = det_thr * ((Pn * Pdn) >> 16)                      (32-bit unsigned)
   ok[n] = (A > B) and (P[n] >= 64) and (Pd[n] >= 64)

``ok[n]`` is the test ``|C|^2 / (P Pd) > det_thr / 2^16`` to within the truncation of
``Pn * Pdn``. Because ``|C|`` never exceeds the larger power, ``Cr`` and ``Ci`` do not
saturate in practice, and every ``det_thr`` up to ``0xFFFF`` can be met. The floor on both
window powers (an average ``p`` of 1) keeps an idle input of a few LSB from detecting.
``det_thr`` is the value of ``i_cfg.det_thr`` in the cycle of ``o_in_valid`` of sample ``n``.

The three histories of the detector (32 input sets, 64 values of ``c`` and ``p``, and 32
values of ``P`` for ``Pd``) share one RAM of 96 words of 96 bits through ``oui_ram_1r1w``.
Each sample makes three reads and two writes. Accepted samples are at least ten cycles apart,
so no two samples use a port in the same cycle, and the assertion ``a_history_spacing``
checks that spacing. Until 32 and 64 samples have arrived after reset, the RAM is read as
zero, which gives the zero histories of Notation.

The detector never stops. It runs from reset through every packet, so that it can find a
stronger packet during reception (see "Restart on a stronger packet").

Recommended settings
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Recommended reset value
   * - ``det_thr``
     - Threshold on ``|C|^2 / (P Pd)`` in units of 2^-16
     - ``0x1800`` (0.094, a normalized correlation of 0.31)
   * - ``plateau_len``
     - Consecutive samples with ``ok`` needed for a detection or a restart, 0 acts as 1
     - 32
   * - ``restart_ratio``
     - Power step that pre-empts a packet, a factor of ``2^restart_ratio``
     - 3 (9 dB)
   * - ``agc_settle``
     - Samples without search after a restart, 0 acts as 1
     - 64 (1.6 us)

With ``det_thr`` at ``0x1800`` the plateau ended 23 to 30 samples after the STF at 40 MHz and
44 to 52 samples after it at 20 MHz (10 and 40 dB, one to four taps), before the end of GI2 at
64 samples. A lower ``det_thr`` delays the end of the plateau and so the opening of the
fine-timing window (see below). At ``0x0800`` the 20 MHz plateau ended 60 to 62 samples after
the STF, which leaves no margin, so keep ``det_thr`` at ``0x1000`` or more.

The STF as defined carries half the power of the long training per sample, so at 3 dB SNR
(measured on the long training) the STF is at about 0 dB. There ``|C|^2 / (P Pd)`` averaged
0.25 on the plateau over 40 packets through one to four taps with CFO up to 295 kHz, and its
lowest value was 0.11. On noise alone it stayed below 0.045 over 400,000 samples. The
recommended threshold lies between the two.

Search and detection
--------------------

Each sample is marked as searching or not in the cycle of its ``o_in_valid``. A sample is
searching when the receiver is in the search state in that cycle, ``i_cfg.enable`` is high, and
either the build has ``BW40_EN`` set or ``i_cfg.bw40`` is low. After reset the receiver is in
the search state.

The plateau count is 0 for a sample that is not searching or has ``ok[n] = 0``, and otherwise
one more than the count of the previous sample, saturating at 255. The count of the sample
before the first searching sample is taken as 0. The detection sample ``n_d`` is the first
searching sample whose count is at least ``max(plateau_len, 1)``, with ``plateau_len`` read in
the cycle of ``o_in_valid`` of that sample. At detection:

- ``o_det_valid`` pulses and ``o_gain_lock`` rises, 20 cycles after ``o_in_valid`` of ``n_d``.
- ``o_info.power`` takes ``P[n_d]``, zero-extended to 32 bits.
- The bandwidth of the fine-timing table is taken from ``i_cfg.bw40`` in the cycle of
  ``o_in_valid`` of ``n_d``.
- No later sample is searching until the receiver is re-armed.

Gain lock stays high until the packet ends by ``i_arm``, by a false alarm or by a restart.

NCO control
-----------

``oui_sync`` tells ``oui_cfo`` what to do with a sample through ``o_nco_clear`` and
``o_nco_load``, which are high together with ``o_in_valid`` of that sample (see
``doc/cfo.rst``). While the receiver searches, the NCO phase and increment are 0, so the
derotated stream equals the input stream. A clear goes with the first sample of every new
search, after ``i_arm``, after a false alarm and after a restart, so at detection the phase
and increment are still 0. Two loads follow in a packet, the coarse CFO and then the fine CFO,
and ``o_nco_fine`` is high with the second.

Coarse CFO
----------

The coarse correlation is the window sum of the 64 samples after detection,
``Cc = C[n_d + 64]``. The shared CORDIC, with both 22-bit parts sign-extended to 24 bits,
gives the angle ``a_c`` (16 bits, a full turn is 2^16), which is the phase advance over 32
samples. The increment of ``NCO_W = 24`` bits per sample is

.. code-block:: text

   coarse_freq = a_c * 8        (sign-extended to 24 bits, a full turn is 2^24)

It is loaded from sample ``m_c = n_d + 68`` on, and ``o_info.coarse_freq`` takes it in the
cycle of that load.

The lag of 32 samples limits the range to plus or minus 625 kHz. Beyond it the angle wraps,
and the estimate is the true offset less 1.25 MHz (or plus 1.25 MHz below -625 kHz). That
error is four tone spacings, a whole number of periods of the fine estimate, so the fine CFO
cannot see it either, and the packet is lost. It either ends as a false alarm, because the
derotated LTF no longer matches the fine-timing reference, or it is acquired with a wrong
frequency. In the unit test a 40 MHz packet at +700 kHz ended as a false alarm, and a 20 MHz
packet at -700 kHz was acquired 16 samples late with +551 kHz. At +600 kHz (40 MHz) and
-600 kHz (20 MHz) the residual after the fine CFO was 258 Hz and 48 Hz at 20 dB.

Fine timing
-----------

Fine timing works on the derotated stream from ``oui_cfo``, for every sample whatever the
state. It keeps a reduced copy of each antenna,

.. code-block:: text

   r_a[n].re = sat_7(rnd(y_a[n].re, 5)),   r_a[n].im = sat_7(rnd(y_a[n].im, 5))

and a 64-set history of it (3,584 bits of flops). The reference is the sign of the last 64
samples of the long symbol of the packet bandwidth. With ``l[t]`` the 128-point long symbol of
``doc/interface.rst`` (the inverse DFT of ``L[u]`` on the used tones), tap ``t`` for
``t = 0`` to 63 has ``g[t].re = -1`` where ``l[64+t]`` has a negative real part and +1
otherwise, and likewise ``g[t].im`` from the imaginary part. A part that is exactly zero
counts as positive, which happens for the imaginary part of tap 0 in both bandwidths.
``scripts/gen_ltf_table.py`` writes these signs into ``rtl/sync/oui_sync_ltf_pkg.sv``, where
bit ``t`` of ``LTF20_NEG_RE`` and the other words is set for a negative sign.

For every sample ``n`` and antenna ``a`` the correlation and metric are

.. code-block:: text

   X_a.re = sum_t ( r_a[n-63+t].re g[t].re + r_a[n-63+t].im g[t].im )
   X_a.im = sum_t ( r_a[n-63+t].im g[t].re - r_a[n-63+t].re g[t].im )
   M[n]   = sum_a ( X_a.re^2 + X_a.im^2 )                     (30-bit unsigned)
   E[n]   = sum_a sum_t ( r_a[n-63+t].re^2 + r_a[n-63+t].im^2 ) (22-bit unsigned)
   hit[n] = M[n] > 12 E[n]

for ``t = 0`` to 63. Because ``M`` can be at most ``128 E``, ``hit`` is the test that the
normalized correlation ``M / (128 E)`` exceeds 3/32. The peak of a clean channel is near 0.65.
At 3 dB through eight taps that decay by ``exp(-1/2)`` per sample it stayed above 0.16 in 59 of
60 simulated packets, while the windows between the end of the plateau and GI2 stayed below
0.071. The table is the one for the bandwidth latched at detection. ``M`` peaks on the last
sample of GI2, ``p = -1``, and again on the last sample of each long symbol.

The search window opens at the end of the STF plateau and closes at sample ``n_d + 384``. It
opens at ``n_o``, the first sample after ``n_d`` with ``ok[n] = 0`` in the auto-correlation
detector, and holds the samples ``n_o`` to ``n_d + 384``. Searching only after the plateau keeps
the STF itself from being taken for GI2, because the STF correlates with the sign reference up
to about 0.1 of the normalized scale, more when it is not yet derotated. The window must not
start later than that, because a detection that came too late has to find the GI2 peak to be
recognized as too late (below).

The first sample with a hit in the window is ``n_x``. The peak ``n_1`` is the sample of largest ``M``
among ``n_x`` to ``n_x + 7``, the earliest of equal values. These eight samples may reach past
the window. The decision is made at sample ``n_x + 7`` and the estimate of ``p = 0`` is

.. code-block:: text

   p0 = n_1 + 1

The detection was too late when the coarse CFO did not reach the whole GI2, that is when
``p0 - 64 < m_c``, checked as ``(p0 - n_d) mod 2^16 < 132``. Then the packet is a false alarm
at sample ``n_x + 7``. Otherwise ``o_info.p0`` takes ``p0`` and ``o_tim_valid`` pulses. When no
sample of the window has a hit, or the window never opens, the packet is a false alarm at
sample ``n_d + 384``.

Fine CFO
--------

The derotated samples are written into a 128-entry RAM through ``oui_ram_1r1w`` at address
``n mod 128``, one 96-bit word per sample, and the word of sample ``n - 128`` is read before it
is overwritten. For the 128 samples ``n = p0 + 128`` to ``p0 + 255``,

.. code-block:: text

   f.re[n] = sat_17(rnd(sum_a (y_a[n].re y_a[n-128].re + y_a[n].im y_a[n-128].im), 9))
   f.im[n] = sat_17(rnd(sum_a (y_a[n].im y_a[n-128].re - y_a[n].re y_a[n-128].im), 9))
   F = sum_n f[n]                                            (24-bit signed)

The shared CORDIC gives the angle ``a_f`` of ``F`` (16 bits), the phase advance over 128
samples left after the coarse CFO. Then:

- ``o_fine_angle = a_f``. The second long symbol, as it leaves ``oui_cfo``, is the first one
  rotated by ``+a_f``, in units of 2^-16 turns, so ``oui_chest`` multiplies the second by
  ``exp(-j 2 pi a_f / 2^16)`` to align it with the first.
- ``o_info.fine_freq = a_f * 2``, sign-extended to 24 bits, is the change of the increment.
- ``o_fine_valid`` pulses 41 cycles after the strobe of sample ``p0 + 255``.
- From sample ``p0 + 264`` on, the increment is ``coarse_freq + fine_freq`` (a load).

The range of the fine estimate is plus or minus 156 kHz of residual CFO.

Re-arm and false alarm
----------------------

``i_arm`` from ``oui_ctl`` ends the packet at the end of the data or at an abort. In the cycle
after ``i_arm`` ``o_gain_lock`` falls, any acquisition in progress is dropped (no further
load, event or ``o_info`` update for it), and the receiver is in the search state. The first
sample whose ``o_in_valid`` comes after the cycle of ``i_arm`` is searching, starts the
plateau count afresh and carries the NCO clear. ``i_arm`` while searching does nothing but
clear the NCO again, and the plateau count runs on.

A false alarm found at sample ``n_f`` ends the acquisition as ``i_arm`` does. From ``n_f`` on
there is no further load, event or ``o_info`` update for the packet. The samples ``n_f + 1`` to
``n_f + 3`` keep the NCO they had, so a coarse load due on one of them is not made and
``o_info.coarse_freq`` keeps its value. ``o_fail_valid`` pulses and ``o_gain_lock`` falls in the
same cycle, and the search is re-armed from sample ``n_f + 4``, which is the first searching
sample and carries the NCO clear. ``oui_ctl`` does not need to arm after a false alarm.

The rule holds at every strobe spacing, although ``o_fail_valid`` comes 30 cycles after
``o_in_valid`` of ``n_f``, which at the minimum spacing is after the strobes of the next three
samples. A false alarm before ``m_c`` can only be a late detection whose first hit ``n_x``
lies at or before ``n_d + 60``, because no peak among its eight samples can then give
``p0 - n_d >= 132``. Such a first hit cancels the coarse load on ``m_c``. Only a restart
decided on ``n_d + 65`` or earlier restores the load, and a restart decided on ``n_d + 66`` or
later leaves it cancelled while the restart itself takes effect as the next section describes.
A later restart cannot restore the load because at the minimum strobe spacing its decision is
known only 20 cycles after ``o_in_valid`` of ``n_r``, which is too late for the load on ``m_c``.
``make test-unit-sync`` runs these cases at the minimum spacing, with jitter and at 40 cycles
(``fa_load_*`` and ``fa_restart_*``), and it checks that the C model gives the same
detection, coarse load and packet end on each of their inputs.

Restart on a stronger packet
----------------------------

A packet that arrives during reception and is much stronger than the current one pre-empts
it. The current packet is dropped, gain lock is released for a settle time in which the AGC
can set the gain for the new packet, and the search then starts again on the rest of its STF.
``oui_ctl`` does not need to arm after a restart.

The detector keeps running during a packet. Every sample ``n`` after ``n_d`` is checked until
the packet ends, with ``ok[n]``, ``A``, ``Pn``, ``Pdn`` and ``P[n]`` of the auto-correlation
detector and the restart reference ``R = P[n_d]`` (``o_info.power``), which holds for the whole
packet:

.. code-block:: text

   strong[n] = ok[n] and ((P[n] >> restart_ratio) > R)
   q[n]      = A > ((Pn * Pdn) >> 16) * 0x6000              (32-bit unsigned)
   d[n]      = A > ((Pn * Pdn) >> 16) * 0x8000              (32-bit unsigned)

``restart_ratio`` is the value of ``i_cfg.restart_ratio`` in the cycle of ``o_in_valid`` of
sample ``n``. The power test holds exactly when ``P[n] >= (R + 1) * 2^restart_ratio``, so the
window power must exceed the power at detection by more than a factor of ``2^restart_ratio``,
3 dB per step. ``P`` never exceeds 2^21 and ``R`` is at least 64, so ``restart_ratio = 15``
turns the restart off. The check does not depend on ``i_cfg.enable``. ``q[n]`` and ``d[n]`` are
the detector compare with fixed thresholds and without the power floor, so they hold when
``|C|^2 / (P Pd)`` exceeds 3/8 and 1/2.

The restart count is 0 at ``n_d``. For a checked sample it is one more than the count of the
previous sample when ``strong[n]`` holds, saturating at 255, and 0 otherwise. The dominance
run is counted in the same way on ``strong[n] and d[n]``, saturating at 32. The restart sample
``n_r`` is the first checked sample whose restart count is at least ``max(plateau_len, 1)``,
with ``plateau_len`` read in the cycle of ``o_in_valid`` of ``n_r``, and which also passes a
test that depends on the training span ``train[n]`` (below):

.. list-table::
   :header-rows: 1

   * - Sample
     - Test
   * - ``train[n] = 0``
     - ``q[n]``
   * - ``train[n] = 1``
     - Dominance run of 32

A new STF is periodic at lag 32 over the whole window, and ``q[n]`` holds on it from about
``s + 61`` at 15 dB (``s`` is its first sample), before the restart count ends. The packet's own
fields are held out by the power test, by ``q[n]`` or by both. The STF, LTF and header are sent
from transmit antenna 0, so there the packet's own window power stays near ``2 P[n_d]``. The
MTF and the data are sent from every transmit antenna, and the packet's own power can exceed
``P[n_d]`` by any factor, for example when the channel of transmit antenna 0 is weak. Its own
data correlates at lag 32 only by chance. Its own MTF does correlate, because every MTF symbol
repeats the long training and the guard interval of each symbol after the first repeats the
end of the symbol before it, under the cover of the next row of the P matrix. In lone packets of
two to four streams with a weak transmit antenna 0, ``|C|^2 / (P Pd)`` stayed below 0.29 from
the MTF on outside the training span, and inside it reached 0.63 and stayed above 1/2 for at
most 8 samples in a row (512 packets, ``make test-model``). Runs of up to 18 were found in a
wider sweep of the design review, so the span needs a run of 32, which is as long as a guard
interval. A restart therefore does not depend on ``plateau_len`` to keep a packet's own fields
out.

Before the MTF this holds when the packet's detection came on a window that holds most of its
STF. With ``plateau_len`` 0 or 1, a search that resumes inside an STF, for example after a false
alarm, can detect on a window that holds only a few STF samples, and the rest of the same STF,
which passes ``q[n]``, can then pre-empt the packet. With ``restart_ratio`` 1 this also happens
with ``plateau_len`` up to 4. A channel with an echo 32 samples (0.8 us) after the main path,
6 dB or less below it, cancels part of the STF and makes the packet's later fields repeat at
lag 32, so they can pass both tests.

``train[n]`` covers the part of the MTF whose windows can hold such a guard interval. With
``p`` the packet sample of ``n`` (``n - p0``, 16 bits, with ``p0`` of the packet's fine
timing), it rises on the first checked sample after ``o_tim_valid`` with ``p = 704``, 32
samples before the guard interval of MTF symbol 1, to leave room for the delay spread of the
channel. It rises once per packet, so the 16-bit wrap of ``p`` in a long packet does not
change it. A checked sample with ``p >= 704`` ends it, and has ``train[n] = 0`` itself, when in
the cycle of its ``o_in_valid`` ``i_hdr_accepted`` is high and either ``i_hdr_streams`` is 0 or
``p >= 576 + 160 N_LTF``, with ``N_LTF`` 2 for ``i_hdr_streams`` 1 and 4 for 2 and 3. Once
ended it stays 0 until the packet ends. A header is accepted by its deadline, 160 cycles after
the strobe of packet sample 735 (``doc/interface.rst``, Header return), so before packet sample
752. A one-stream packet has one MTF symbol, and its span ends on its first sample or, with a
late header, by sample 751. The span of a packet of two or more streams ends at 896 or 1216.

The window power includes the current packet's own power, so the lowest step that pre-empts is
somewhat below ``2^restart_ratio`` and differs a little by field. In the STF the two STFs add
with a phase set by the two CFOs, and in the LTF, header and data the current packet adds about
``2 R``. At ``restart_ratio`` 3 a new packet from about 7 dB up passes the power test in every
field. It must also carry most of the window power. With the new STF ``k`` times as strong as
the current packet's own field in the window, ``|C|^2 / (P Pd)`` approaches ``(k / (k + 1))^2``,
which exceeds 3/8 for ``k`` above 1.6 and 1/2 for ``k`` above 2.4. A multi-stream packet whose
MTF or data carries much more power than its STF can therefore keep out a packet that is
stronger than its STF but not than its MTF and data.

A sample reached by ``i_arm`` (see below) or any later one is not checked, and neither is a
sample after a false alarm at ``n_f``.

Within one sample the restart check comes after the end of the plateau ``n_o`` and the
capture of ``Cc``, and before the completion of the fine CFO sum and the fine-timing decision.
A restart at ``n_r`` therefore drops the fine-timing decision of ``n_r`` and of every later
sample (a pass or a false alarm), and a fine CFO whose last sample ``p0 + 255`` is ``n_r`` or
later. The restart takes effect at sample ``n_e = n_r + 4``:

- Until then the dropped packet goes on in part. Its events whose decision sample is before
  ``n_r`` still come, and its NCO loads on samples before ``n_e`` are still made, with the
  update of ``o_info.coarse_freq`` at a coarse load, except a coarse load cancelled by an early
  first hit (see "Re-arm and false alarm"). It makes no other event, load or
  ``o_info`` update, and every one of its events comes before ``o_restart_valid``.
- ``o_restart_valid`` pulses and ``o_gain_lock`` falls, both in the cycle of ``o_in_valid`` of
  ``n_e``. ``o_fail_valid`` stays low, and ``o_info`` keeps its values until the next
  detection.
- Sample ``n_e`` carries an NCO clear.

Because ``o_restart_valid`` comes with ``o_in_valid`` of ``n_e``, ``oui_ctl`` takes the
pre-emption on sample ``n_e``, after the descriptors it issues on that sample.

The settle time is ``S = max(agc_settle, 1)`` samples, with ``agc_settle`` read in the cycle of
``o_in_valid`` of ``n_e``. Samples ``n_e`` to ``n_e + S - 1`` are neither searching nor checked,
and gain lock stays low. Sample ``n_e + S`` is the first searching sample. It starts a fresh
plateau count and carries a second NCO clear, and from there the receiver searches as after any
re-arm.

An ``i_arm`` that reaches a sample ``a <= n_e``, that is, the first sample whose ``o_in_valid``
comes after the cycle of ``i_arm``, cancels the restart. The packet then ends as for any arm.
Gain lock falls in the cycle after ``i_arm``, ``a`` is the first searching sample and carries
the NCO clear, and ``o_restart_valid`` does not pulse. An ``i_arm`` during the settle
(``a > n_e``) clears the NCO on sample ``a`` and leaves the settle as it is.

The new packet must still have enough STF after the settle. Its detection takes at least
``plateau_len`` searching samples and has to come at least 132 samples before its ``p = 0``
(see "Fine timing"), so with its first STF sample at ``s``,
``n_r + S + plateau_len + 3 <= s + 252`` must hold. On a new STF ``ok[n]`` holds from about
``s + 42`` and ``q[n]`` from about ``s + 61`` at 15 dB, so outside the training span the restart
comes at the end of the restart count. Packets 15 dB stronger than the current one, arriving in
the MTF of a one-stream packet or in the data, gave ``n_r`` 56 to 74 samples after ``s`` with
``plateau_len`` 32, and were received with ``agc_settle`` 120 and 136 (``make test-model``). Keep
``agc_settle + plateau_len`` at or below 170 and ``agc_settle + 2 plateau_len`` at or below 200,
as in the preamble. In the training span the dominance run ends later. There ``n_r`` came 67 to
108 samples after ``s`` (``make test-model``), and up to 117 in the wider sweep of the design
review, also for arrivals from packet sample 640 on whose count ends in the span. For a new
packet arriving from sample 640 to the end of the MTF of a packet of two or more streams, or
from 640 to 751 in a one-stream packet whose header comes late, keep
``agc_settle + plateau_len`` at or below 132.

Events and o_info
-----------------

.. list-table::
   :header-rows: 1

   * - ``o_info`` field
     - Width
     - Value
     - Updated
   * - ``p0``
     - 16
     - Index of packet sample ``p = 0``
     - With ``o_tim_valid``
   * - ``power``
     - 32
     - ``P[n_d]``, zero-extended
     - With ``o_det_valid``
   * - ``coarse_freq``
     - 24
     - ``a_c * 8``
     - With the coarse load, before ``o_tim_valid``
   * - ``fine_freq``
     - 24
     - ``a_f * 2``
     - With ``o_fine_valid``

Each field holds its value until it is next updated, and all are zero after reset. In every
packet the events come in the order ``o_det_valid``, ``o_tim_valid``, ``o_fine_valid``, or
``o_det_valid`` then ``o_fail_valid``. A restart can end the packet after any of them but
``o_fail_valid``, and its ``o_restart_valid`` is then the last event of the packet. The event pulses are one cycle wide, and the fine
event comes at least 49 cycles before the strobe of sample ``p0 + 264``.

Latency
-------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - Accepted strobe
     - ``o_in_valid``
     - 1
   * - ``o_in_valid`` of ``n_d``
     - ``o_det_valid``, ``o_gain_lock``
     - 20
   * - ``o_in_valid`` of the decision sample ``n_x + 7`` or ``n_d + 384``
     - ``o_tim_valid`` or ``o_fail_valid``
     - 30
   * - Strobe of ``p0 + 255``
     - ``o_fine_valid``
     - 41
   * - ``o_in_valid`` of ``n_e``
     - ``o_restart_valid``, fall of ``o_gain_lock``
     - 0

Reset
-----

Reset puts the search in ``ST_SEARCH`` with the gain lock low, clears the NCO commands, the
events and ``o_info``, zeroes the timing-search history and restarts the fill count
that makes the detector histories read as zero until they are written again. Every
other register whose value can reach a detection, a restart, a coarse or fine load, the gain
lock or the timing search is reset too, even where the RTL always loads it before reading it.
A netlist that starts from X does not always mask such a register with the valid bit or the
state that guards it, and a sum restarted by ``first ? '0 : sum`` can keep X bits of the old
sum after mapping. The reset values never reach an output of the RTL, so the unit stays
bit-exact with the model.

.. list-table::
   :header-rows: 1
   :widths: 30 16 10 44

   * - Register
     - Module
     - Flops
     - Reason for the reset
   * - ``meta_in_r``, ``meta_slot_r``, ``meta_r``
     - ``oui_sync_acorr``
     - 470
     - Carry the search flag, epoch, index, plateau, ratio and threshold of each sample to
       the detection and restart decisions
   * - ``accumulator_re_r``, ``accumulator_im_r``, ``accumulator_p_r``
     - ``oui_sync_acorr``
     - 81
     - Antenna sums restarted at the first slot. An X kept at a restart would enter the
       running window sums and stay there
   * - ``enough_r``, ``enough_square_r``, ``enough_compare_r``, ``ok_r``, ``periodic_r``,
       ``dominant_r``
     - ``oui_sync_acorr``
     - 6
     - Power check, threshold result, periodicity and dominance tests read by the detection
       and the restart
   * - ``check_ok_r``, ``check_periodic_r``, ``check_dominant_r``, ``check_span_r``,
       ``check_train_r``, ``check_power_r``, ``check_plateau_r``, ``check_index_r``
     - ``oui_sync_seq``
     - 51
     - Restart check, read one cycle after the detector result
   * - ``reference_r``
     - ``oui_sync_seq``
     - 22
     - Restart reference, compared with the window power of every checked sample
   * - ``span_wait_r``, ``span_r``, ``span_mark_r``, ``train_done_r``, ``train_mark_r``
     - ``oui_sync_seq``
     - 7
     - Start and end of the training span and the marks of the last two samples, which decide
       the samples that need the dominance run
   * - ``det_index_r``, ``open_index_r``, ``p0_r``, ``rearm_index_r``, ``restart_index_r``,
       ``settle_index_r``
     - ``oui_sync_seq``
     - 96
     - Sample indices of the coarse load, fine load, timing window, re-arm, restart and settle
       decisions
   * - ``index_r``, ``index_slot_r``, ``out_index_r``, ``base_r``, ``open_index_r``,
       ``best_index_r``, ``p0_r``, ``decide_r``
     - ``oui_sync_tim``
     - 128
     - Sample indices of the search window, the peak and the decision
   * - ``metric_r``, ``out_metric_r``, ``out_hit_r``, ``best_metric_r``
     - ``oui_sync_tim``
     - 91
     - Metric restarted at antenna 0, and the hit and peak compares of the search
   * - ``span_r``, ``found_r``
     - ``oui_sync_tim``
     - 4
     - Peak span count and the found flag of ``o_found``
   * - ``p0_r``, ``index_r``, ``index_hold_r``, ``term_relative_r``
     - ``oui_sync_fcfo``
     - 64
     - Place each term in the packet for the window and the done strobe. ``p0_r`` is read
       at every term, long before the first packet loads it
   * - ``accumulator_re_r``, ``accumulator_im_r``, ``sum_re_r``, ``sum_im_r``
     - ``oui_sync_fcfo``
     - 102
     - Sums restarted at the first antenna and at the first window sample. An X kept there
       would reach the NCO and every later derotated sample

These registers are left without reset:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Register
     - Module
     - Reason
   * - ``data_r``
     - ``oui_sync_in``
     - Sample set, read only behind ``o_in_valid``
   * - ``current_r``, ``oldest_r``, ``power_lag_r``, ``correlation_r``, ``difference_*_r``,
       the normalizing and squaring stages
     - ``oui_sync_acorr``
     - Data loaded by the slot and stage strobes before the next stage reads them. The
       history words read before the fill count reaches them are replaced by zero
   * - Term, partial, half, ``first_*_r``, ``x_*_r``, square, magnitude and energy stages
     - ``oui_sync_tim``
     - Data that either follows the reset history in every cycle or is loaded by the slot
       strobes ahead of use
   * - ``current_r``, ``old_r``, ``term_re_r``, ``term_im_r``
     - ``oui_sync_fcfo``
     - Data read only behind the chain and term strobes
   * - ``coarse_freq_r``, ``fine_total_r``, ``fine_angle_r``, ``cordic_re_r``,
       ``cordic_im_r``
     - ``oui_sync_seq``
     - NCO values and CORDIC operands, loaded before the load strobe or the CORDIC valid
       that reads them
   * - Stage registers
     - ``oui_cordic``, ``oui_cmul``, ``oui_sincos``
     - Feed-forward stages behind their own valid pipelines

Note that the history RAM of ``oui_sync_fcfo`` returns X for the first 128 samples after a
power-up, because its words have not been written. Those products reach the antenna sums, and
only a netlist that masks the old sum at each restart clears them. A reset cannot remove this
X, so look here first if a gate-level run shows an unknown fine CFO.

Measured acquisition
--------------------

The unit testbench measures the acquisition targets on the RTL against the truth of its own
packet generator. Packets are 20 and 40 MHz, with a CFO drawn uniformly from -295 kHz to
+295 kHz (50 ppm at 5.9 GHz), through independent flat or three-tap Rayleigh channels on the
four antennas. The SNR is that of each received packet on the long training, per receive
antenna. The recommended settings were used.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
     - Measured
     - Run
   * - Residual CFO after the fine estimate, 15 dB
     - 3,125 Hz rms
     - 400 Hz rms (worst 1,253 Hz), 400 packets
     - ``make test-unit-sync-stats``
   * - Detection at 3 dB
     - 99%
     - 1,000 of 1,000 (95% lower bound 99.70%)
     - ``make test-unit-sync-stats``
   * - False alarms on noise only, 160-sample symbols
     - 1 per 10,000 symbols
     - 0 in 31,500 symbols (95% upper bound 0.95 per 10,000)
     - ``make test-unit-sync-stats``
   * - False alarms on noise only, longer run
     - 1 per 10,000 symbols
     - 0 in 149,940 symbols (95% upper bound 0.20 per 10,000)
     - ``python3 dv/unit/sync/stats.py build/unit-sync --packets 0 --cfo-packets 0
       --noise-symbols 150000 --batches 30``, after ``make test-unit-sync``

The noise runs use three levels, 16, 150 and 600 LSB rms per component. When the SNR of 3 dB
is instead the mean over Rayleigh fading, deep fades of the flat channel lower the received SNR
of some packets, and 479 of 500 packets (95.8%) were detected. ``make test-unit-sync`` runs
shorter versions of the same measurements.
