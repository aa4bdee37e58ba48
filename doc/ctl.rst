Control unit
============

``oui_ctl`` sequences each packet through the receiver. Every packet is given a tag and a copy
of the configuration, and one descriptor per symbol is sent to the FFT ahead of the symbol's
window. The unit takes the decoded header back from the external decoder and tells the channel
estimator when the MIMO training is complete. At the end of the packet it re-arms the sync. The
LLR beats of ``oui_det`` are buffered here in front of the AXI4-Stream port, and the unit also
holds the APB4 registers, the status and the interrupt. The registers are listed in the
"Registers" section of ``doc/interface.rst``.

The unit is built from four blocks:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``oui_ctl_seq``
     - Packet state, tags, packet context, descriptors, training-complete event, re-arm and
       end causes
   * - ``oui_ctl_hdr``
     - Header-return port, tag and validity checks, deadline and discards
   * - ``oui_ctl_llr_buf``
     - LLR elastic buffer in 1R1W RAM, credit return and the registered AXI4-Stream output
   * - ``oui_ctl_regs``
     - APB4 slave, configuration registers, status, counters and interrupt

All times inside the unit are given in accepted samples where they concern the air and in
cycles where they concern a handshake. Sample ``n`` below is the accepted-set index on
``i_in_idx`` (16 bits, wrapping), and packet sample ``p`` is ``p0 + p`` modulo 2^16, where
``p0`` is taken from ``i_sync_info.p0`` at the fine-timing event.

Packet sequencer
----------------

Packet states
~~~~~~~~~~~~~

The sequencer holds at most one packet. It is idle after reset.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - Idle
     - No packet. The sync searches.
   * - Detected
     - ``i_det_valid`` has been seen. The tag and context are assigned and the sequencer waits
       for fine timing.
   * - Running
     - ``i_tim_valid`` has been seen. Descriptors are issued, the header is awaited and then
       used, and the packet ends at its last data sample or at an abort.

At ``i_det_valid`` the sequencer assigns the packet tag and copies the packet context. The tag
is a 4-bit counter that is 0 for the first detection after reset and increments at every
detection, including detections that later end as false alarms. The context copies these
register fields: ``bw40``, ``gi_short``, ``smooth``, ``sigma2_floor`` and ``llr_scale``. Every
descriptor of the packet carries the context, so a register write during a packet applies from
the next detection. The detection threshold and plateau length are not copied. ``oui_sync``
reads them live on ``o_cfg`` while it searches, and ``restart_ratio``, ``agc_settle`` and
``enable`` are also read live by their units. ``oui_trk`` takes ``loop_gain`` at data symbol 0
and holds it for the packet.

At ``i_tim_valid`` the sequencer takes ``p0`` from ``i_sync_info``, enters the running state,
starts to await the header and starts issuing descriptors.

Descriptors
~~~~~~~~~~~

The sequencer issues the symbols of a packet in this order: long symbols 0 and 1, header
symbols 0 and 1, MTF symbols 0 to N_LTF-1, data symbols 0 to N_SYM-1. A descriptor is issued by
a transfer on ``o_desc_valid`` and ``i_desc_ready``. Each descriptor has an issue sample, which
is its window start ``w`` less the lead ``DESCRIPTOR_LEAD = 8`` samples. The window starts are those
of ``doc/interface.rst``:

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Symbol
     - Window start ``w`` (packet sample)
     - Condition besides the issue sample
   * - Long symbol ``i`` (0, 1)
     - ``128 i - 4``
     - None
   * - Header symbol ``h`` (0, 1)
     - ``284 + 160 h``
     - None
   * - MTF symbol 0
     - 604
     - None
   * - MTF symbol ``i`` (1 to N_LTF-1)
     - ``604 + 160 i``
     - Header accepted
   * - Data symbol ``j``
     - ``572 + 160 N_LTF + j (G+128) + G`` plus the slips taken so far
     - Header accepted

A descriptor is presented once the previous descriptor has been transferred, the sample
before its issue sample (or a later one) has been accepted, and its condition holds. It thus
counts as issued at its issue sample, ahead of anything that ``oui_sync`` decides on that
sample (see "Packet end and re-arm"). The issue sample
of a data descriptor is taken from its window before the slip that the descriptor itself
carries, so a carried slip of -1 leaves a lead of 7 samples and +1 a lead of 9. The issue
sample of long symbol 0 has always passed at the fine-timing event, so that descriptor is
presented at once, and the FFT takes its window from its input FIFO. Every other descriptor
is presented before its window starts, with one exception. With one stream and the 0.4 us data
GI, the issue sample of data symbol 0 (packet sample 740) comes before the header deadline, so
a header accepted late presents that descriptor up to about 3 samples after its window start.
The FFT is then still flushing MTF symbol 0 and reads the window from its input FIFO.

In cycles, long symbol 0 is presented in the cycle after ``i_tim_valid``, which is the first
cycle of the header wait. Every later descriptor is presented in the second cycle after
``i_in_valid`` of the sample before its issue sample, so it is out before anything that
``oui_sync`` reports with the ``i_in_valid`` of the issue sample itself. A descriptor is
transferred in the cycle it is presented when ``i_desc_ready`` is high, which the FFT queue
always is at that point of a packet. A descriptor held back for the header is presented in the
third cycle after the header transfer. ``o_desc_valid`` then stays high and ``o_desc`` stays
stable until the transfer, except that an end of the packet withdraws a descriptor that has not
been transferred.

Long symbol 0 is therefore transferred before any header transfer can end the wait. A header
outcome in the first cycle of the wait ends the packet in the cycle of that transfer, so long
symbol 0 is still processed and its header pass keeps its bank. If ``i_desc_ready`` is low in
that cycle, the descriptor is pending like any other, and an end of the packet withdraws it, a
header outcome included. The packet then starts no QR pass.

.. list-table:: Descriptor fields
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Value
   * - ``ctx``
     - The packet context copied at detection, with the packet tag
   * - ``kind``, ``idx``
     - ``SYM_LTF``, ``SYM_HDR``, ``SYM_MTF`` or ``SYM_DATA``, and the index within that kind
   * - ``win``
     - Sample index of the first window sample, ``p0 + w`` modulo 2^16, slips included
   * - ``slip``
     - The slip this symbol takes (-1, 0 or +1), already included in ``win``. Zero except on
       data descriptors
   * - ``nss_m1``
     - Header stream count less one on data descriptors, 0 on all others
   * - ``modu``
     - Header modulation on data descriptors, BPSK on all others
   * - ``last``
     - High on data symbol N_SYM-1 only
   * - ``qr_bank``
     - The header-pass bank on long and header descriptors, the data-pass bank on MTF and data
       descriptors

Data windows follow each other by ``G + 128`` samples, ``G = 16`` when ``ctx.gi_short`` is set
and 32 otherwise. A slip request on ``i_slip_valid`` is held and carried by the next data
descriptor presented after it, which moves that window and every later one by ``i_slip``. A
request that arrives before the first data descriptor waits for it. A held request is dropped
when the packet ends, and a request made while no packet is running, or before the running
packet's header is accepted, is ignored. Slip requests come only from data symbols, which
follow the acceptance, and those of a pre-empted packet end long before the next packet's
header can be accepted, so a slip never reaches another packet. Only one request can be held. ``oui_trk`` never makes a second
request while one is outstanding, and this is asserted. In normal timing the carrying symbol
is the first one whose window has not started, because the tracking fit of symbol ``n``
completes about 56 samples after its end while the descriptor of symbol ``n+2`` is issued at
least 140 samples after that end.

QR banks
~~~~~~~~

``oui_sqrd`` has two QR banks and runs two passes per packet, the header pass over the
long-symbol estimate and the data pass over the MTF estimate. Each pass takes the bank that
the previously started pass did not take, so a pass never overwrites the bank of the pass
before it. The header pass starts when the descriptor of long symbol 0 is transferred, and the
data pass starts with ``o_train_valid``. The data-pass bank is the complement of the header-pass
bank of the same packet. A packet that ends before ``o_train_valid`` has started only its header
pass, so the next packet's header pass takes the other bank. A packet whose long symbol 0 was
withdrawn has started no pass, and the next packet's header pass takes the same bank. The first
header pass after reset takes bank 0.

Training complete
~~~~~~~~~~~~~~~~~

``o_train_valid`` is high for one cycle once the header of the running packet is accepted and
the flush of MTF symbol N_LTF-1 has started. The flush start is ``i_flush_valid`` with a
descriptor of the running packet's tag, kind ``SYM_MTF`` and that index. The sequencer counts
the MTF flushes of the running packet, so the order of the header and the last flush does not
matter. N_LTF is 1, 2 and 4 for 1, 2, and 3 or 4 streams. ``o_train`` carries the tag,
``n_ltf_log2`` (0, 1, 2), ``nss_m1`` and the data-pass bank. The event is sent at most once per
packet and never after the packet has ended.

The event leaves in the second cycle after the later of the flush start and the accepted header
transfer. An end of the packet decided before that cycle wins, because the event must not follow
the end, so a pre-emption stops the event unless ``i_restart_valid`` comes in the cycle of
``o_train_valid`` or later. The flush of an MTF window starts 21 cycles after the strobe of its
last sample ``m`` (1 cycle in ``oui_sync``, 12 in ``oui_cfo`` and 8 in ``oui_fft``, whose input
FIFO is empty by then), and ``i_restart_valid`` comes 1 cycle after the strobe of ``n_e``. The
event is therefore sent only if the strobe of ``n_e`` is at least 22 cycles after that of ``m``,
which at ten cycles a set first holds for ``n_e = m + 3``.

Packet end and re-arm
~~~~~~~~~~~~~~~~~~~~~

The last data sample of a packet is ``E = w_last + 131``, where ``w_last`` is the window start of
data symbol N_SYM-1 with its slips. When sample ``E`` is accepted the packet ends as completed.
The sequencer ends a packet early for the causes below. After an end no further descriptor of
that packet is issued, a presented descriptor is withdrawn, the header is no longer awaited and
the training-complete event is not sent. Symbols whose descriptors were transferred before the
end, or in the cycle in which the end is decided, are processed by the FFT and give their LLR
blocks.

.. list-table::
   :header-rows: 1
   :widths: 8 22 48 22

   * - Code
     - Cause
     - When
     - ``o_arm``
   * - 0
     - Completed
     - Sample ``E`` accepted
     - Yes
   * - 1
     - False alarm
     - ``i_fail_valid`` while detected or running
     - No
   * - 2
     - Pre-empted
     - ``i_restart_valid`` while detected or running. A fall of ``i_gain_lock`` without
       ``i_fail_valid``, or a new ``i_det_valid``, while detected or running, also ends the
       packet this way
     - No
   * - 3
     - Header invalid
     - Awaited header with ``i_hdr_ok`` low or length zero
     - Yes
   * - 4
     - Unsupported
     - Awaited header with stream count out of range
     - Yes
   * - 5
     - Header timeout
     - No header accepted by the deadline
     - Yes

``o_arm`` is high for one cycle, the cycle after the ending event (the ``i_in_valid`` of sample
``E``, the header transfer, or the deadline cycle). A false alarm and a pre-emption are decided
by ``oui_sync``, which re-arms by itself, after a pre-emption once gain lock has been held low
for the AGC settle time, so no ``o_arm`` follows them. ``oui_sync`` raises ``o_fail_valid`` no
later than the first cycle in which it holds ``o_gain_lock`` low, so that a false alarm is not
taken for a pre-emption. A new ``i_det_valid`` during a
packet ends that packet as pre-empted and starts the new one in the same cycle.

Within one accepted sample the order is fixed. Descriptors whose issue sample is that sample
are issued first, and an abort that ``oui_sync`` decides on that sample applies after them, so
it stops the descriptors of every later sample. ``oui_sync`` reports such an abort
(``o_restart_valid`` with the fall of ``o_gain_lock``) in the cycle of ``o_in_valid`` of the
deciding sample. When that sample is ``E``, the restart wins. The packet ends as pre-empted and
no ``o_arm`` follows. A header transfer applies before every descriptor presented after it,
which for a descriptor with issue sample ``n`` means a transfer no later than the second cycle
after the port strobe of sample ``n - 1``.

``oui_sync`` searches again from the first sample whose ``i_in_valid`` comes after the cycle of
``o_arm``. At the ports this means the following. After a completed packet the search starts
with sample ``E + 1``. After a header outcome or a deadline in cycle ``t`` it starts with the
first sample whose strobe at ``i_smp_valid`` is in cycle ``t + 1`` or later, so a strobe in
cycle ``t`` itself still belongs to the ended packet.

Header return
-------------

The rules seen at the port are those of the "Header return" section of ``doc/interface.rst``.
``o_hdr_ready`` is low in reset and high in every other cycle. The header of the running packet
is awaited from the cycle after ``i_tim_valid`` until a header transfer with a matching tag, the
end of the deadline cycle, or another end of the packet. A transfer is checked in this order:

1. Not awaited, or ``i_hdr_tag`` differs from the running packet's tag: discarded.
2. ``i_hdr_ok`` low: header invalid.
3. ``i_hdr_nss`` is 0 or above ``MAX_STREAMS``: unsupported.
4. ``i_hdr_len`` is 0: header invalid.
5. Otherwise accepted. Stream count, modulation and length are kept for the packet.

From the cycle after an accepted transfer until the packet ends, ``o_hdr_accepted`` is high and
``o_hdr_streams`` holds ``Nss - 1``. ``oui_sync`` ends the training span of its restart check
with them (``doc/sync.rst``, Restart on a stronger packet), and the slip rule below uses the
same state.

Every modulation code is supported. A discarded transfer increments the discard counter and
sets ``HDR_DISCARD`` in the interrupt status. Any other transfer ends the wait. A transfer in
the cycle in which ``oui_sync`` ends the packet, or in which sample ``E`` is accepted, is not
awaited and is discarded.

The deadline is counted in cycles from the strobe of packet sample 735 at ``i_smp_valid``.
``oui_sync`` passes the strobe to ``i_in_valid`` ``IN_LAT = 1`` cycle later, and the unit
compensates, so the deadline cycle is exactly the 160th cycle after the port strobe. A transfer
in the deadline cycle is on time. If no awaited transfer has been made by the end of the
deadline cycle, the packet ends as a header timeout, and a transfer one cycle later is
discarded as not awaited.

The header LLRs leave after the window of MTF symbol 0 has been issued, so a header outcome of
a normal packet never meets a descriptor issue. A return that arrives early in the wait can
only be a stale one whose tag has wrapped to the running packet's tag, and it is taken as that
packet's header.

LLR elastic buffer
------------------

The buffer holds ``LLR_BUF_DEPTH = 2 MAX_STREAMS MAX_DATA`` beats (864 in the default build,
208 in the minimum build) in one ``oui_ram_1r1w`` of 63-bit words: TUSER, TLAST and the 36
data bits. ``oui_det`` writes at most one beat per cycle with ``i_llr_valid``. Beats leave in
the order in which they arrived.

A read moves a beat from the RAM into an output queue of four beats in flops, whose head is the
output register that drives ``o_llr_tvalid``, ``o_llr_tdata``, ``o_llr_tuser`` and
``o_llr_tlast``. A read is made in every cycle in which the RAM holds a beat and fewer than four
beats are in the output queue or on their way to it. With ``i_llr_tready`` held high the port
sends one beat per cycle without a gap. A beat written into an empty buffer is presented on the
port in the fourth cycle after its ``i_llr_valid``.

``o_credit_ret`` is high for one cycle for every beat read from the RAM, in the cycle after the
read, so every pulse frees one RAM word. ``oui_det`` starts with ``LLR_BUF_DEPTH`` credits after
reset, takes one per beat it commits and adds one per pulse. The output queue is not counted in
the credits, so with TREADY low the unit holds ``LLR_BUF_DEPTH + 4`` beats before the credit
runs out.

``oui_det`` never writes when it has no credit, so the RAM is never written while full. If it
were, the beat would be dropped, the pointers would not move and ``LLR_OVF`` would be set in
the interrupt status. An assertion checks that this does not happen.

The AXI4-Stream output follows the protocol. ``o_llr_tvalid`` stays high until the transfer,
and TDATA, TUSER and TLAST stay stable while TVALID is high and TREADY low. Beats in the buffer
are lost at reset.

Status and counters
-------------------

The status registers hold these values. The register addresses and fields are in
``doc/interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Value
     - Source
   * - Last packet tag and cause
     - Written at every packet end with the codes of the table above, with a valid bit
   * - Last header
     - Stream count, modulation, length and tag of the last accepted header
   * - Sync power and frequencies
     - ``i_sync_info.power`` at ``i_det_valid``, ``coarse_freq`` at ``i_tim_valid`` and
       ``fine_freq`` at ``i_fine_valid``
   * - Error energy per stream
     - ``i_err_energy`` at every ``i_err_valid``
   * - Dropped-symbol count
     - One per ``i_tb_drop`` pulse
   * - Discarded header-return count
     - One per discarded header transfer
   * - Clipped-sample count
     - One per ``i_smp_clip`` pulse
   * - Busy, header wait, gain lock, LLR data pending
     - Live state of the sequencer, the header block, ``i_gain_lock`` and the elastic buffer

The counters are 16 bits wide and saturate at 65,535.

Interrupt
---------

The interrupt status register holds sticky event bits. An event sets its bit at most two
cycles after the event (a packet end two cycles after the end is decided, the other events one
cycle after their input pulse), and software clears it by writing one. ``o_irq`` is registered
and is high when any bit is set in both the status and the enable register, one cycle after
the bit sets.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Event
   * - 0
     - ``DONE``
     - A packet completed
   * - 1
     - ``ABORT``
     - A packet ended as header invalid, unsupported, header timeout or pre-empted
   * - 2
     - ``FALSE_ALARM``
     - A packet ended as a false alarm
   * - 3
     - ``OVERFLOW``
     - A symbol was dropped from the tone buffer (the overflow flag)
   * - 4
     - ``HDR_DISCARD``
     - A header transfer was discarded
   * - 5
     - ``SMP_ERR``
     - A sample strobe came less than ten cycles after the last accepted one (the sticky
       sample-strobe error)
   * - 6
     - ``LLR_OVF``
     - A beat reached the full elastic buffer

Register access
---------------

The APB4 slave completes every transfer in the access phase, with ``o_apb_pready`` high in
every cycle outside reset. Reads return the register contents of the setup cycle, the cycle in
which ``psel`` is high and ``penable`` low, and ``o_apb_prdata`` and ``o_apb_pslverr`` are
registered at the end of it. Writes take effect at the end of the access cycle. A counter
clear that meets an increment leaves the counter at 1, and an event wins over the clear of its
interrupt bit. Every case of a read or clear that meets a change is given cycle by cycle under
register races in ``doc/interface.rst``.

Reset
-----

Every control register of the unit is reset by ``i_rst_n``. The reset puts the sequencer in the
idle state, empties the elastic buffer, sets the registers to their reset values, sets the tag
counter to 0 and the next header-pass bank to 0, and clears the status, counters and
interrupt. The first cycle out of reset is the one after the first clock edge at which
``i_rst_n`` is sampled high. In it ``o_hdr_ready`` and ``o_apb_pready`` are high.

No register of the unit needed a reset added for gate-level runs from X. The storage words of
the output queue (``oui_fifo``) and of the elastic buffer RAM are the only state without
reset. The queue head is taken only when the queue is not empty, and a buffer word is read
only after the detector has written it.

The library modules shared with the other units keep their data registers without reset.
``oui_delay`` resets only its valid bits, ``oui_fifo`` only its pointers and count, and
``oui_ram_1r1w`` nothing. Each unit that uses them either feeds them from reset registers or
reads them only behind a reset valid bit.

Assertions
----------

The RTL checks these properties in simulation:

* TDATA, TUSER and TLAST are stable and TVALID stays high while TVALID is high and TREADY low.
* No beat is written into the full elastic buffer, and the output queue never overflows.
* No descriptor is transferred outside the running state, and ``o_desc`` is stable while
  ``o_desc_valid`` is high and ``i_desc_ready`` low, unless the packet ends.
* At most one slip request is held, and only while the running packet's header is accepted.
* ``o_train_valid`` is sent at most once per packet.
* APB4 ``penable`` follows a setup cycle and the address and controls are stable in the access
  phase.
* The FIFO is neither pushed when full without a pop nor popped when empty.

Cover properties mark two corner cases for coverage: a credit return in the cycle a beat
leaves on the AXI4-Stream port (``c_credit_with_output``), and a header transfer on the
deadline cycle (``c_header_on_deadline``), also as an accepted header
(``c_header_accept_on_deadline``).

Unit testbenches
----------------

Two self-checking testbenches in ``dv/unit/ctl/`` run under ``make test-unit-ctl`` with
assertions on. Their expected values come from the rules of this document and
``doc/interface.rst``, computed in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - What it checks
   * - ``tb_ctl_llr_buf``
     - The elastic buffer against a reference queue, with a detector model that spends and
       takes back credit: every beat in order and unchanged, no loss, the latency of 4 cycles,
       one beat per cycle out of a full buffer with TREADY high, ``LLR_BUF_DEPTH + 4`` beats
       held with TREADY low, random TREADY at 100, 80, 60, 50 and 27 percent with long stops,
       and reset in mid-traffic. It runs in both builds with three seeds each.
   * - ``tb_ctl``
     - The whole unit with a model of the sample strobes, the sync events, the FFT queue and
       the header decoder: every descriptor's kind, index, window, context, bank and fields,
       the cycle of every presentation, the training-complete event and its cycle, ``o_arm``
       and its cycle for every end cause, restarts on the sample before and on the issue
       sample of MTF symbol 0 and on sample ``E``, the header on the deadline cycle and one
       cycle later, a header in the first cycle of the wait (accepted, invalid, and invalid with
       the FFT queue not ready in that cycle), a stale tag, slips of +1 and -1, a
       configuration written during a packet, uneven strobes with random FFT backpressure, and
       the registers (reset values, write and read back, byte strobes, ``pslverr``,
       write-one-to-clear with a colliding event, captures, counters and their clear, the
       interrupt, and the register races of ``doc/interface.rst`` at the exact cycle). It runs in both builds, and in the minimum
       build its three- and four-stream packets end as unsupported.

A full run of ``tb_ctl`` takes about 319,000 cycles in the default build and 291,000 in the
minimum build. Its watchdog ends a run that reaches 1,200,000 cycles as a failure, so a fault
that stalls a packet is reported within seconds.

