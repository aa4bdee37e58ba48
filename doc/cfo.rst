NCO and derotator (oui_cfo)
===========================

``oui_cfo`` removes the carrier frequency offset from the four antennas. Each antenna has its
own NCO phase accumulator, and the four accumulators share one increment. One ``oui_sincos``
and one two-stage complex multiplier are time-shared by the antennas. The sine table takes the
phase of one antenna per cycle, and the multiplier derotates each antenna with its own sine and
cosine four cycles later.

Loads from ``oui_sync`` and trims from ``oui_trk`` change only the shared increment, and a clear
zeroes every phase at once. The four phases are therefore always equal, and the outputs are
the same as those of a single phase shared by the antennas. The receiver's requirements call
for a per-antenna NCO, and the separate accumulators keep that structure at the cost given
under Registers.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_in_valid``, ``i_in_data``, ``i_in_idx``
     - in
     - 1, ``smp_set_t``, 16
     - Accepted sample set from ``oui_sync``, at most one every ten cycles
   * - ``i_nco_clear``
     - in
     - 1
     - Zeroes every phase and the increment from this sample, when high with ``i_in_valid``
   * - ``i_nco_load``, ``i_nco_fine``, ``i_nco_freq``
     - in
     - 1, 1, 24
     - Loads ``i_nco_freq`` as the increment from this sample, when high with ``i_in_valid``.
       ``i_nco_fine`` marks the fine load
   * - ``i_trim_valid``, ``i_trim_freq``, ``i_trim_idx``
     - in
     - 1, 24, 16
     - Pulse from ``oui_trk`` that adds ``i_trim_freq`` to the increment from sample
       ``i_trim_idx``
   * - ``o_rot_valid``, ``o_rot_data``, ``o_rot_idx``
     - out
     - 1, ``smp_set_t``, 16
     - Derotated sample set and its index

NCO
---

The phase ``theta_a`` of antenna ``a`` is an unsigned 24-bit accumulator (``NCO_W``) in which
a full turn is 2^24. The increment ``f`` is a signed 24-bit value in the same units per sample
and is shared by the four accumulators. A flag ``fine`` records that the fine load has been
made since the last clear. The phases, the increment and the flag are zero after reset. For each
sample ``n`` the NCO takes these steps in order:

1. If ``i_nco_clear`` is high with the sample, ``f = 0``, ``theta_a[n] = 0`` for every antenna
   and ``fine = 0``, any pending trim is dropped, and steps 2 to 4 are skipped.
2. If ``i_nco_load`` is high with the sample, ``f = i_nco_freq``, and ``fine = 1`` if
   ``i_nco_fine`` is high too.
3. If a trim is pending and ``(n - idx) mod 2^16 < 2^15``, where ``idx`` is its
   ``i_trim_idx``, then ``f = f + trim`` modulo 2^24 and the trim is no longer pending.
4. ``theta_a[n] = (theta_a[n-1] + f) mod 2^24`` for every antenna.

Loads and trims change only the increment, so every phase stays continuous across them. A load
on sample ``m`` gives ``theta_a[m] = theta_a[m-1] + i_nco_freq``. The assertion
``a_phase_equal`` checks at every sample that the four phases are equal, and the text below
writes ``theta`` for any of them.

A trim given with ``i_trim_valid`` in cycle ``t`` becomes pending in cycle ``t + 1`` only if
``fine`` is high then, that is after the clear or load of a sample whose ``i_in_valid`` is in
cycle ``t``, and is dropped otherwise. A trim in the cycle of a fine load is kept. A trim in
the cycle of a clear, or after it and before the next fine load, is dropped. A trim thus
belongs to the packet whose fine estimate is in the NCO. The first trim of a packet comes from
its data symbol 0, long after its fine load in the first header symbol. The last trim of a
packet pre-empted by a restart comes before sample ``n_e + 141`` reaches the NCO, where
``n_e`` is the restart sample. Its last window is issued by ``n_e`` and so ends by sample
``n_e + 136``, and the trim leaves ``oui_trk`` 47 cycles, less than five sample periods, after
the port strobe of that sample (``doc/trk.rst``, Trim and slip). The assertion
``a_trim_lead`` in ``oui_rx`` checks that every trim leaves within four samples of the end of
its symbol's window. The next packet's fine load comes at least 257 samples after ``n_e``,
because it follows the 256 samples of that packet's long training, which start after its
detection. So that trim never reaches the next packet.

A pending trim applies to sample ``m``, the first sample whose ``i_in_valid`` is in cycle
``t + 1`` or later and for which ``(m - i_trim_idx) mod 2^16 < 2^15``. ``i_in_valid`` of a
sample comes one cycle after its strobe at the port, so a trim takes effect exactly at sample
``i_trim_idx`` when ``i_trim_valid`` is no later than the cycle of the port strobe of that
sample. A later trim takes effect at the first sample whose ``i_in_valid`` follows it.

``oui_trk`` sends at most one trim per symbol. The trim derived from symbol ``n`` lands at sample
8 of the guard interval of symbol ``n + 2`` (``doc/interface.rst``, Reception), so ``oui_trk``
drives

.. code-block:: text

   i_trim_idx = (p0 + g + 8) mod 2^16

where ``p0`` is ``o_info.p0`` of the packet and ``g`` is the packet sample of the first
guard-interval sample of symbol ``n + 2``. For a symbol whose window starts at packet sample
``w`` (the table in ``doc/interface.rst``, slips included) with a guard interval of ``G``
samples, ``g = w + 4 - G``. Sample 8 of the guard interval always lies before the window,
which starts at guard sample ``G - 4``. ``oui_trk`` must raise ``i_trim_valid`` no later than
the cycle of the port strobe of that sample for the landing to be exact.

With one trim per symbol and a landing two symbols later, at most one trim is ever pending. A
second trim while one is pending replaces it, and an assertion flags that case.

Derotation
----------

For each sample ``n`` and antenna ``a`` the sine and cosine come from ``oui_sincos`` with
``PHASE_W = 24`` and ``OUT_W = 16`` (``doc/sync.rst``, Shared arithmetic), so the phase of the
antenna is rounded to 12 bits, ``u = ((theta_a[n] + 2^11) >> 12) mod 2^12``, and ``cs`` and
``sn`` are the table values for ``u``. Each antenna is multiplied by ``exp(-j phi)``:

.. code-block:: text

   y_a.re = sat_12(rnd(x_a.re cs + x_a.im sn, 15))
   y_a.im = sat_12(rnd(x_a.im cs - x_a.re sn, 15))

``rnd(v, s)`` is ``(v + 2^(s-1)) >> s`` with an arithmetic shift, and ``sat_12`` clamps to
-2048 to +2047. The products and their sum are exact (29 bits). With ``theta = 0`` the
derotator passes every sample unchanged, because ``cs = 32767`` and ``sn = 0``.

A sample at the corner of the input range can exceed 12 bits after rotation, which is why the
output saturates. Only inputs of magnitude above 2047 can saturate, because the rotation keeps
the magnitude. In a 200-packet run of the reference model at 30 dB with the AGC aiming at
-15 dBFS, one saturated sample cost up to 0.7 dB of post-detection SNR on a single packet and
0.013 dB on average. Set the AGC target lower if that matters to you.

Antenna slots
-------------

A one-hot slot register, started by the phase step of each sample, schedules the shared sine
table and multiplier. The table has a latency of four cycles, so antenna ``a`` presents its
phase in slot ``a`` and takes the multiplier in slot ``4 + a``, when its sine and cosine
leave the table. Cycles are counted from ``i_in_valid`` of the sample.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Step
   * - 0
     - The sample set is registered, and the increment takes the clear, load or due trim
   * - 1
     - Every phase is advanced by the increment, or cleared
   * - 2 + ``a``
     - The phase of antenna ``a`` enters ``oui_sincos``
   * - 6 + ``a``
     - The sine and cosine of antenna ``a`` and its sample enter the complex multiplier
   * - 8 + ``a``
     - The product of antenna ``a`` is rounded into the output set
   * - 12
     - ``o_rot_valid``

The slots of a sample occupy cycles 2 to 9. At the ten-cycle spacing the next sample is
registered in cycle 10 and its slots start in cycle 12, so the slots of two samples never
overlap. The assertion ``a_trig_slot`` checks that the table output lines up with the multiplier
slots.

Output
------

``o_rot_data`` holds the four derotated antennas of one sample in ``oui_sync`` order, and
``o_rot_idx`` is its ``i_in_idx``. ``o_rot_valid`` pulses exactly 12 cycles after
``i_in_valid``, so the derotated set of a sample is complete before the next sample arrives
when strobes come every ten cycles, and the unit never stalls.

Registers
---------

The unit holds these registers besides the pipelines of ``oui_sincos`` and ``oui_cmul``.

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Register
     - Flops
     - Content
   * - ``phase_r``
     - 96
     - One 24-bit phase per antenna
   * - ``freq_r``
     - 24
     - Shared increment
   * - ``fine_r``, ``trim_pend_r``, ``step_r``, ``clear_r``
     - 4
     - Fine-load flag, pending trim, phase step and clear
   * - ``slot_r``
     - 8
     - One-hot slot of the sine table and the multiplier
   * - ``trim_freq_r``, ``trim_idx_r``
     - 40
     - Pending trim and its landing sample
   * - ``idx_r``, ``idx_hold_r``, ``rot_idx_r``
     - 48
     - Sample index
   * - ``rot_valid_r``
     - 1
     - Output strobe
   * - ``data_r``, ``rot_r``
     - 96 each
     - Input and output sample sets
   * - Antenna delay
     - 4
     - Antenna of each product

``make synth`` maps the unit to 12,980 cells. The three accumulators beyond the first and the
wider slot register take 76 of them as flops.

Reset
-----

Reset clears the increment, the four phases, the fine-load flag, the pending trim, the slot
register and every valid bit. The registers below are reset as well, although the RTL loads
each before reading it, because a netlist that starts from X does not always mask them with the
flag or valid bit that guards them. An unknown increment would stay in the phases until the
next clear and reach every derotated sample, and with it the timing search of ``oui_sync``.

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Register
     - Flops
     - Reason
   * - ``trim_freq_r``, ``trim_idx_r``
     - 40
     - Trim and its sample, read by the due test and added to the increment
   * - ``idx_r``, ``idx_hold_r``, ``rot_idx_r``
     - 48
     - Sample index carried to ``o_rot_idx``, which places samples in the FFT window and the
       timing search

The sample set ``data_r``, the output set ``rot_r`` and the stages of ``oui_sincos`` and
``oui_cmul`` are data read only behind their valid bits and are not reset. The antenna delay
follows the reset slot register in every cycle, so it is known before reset is released.
