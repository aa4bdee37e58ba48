Design review
=============

The design plan was checked against the requirements before design work started. Each finding
below was shown with a concrete failing case and fixed in the plan, and the last column names
the test or run that covers it. A second reading of the plan added the cases in the second
table, work on the design added the rows after it, and the last table holds the reading of
the column slots of ``oui_sqrd``. Every test named here exists and passes in
this release unless the README's known-issues list says otherwise.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A one-stream packet whose header comes back late in the first MTF symbol. That symbol's
       descriptor left before the header, so it cannot say it is the last training symbol, the
       estimate is never finalized and the first data symbol is detected with the header's QR.
     - High
     - oui_ctl sends a separate training-complete event with N_LTF, Nss and the QR bank once
       the header is accepted and the last MTF flush has started.
     - ``hdr_deadline`` at 1, 2 and 4 streams with bit-exact LLRs, and ``qr_deadline``
   * - 2
     - Bandwidth changed by software for the next packet while the last symbols of a 40 MHz
       packet are still in the back end, which then uses the 20 MHz tone plan and ends the
       block early.
     - High
     - The packet context is copied at detection and travels with every descriptor. No unit
       reads a live register for a symbol in flight.
     - ``back_to_back``
   * - 3
     - The single-stream QR pass over the LTF estimate starts in ready order before sigma² is
       final, so header LLRs are scaled with a partial or stale noise estimate.
     - Medium
     - That pass starts only once 1/sigma² is ready.
     - ``snr_step``, and the first packet after reset in every test, header LLRs bit-exact
   * - 4
     - The fine CFO is ready 25 to 35 cycles after the last LTF sample, too late for the first
       header sample, so a model and the RTL could apply it on different samples.
     - Medium
     - The increment changes at packet sample 264, in the first header guard interval, in the
       RTL and the model alike.
     - ``cfo_edge``, header and data LLRs bit-exact
   * - 5
     - A header deadline at the last sample of the first MTF symbol left the decoder about 550
       cycles, so a slower decoder or backpressure on header beats aborted every packet.
     - Medium
     - MRC runs one tone per cycle and the deadline is 160 cycles after that sample, which
       leaves the decoder about 1,000 cycles.
     - ``hdr_deadline`` (accepted) and ``hdr_late`` (timeout abort, gain lock released,
       re-armed), with the decoder budget measured
   * - 6
     - Whole-symbol admission to the elastic buffer drops a symbol whenever more than 432 beats
       are queued, although a beat-by-beat buffer under the same backpressure peaks below 864.
     - High
     - oui_det takes credit tone by tone. A symbol is dropped whole only if the previous one is
       still being read when it reaches the tone buffer.
     - ``bp_buffer`` (no loss, no drop) and ``bp_heavy`` (whole-symbol drops, overflow flag,
       one complete block per accepted symbol), and the formal proofs of the credit counter
       and the tone buffer
   * - 7
     - A packet 15 dB stronger arrives mid-data. The abort drops gain lock and the new detection
       raises it at once, so the AGC never adjusts and the new packet is clipped.
     - High
     - After a restart, gain lock stays low for a programmable settle time with detection held
       off, then acquisition re-arms on the rest of the STF.
     - ``restart_preamble``, ``restart_data`` and ``clip_agc`` with the AGC model and ADC
       clipping, and the restart cases of the sync unit testbench
   * - 8
     - A slip requested from symbol k lands on k+2. The fit of k+1 is made without it, reads
       over half a sample again and requests a second slip.
     - High
     - One outstanding slip is tracked from request to the symbol that carries it and counted
       by the threshold test.
     - ``sfo_slip`` and ``sfo_slip_long`` at +/-50 ppm, with assertions of at most one
       outstanding slip in ``oui_trk`` and in the testbench
   * - 9
     - The 64-tap fine-timing history over four antennas is 6,144 bits of flops, and the
       lag-128 history had no place in the memory plan.
     - Medium
     - The correlator works on a reduced-width copy held in flops under 4,096 bits, and the
       lag-128 history is in 1R1W RAM.
     - The array check of ``make elab``, and the sync unit testbench
   * - 10
     - Identical columns at 30 dB. r22 from a downdated norm is off by up to 12% and can round
       to zero or go negative below a low floor.
     - Medium
     - Each r_kk comes from a norm accumulated afresh from the updated rows and clamped at the
       floor. Downdated norms serve only the sort.
     - ``test-unit-sqrd``, and ``same_cols`` and ``same_cols_40db`` at the top level

Cases of the second reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 11
     - The last symbol of a four-stream packet waits in the tone buffer under long
       backpressure while the next packet's single-stream pass overwrites the only QR store.
       The symbol is detected with the wrong channel and no flag is set.
     - High
     - The QR store has two banks. The sequencer names one per pass in the descriptors, and a
       pass waits while a waiting or unread symbol still uses its bank.
     - ``bp_stall_next``, whose stall ends after the next packet's header pass would have
       begun. A planted single-bank store was not run against it.
   * - 12
     - The context was copied when the sync armed, so a register written while searching
       missed the next packet, and a threshold set too high could never be lowered.
     - High
     - The thresholds are read live while searching and the rest of the context is copied at
       detection.
     - ``cfg_search``
   * - 13
     - The tracking trim had no defined sample at which it takes effect, so a model could not
       predict the phase of the next two symbols.
     - Medium
     - A trim derived from symbol n takes effect at sample 8 of the guard interval of symbol
       n+2 and is included in the predicted phase from that sample.
     - ``sfo_slip`` and ``sfo_slip_long``, trims and slips bit-exact against the model
   * - 14
     - An older packet's symbol is released under backpressure a few cycles before the next
       packet's symbol is accepted into the tone buffer, while the next packet's QR pass into
       the same bank waits on the busy bit. The new symbol's busy bit holds the pass off and the
       detector waits for the pass.
     - High
     - A pass waits only until its bank has been free for one cycle since the request, because
       later busy bits can only come from its own packet. Superseded by row 15.
     - ``bank_window``, with the old symbol released 2 to 8 cycles before the new symbol is
       accepted and every LLR bit-exact
   * - 15
     - Under the rule of row 14, an older packet's symbol released in the cycle before the next
       packet's header symbol 0 is accepted leaves the bank busy in every cycle, because the
       detector's busy bit outlasts the release by one cycle and the tone buffer's starts one
       cycle after the accept. The pass never begins and the detector waits for it.
     - High
     - The tone buffer and the detector each report the bank and packet tag of the symbol they
       hold, and a pass waits only while a symbol with another tag holds its bank. The
       assertion ``a_bank_free`` checks that no symbol of another packet holds the bank while
       the pass writes it.
     - ``bank_window_edge`` (release 1 cycle before the accept) and ``bank_window`` (2 to 8
       cycles), and ``hunt_stall_bank_hang`` and ``hunt_stall_bank_edge`` after a stall over
       three packets, every LLR bit-exact, both builds
   * - 16
     - A stale header return marked invalid, whose tag has wrapped to the running packet's tag,
       arrives in the first cycle of the header wait. Long symbol 0 was presented one cycle
       after that, so the abort withdrew it, while the model had already given its header pass
       a QR bank at the fine-timing sample.
     - Low
     - Long symbol 0 is presented in the cycle after the fine-timing event, which is the first
       cycle of the wait, and the FFT queue takes it at once. The assertion ``a_ltf0_taken``
       in ``oui_rx`` checks that the queue is ready in that cycle.
     - ``hunt_hdr_window_bad`` on both builds, and the first-cycle header cases of
       ``test-unit-ctl``
   * - 17
     - A late detection whose fine-timing check fails at ``n_d + 66`` or ``n_d + 67`` still got
       the coarse CFO load at ``n_d + 68``, because the false alarm is reported 30 cycles after
       its sample, after the next three strobes at the minimum spacing. The load changed
       ``COARSE_FREQ`` and derotated the samples up to the NCO clear.
     - Low
     - A first hit at or before ``n_d + 60`` makes the false alarm certain, so it cancels the
       load. Only a restart decided on ``n_d + 65`` or earlier restores it (``doc/sync.rst``,
       "Re-arm and false alarm"), and the models follow the same rule.
     - ``random_fa_coarse``, ``random_fa_coarse_66`` and the ``fa_load_*`` and
       ``fa_restart_*`` cases of ``test-unit-sync`` at three strobe spacings
   * - 18
     - A packet pre-empted by a restart in its data still sent the trim of its last tracking
       window, 46 cycles after that window's last sample and after the second NCO clear of the
       restart. The trim became pending again and landed at its sample, so the next packet's
       phase stayed 176 units of 2^-24 turn ahead from its coarse load on. The model had
       dropped the trim at the clear, and the LLR beats differed (minimum build, seed 5123).
     - Low
     - A trim belongs to the packet whose fine CFO is loaded in the NCO. ``oui_cfo`` keeps a
       flag that the fine load sets and a clear lowers, and drops a trim that arrives while
       the flag is low (``doc/cfo.rst``, NCO). The C model and the unit-test model follow the
       same rule, and the assertion ``a_trim_fine`` checks that a pending trim has the fine
       load behind it.
     - ``random_restart_data`` (minimum build), the ``trim_after_clear`` case of
       ``test-unit-sync`` (trims with a clear, after it, with the next coarse load and just
       before the fine load dropped, a trim with the fine load kept), and the ``cfo`` part of
       ``test-model``
   * - 19
     - The fine CFO placed each sample against ``p0`` as it entered ``oui_sync_fcfo``, so the
       term still in the antenna chain at a fine start kept the previous packet's ``p0``. The
       sample index wraps every 65,536 samples, and a start 129 to 256 samples after the
       previous ``p0`` modulo 2^16 placed that term in the new window. At 255 it ended the
       window at once with a wrong fine CFO.
     - Medium
     - Each term is placed as it leaves the chain, against the new ``p0`` in the start cycle.
     - ``fcfo_wrap_inside``, ``fcfo_wrap_last`` and ``fcfo_wrap_last_min`` of
       ``test-unit-sync``, two packets 2^16 samples apart. The last two fail on the earlier
       placement

Review of the column slots
--------------------------

The change that gives each column step of ``oui_sqrd`` only its live columns was read before
it was built, against ``doc/sqrd.rst`` alone. Its mathematics was worked through with a
stream-indexed and a position-indexed model of the pass on 6,032 tones (ties at every step,
identical and zero columns, one to four streams, both builds, exponent differences from -15 to
+15), and the two agreed in every field of the QR word. The findings are cases in which the
first wording of the change, built as read, gives a wrong word.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 20
     - Step ``k`` was said to permute the ``W + 1`` positions that step ``k - 1`` passes on,
       although step ``k - 1`` drops its pivot. Built with the old pivot kept and the first
       ``W`` outputs taken, four streams with column norms 100, 5000, 2500 and 1500 lose stream
       2 at step 1, ``order`` becomes 0 3 1 1 and ``r_diag`` 100 1500 3010 0.
     - Medium
     - Each step passes on positions 1 to ``W - 1`` only, and the next step permutes exactly
       those ``W - 1`` positions.
     - ``make test-unit-sqrd``, 8 sorted cases of 2 to 4 streams bit for bit against the
       integer model, and ``sic_*`` and ``mimo_*`` on both builds
   * - 21
     - The pivot index that selects the multiplexers was not said to be counted among the
       positions passed on. Taken as the position within step ``k - 1``, the columns 100, 900,
       4000 and 2500 give ``order`` 0 2 3 1 instead of 0 1 3 2.
     - Medium
     - The norm stage and every step hand on the pivot index among the positions they pass
       on, with row 0, held for rows 1 to 7.
     - ``make test-unit-sqrd`` and ``same_cols``, ``same_cols_40db`` on both builds
   * - 22
     - No rule gave the pivot when no column is live. A search that returns the last position
       makes a two-stream pass of the default build write ``order`` 0 1 3 2, which is a
       permutation but not the stated ``order[l] = l`` for empty layers.
     - Low
     - The search returns position 0 when no position is live, and the permutation then keeps
       the order. A step with ``Nss <= k`` writes the zero layer with ``order[k] = k``.
     - ``make test-unit-sqrd``, whose default build draws two-stream cases (5 of the 8)
       and compares ``order`` bit for bit
   * - 23
     - The permutation was given no place in the step's 38 cycles. A stage added for it
       changes the step latency, and at 36 or 40 cycles two steps ask the shared reciprocal
       square root in one cycle of the eight-cycle slot.
     - Low
     - The permutation sits in the step's input register, within the 38 cycles, because the
       pivot is known in cycle 37 and row 0 leaves in 38.
     - ``qr_deadline`` and ``latency`` on both builds, with unchanged margins

Review of the restart check
---------------------------

Faults of the restart on a stronger packet changed the architecture of ``oui_sync`` three
times, and with it the trim and slip rules of ``oui_cfo`` and ``oui_ctl``. Each change was read
against the requirements and the documents alone, with an independent model of the detector and
the transmit format written from the documents. Rows 24 to 26, 33 and 39 are the faults that led
to the changes, and the other rows are findings of those readings. The third change was read
twice, and rows 40 to 42 are findings of the first reading that were fixed before it was
released. Rows 29, 32 to 35, 37 and 43 to 45 are not fixed in this release and are listed in
the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 24
     - One packet with ``Nss`` at the build's maximum on a flat Rayleigh channel whose column
       for transmit antenna 0 is 12 dB below the others. The MTF is sent from every transmit
       antenna and the STF from antenna 0 only, so the packet's own MTF passed the restart test
       against the detection power, and 3 of 4 such packets pre-empted themselves.
     - High
     - From the MTF on, a restart also needs the dominance test ``|C|^2 / (P Pd) > 1/2``, which
       the packet's own MTF and data pass only in short runs (``doc/sync.rst``).
     - ``weak_col0_*`` and ``qr_flat_restart`` on both builds, the restart cases of
       ``test-model`` and ``test-unit-sync``
   * - 25
     - ``AGC_SETTLE`` 1 and ``LOOP_GAIN`` 0x91, a one-stream packet pre-empted in its data by
       one 15 dB stronger. The new packet's coarse load set the load flag of ``oui_cfo`` before
       the old packet's last trim arrived, so the trim landed in the new packet's training and
       its ``FINE_FREQ`` read -1468 against its own estimate of -806.
     - Medium
     - A trim is taken only after the fine load since the last clear. The last trim of a
       pre-empted packet leaves before sample ``n_e + 141``, and the next fine load comes at
       least 257 samples after ``n_e`` (``doc/cfo.rst``, NCO).
     - ``restart_trim_*`` (true CFO and model), ``trim_after_clear`` of ``test-unit-sync``,
       the ``cfo`` and trim cases of ``test-model``, the assertion ``a_trim_lead``
   * - 26
     - The slip rule rested on the same timing as the trim. A slip request of a pre-empted
       packet after the next packet's detection would be held for that packet.
     - Low
     - ``oui_ctl`` takes a slip request only while a packet runs and its header is accepted.
     - The assertion ``a_slip_accepted``, ``sfo_slip`` and the ``restart_*`` runs on both builds
   * - 27
     - The first fix of row 24 skipped a training guard, packet samples 576 to
       ``639 + 160 N_LTF``, and then took the first data window's power as the reference. A
       packet 15 dB stronger arriving late in header symbol 1 or in the MTF was never taken, the
       current packet ran on with it in its data, and both were lost.
     - High
     - The guard is gone. Every sample is checked against the power at detection, with the
       dominance test from the MTF on.
     - ``restart_mtf_*``, ``restart_in_mtf``, ``restart_in_mtf_late`` and ``restart_training``
       on both builds
   * - 28
     - Read literally, a rule tied to packet sample ``p`` recurs every 2^16 samples in a long
       packet.
     - Low
     - The start of the training span is latched once per packet and holds until the packet
       ends.
     - The assertions ``a_span_start`` and ``a_span_once``. The restart of
       ``restart_wrap_strong`` of ``test-unit-sync`` now comes before the span, so that case
       no longer reaches it after the wrap
   * - 29
     - ``AGC_SETTLE`` 0, ``PLATEAU_LEN`` 0 and a stale header return whose tag has wrapped to
       the new packet's tag in the first cycle of its wait. That header is accepted at about
       ``n_e + 135``, before the old packet's last slip request at about ``n_e + 141``, and the
       slip is held for the new packet.
     - Low
     - None in this release. It needs a stale header with a wrapped tag, which is already a
       listed limit. A packet tag on the slip request would remove it.
     - Reasoned, listed in the known issues
   * - 30
     - The settle rule ``agc_settle + plateau_len <= 170`` of the first restart rule leaves out
       that the restart count needs ``plateau_len`` samples too. With 64 and 106 the new packet was detected 274 to 279
       samples after it arrived, past the 252 allowed, and ended as a false alarm.
     - Medium
     - The settle rule gives both limits, ``agc_settle + plateau_len <= 170`` and
       ``agc_settle + 2 plateau_len <= 200``, and row 39 brings the restart in the MTF and data
       back to the end of the count.
     - ``restart_settle_*`` and ``restart_settle136_*`` on both builds, the settle sweeps of
       ``test-model``
   * - 31
     - A packet 8 to 13 dB stronger arriving in the data was held to the data-power reference
       of row 27, 3 dB above an STF, and was taken only on its own long training, too late to
       be acquired, so both packets were lost.
     - Medium
     - The reference is the power at detection for the whole packet.
     - ``restart_data_*`` on both builds
   * - 32
     - ``RESTART_RATIO`` 0 or 1. Before the MTF the reference is the STF power, and the
       packet's own long training, 3 dB above it, passes the test (runs of up to 42 samples at
       ratio 1 and 20 MHz against a plateau of 32).
     - Low
     - None. Ratios from 2 up are the usable range (``doc/interface.rst``, ``RESTART_RATIO``).
     - Reasoned with a model of the documents, listed in the known issues
   * - 33
     - The rule of row 27 in the model of the documents: a packet of four streams with transmit
       antenna 0 12 dB weak and a new packet 15 dB above its STF power, arriving at packet
       samples 510 to 1800. In 56 of 76 arrivals no restart came, because the new STF does not
       dominate the current packet's own MTF and data. At 18 dB weak it failed in 158 of 160.
     - High
     - None. No rule found keeps both requirements on such a channel, because the new packet
       is weaker than the current packet's own MTF and data there. The outcome is stated in
       ``doc/interface.rst`` and ``doc/sync.rst``.
     - Reasoned with a model of the documents, listed in the known issues
   * - 34
     - A new packet a little above the current packet's MTF power passes the dominance test
       only on some samples, so the restart count reaches 32 late. At 40 MHz, four streams on a
       flat channel and a new packet 12 dB above the STF power at ``p = 900``, ``n_r`` came 229
       samples after the new STF and the detection 328 samples after it, past 252, so both
       packets were lost. About 4% of arrivals at ``p = 500`` to 1800 on balanced two- and
       four-stream packets lost both, and about 25% with transmit antenna 0 6 dB weak.
     - High
     - None in this release. A restart could be refused when the new packet can no longer be
       acquired, which keeps the current packet but not the new one.
     - Reasoned with a model of the documents, listed in the known issues
   * - 35
     - The power test counts the current packet's own power in the window, so the lowest step
       that pre-empts is 7.0 to 8.5 dB at ``RESTART_RATIO`` 3 in the STF, LTF and header
       against the 9.0 dB of the factor, and at ratio 2 it is 2.0 to 4.0 dB there and 5.5 to
       7.5 dB in the data, where the dominance test binds.
     - Medium
     - None in this release. The per-field behaviour is stated (``doc/sync.rst``). Testing the
       periodic part ``|C|`` against the reference instead would even it out.
     - Reasoned with a model of the documents, listed in the known issues
   * - 36
     - The packet's own MTF repeats the long training under the cover, and at 20 MHz its lag-32
       metric reached 0.536 where the cover sign flips. Over 1,152 packets the longest run of the
       packet's own strong samples was 8 to 10, so ``PLATEAU_LEN`` below that lets a packet with
       a weak transmit antenna 0 pre-empt itself.
     - Low
     - Superseded by row 39. The restart no longer relies on ``PLATEAU_LEN`` to hold the
       packet's own MTF out, and every ``PLATEAU_LEN`` is usable.
     - ``weak_col0_sweep_*`` on both builds, ``restart_own_plateau*`` of ``test-unit-sync``,
       the small-plateau case of ``test-model``
   * - 37
     - After a header outcome that ends the packet (invalid, unsupported or time-out) at about
       ``p = 600`` to 751, the search runs on the packet's own MTF. At 20 MHz with 2 or 4
       streams a detection came at ``p = 632`` to 1137 in 15 of 16 packets, so gain lock rises
       on a dead packet and a real packet must then exceed the MTF power.
     - Medium
     - None in this release. The search could be held off until the end of the longest MTF.
     - Reasoned with a model of the documents, listed in the known issues (``release_len_3_min``
       shows it on the RTL)
   * - 38
     - With the restart in the MTF or data about 99 to 110 samples after the new STF, the
       settle rule of row 30 allows ``AGC_SETTLE`` 138 with ``PLATEAU_LEN`` 32, and the new
       packet was then detected 272 to 283 samples after its STF, so both were lost.
     - Medium
     - Row 39 moves the restart in the data and in a one-stream MTF back to the end of the
       count. In the training span row 43 applies.
     - ``restart_settle136_*`` on both builds
   * - 39
     - The dominance test of row 24 was applied on every sample of the restart count. On a new
       STF it holds only from about 64 samples after the STF, so a packet 15 dB stronger
       arriving in a one-stream packet's data with ``AGC_SETTLE`` 120 and ``PLATEAU_LEN`` 32 was
       taken at ``n_r`` 95 to 106 and lost with the current packet. The packet's own MTF passed
       the test in runs of up to 10 samples, so ``PLATEAU_LEN`` 8 or less let a four-stream
       packet with a weak transmit antenna 0 pre-empt itself.
     - High
     - The restart count is that of the preamble. The sample that ends it must pass the
       periodicity test ``|C|^2 / (P Pd) > 3/8``, which holds on a new STF before the count
       ends, and in the training span of the MTF a dominance run of a fixed length.
     - ``restart_settle_*``, ``restart_settle136_*`` and ``weak_col0_sweep_*`` on both builds,
       the restart cases of ``test-model`` and ``test-unit-sync``
   * - 40
     - First reading of row 39, with a dominance run of 16 in the span. A 20 MHz packet of three
       streams, 50 ns Rayleigh, transmit antenna 0 18 dB weak, 45 dB SNR: its own MTF held
       ``|C|^2 / (P Pd)`` between 0.50 and 0.57 from packet sample 1114 to 1129, so it
       pre-empted itself at every ``PLATEAU_LEN`` from 1 to 32. Over 600 such packets the
       longest own run was 16 in one and 13 or more in nine.
     - High
     - The run is 32, as long as a guard interval. Over 4,000 such packets at 35 to 60 dB the
       longest own run was then 18, and no packet pre-empted itself.
     - Model of the documents, the small-plateau case of ``test-model``, ``weak_col0_sweep_*``,
       ``restart_run32`` of ``test-unit-sync``
   * - 41
     - First reading of row 39, with the span from packet sample 576. A new STF at packet
       samples 512 to 560 ended its count after 576 and needed the dominance run, so 48 of 240
       such arrivals at 15 dB came too late for ``AGC_SETTLE`` 136.
     - Medium
     - The span starts at 704, 32 samples before the guard interval of MTF symbol 1, the first
       that repeats the symbol before it. From 576 to 703 the packet's own ratio stayed below
       0.33 over about 8,100 packets of the review's model.
     - Model of the documents, ``restart_train_*`` of ``test-unit-sync``
   * - 42
     - First reading of row 39, with no test before the MTF. With ``PLATEAU_LEN`` 0 or 1 and
       ``RESTART_RATIO`` 2, a detection on a half-filled window let the packet's own long
       training pass the power test (4 of 16,320 checks). An echo at 32 samples, which cancels
       part of the STF, did the same at ``PLATEAU_LEN`` 16 to 128.
     - Medium
     - The periodicity test applies to every restart outside the span, also in the preamble.
     - Model of the documents, ``restart_echo`` of ``test-unit-sync``
   * - 43
     - In the training span the dominance run ends at ``n_r`` up to 117 samples after a new STF
       15 dB stronger, and up to 210 in one four-stream case at 12 dB whose new STF only just
       exceeds half of the window there. At ``PLATEAU_LEN`` 32 the largest usable
       ``AGC_SETTLE`` for a new packet arriving from packet sample 640 in a packet of two or
       more streams is about 100, against 136 elsewhere. A one-stream packet whose header comes
       at its deadline has the span from 704 to 751.
     - Medium
     - None in this release. The limit is stated (``doc/sync.rst``). A dominance run that
       tolerates a single missed sample might shorten it and has not been tried.
     - Model of the documents, listed in the known issues
   * - 44
     - With ``RESTART_RATIO`` 1 and ``PLATEAU_LEN`` up to 4, or ``PLATEAU_LEN`` 0 or 1 after a
       search that resumes inside an STF, the detection comes on a window with only part of
       the STF, and the rest of the same STF passes both tests and pre-empts the packet (1,270
       of 31,680 checks at ratio 1, none at 2 and 3).
     - Low
     - None. The STF is periodic, so the periodicity test cannot hold it out. The cases are
       stated (``doc/sync.rst``).
     - Model of the documents and ``test-model``, listed in the known issues
   * - 45
     - A channel with an echo 32 samples after the main path, at -0.5 to -0.9 of it, cancels
       most of the STF, so the reference is low, and makes the header, MTF and data repeat at
       lag 32. 333 of 3,648 checks at ``RESTART_RATIO`` 3 pre-empted the packet, at every
       ``PLATEAU_LEN`` up to 255.
     - Low
     - None in this release. Such an echo (0.8 us at -6 dB or stronger) lies well outside the
       delay spreads of the test plan. Requiring the periodicity test on every sample of the
       count removed it from ``PLATEAU_LEN`` 64 up, at about 20 samples of restart delay.
     - Model of the documents, listed in the known issues
