Unit layout
===========

The receiver is laid out on ASAP7 with the stock OpenROAD-flow-scripts at ``$FLOW_HOME``, one
unit at a time. Every unit is its own top with its own register-file macros, and every run
uses the same configuration, ``syn/pnr/config.mk``, and the same constraints,
``syn/constraint.sdc``. The full receiver is far too large for one run on the project machines,
so no layout of the top ``oui_rx`` exists.

Running the flow
----------------

You run one unit with ``make pnr-<unit>`` (for example ``make pnr-oui_cfo``) and every unit,
smallest first, with ``make pnr``. Each unit is built in ``build/pnr/<unit>`` with the flow
variant named after its build, so the results of ``oui_trk`` are in
``build/pnr/oui_trk/results/asap7/oui_trk/min``. After the final report of the flow, the target
times the routed design at both corners with ``syn/pnr/corners.tcl``, which writes
``7_corners.rpt`` beside the flow's own reports. ``make pnr-report`` then prints one line per
unit with ``scripts/pnr_report.py``. The script fails when a report, a figure or a port delay
is missing, and marks a unit ``FAIL`` when it misses any of the goals below.
``make pnr-synth-<unit>`` runs only the Yosys step, which is enough to learn the cell count.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Use
   * - ``PNR_UNITS``
     - Units that ``make pnr`` runs, in order
   * - ``PNR_BUILD_<unit>``
     - ``default`` or ``min`` (``rtl/oui_rx_min.f``)
   * - ``PNR_CORES``
     - Threads given to OpenROAD, 4 by default

A run of 11,000 cells needs about 4 GB and one of 40,000 cells about 12 GB. The flow stops
with an error when a net is left unrouted.

Goals
-----

Every unit must reach the following at 2,500 ps.

- Every net routed.
- No violation left by the detailed router.
- No negative setup or hold slack at the WC (slow) and BC (fast) corners, with parasitics
  extracted from the routed design.
- A minimum and a maximum delay on every data port.

Constraints
-----------

``syn/constraint.sdc`` takes the top from ``DESIGN_NAME``, so it applies to the ports of
whichever unit is loaded. Inputs are driven by a ``BUFx2`` and outputs carry 4 fF. A fifth of
the period (500 ps) is left for logic outside the unit on every port. The minimum input delay
is 50 ps and the minimum output delay is -50 ps, which stands for a 50 ps hold time in the
receiving flops.

The port delays refer to a virtual clock, ``core_io_clk``, with a source latency of 70 ps.
Note that a unit's neighbours sit on the same clock tree. Timed against an ideal clock at the
port, every input that is registered directly fails hold by about the insertion delay once
the tree is built, and the hold repair in ``oui_ctl`` gave up after 1,651 buffers. The 70 ps is
the fast-corner insertion delay of the ``oui_cfo`` layout. The slow-corner tree is longer
(about 120 ps), which costs input hold slack at WC and is repaired by the flow. Before the
clock tree is built, ``core_clk`` carries the same 70 ps as ideal latency, so synthesis
timing is not changed by the virtual clock.

The register-file macros have one Liberty file, which is read for both corners. Their timing
at BC is therefore the slow-corner timing.

Results
-------

The figures below were measured by ``make pnr-<unit>`` and summarized by ``make pnr-report``.
Slack is in ps. The cell counts include the buffers added by the flow, but not the tap and
filler cells.

.. list-table::
   :header-rows: 1
   :widths: 12 10 9 8 10 10 10 10 10 6 9 8 8

   * - Unit
     - Build
     - Cells
     - Macros
     - Core (um²)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Minutes
     - Peak GB
   * - ``oui_ctl``
     - default
     - 8,296
     - 7
     - 7,115
     - 1,336.4
     - 48.2
     - 1,680.3
     - 24.8
     - 0
     - 0
     - 23
     - 4.1
   * - ``oui_cfo``
     - default
     - 11,308
     - 0
     - 3,442
     - 616.8
     - 36.8
     - 1,396.1
     - 10.2
     - 0
     - 0
     - 72
     - 3.7
   * - ``oui_trk``
     - min
     - 39,676
     - 0
     - 13,007
     - 781.1
     - 61.9
     - 1,605.0
     - 28.1
     - 0
     - 0
     - 101
     - 11.8

Every unit in the table meets every goal. The runs shared the machine with testbench builds
and synthesis, with four OpenROAD threads for ``oui_trk`` and two or three for the others.
``oui_ctl`` was laid out from the present RTL. ``oui_cfo`` and ``oui_trk`` were laid out from
the RTL as it stood before the whole-word renaming of parameters, instances and signals in
those units, which changes names only. ``oui_trk`` is laid out in the minimum build, where
the tracking loops serve two streams instead of four.

Units not laid out
------------------

``oui_fft``, ``oui_sync``, ``oui_chest``, ``oui_det`` and ``oui_sqrd`` have not been laid out.
The table gives their size after ``make synth`` in both builds. The layout of ``oui_trk``
took 101 minutes and 11.8 GB for 39,676 cells, so the smallest of them, ``oui_fft``, would
need about three hours and close to 18 GB, which leaves no room for other work on the machine.
None of them has a reduced size yet. The minimum build keeps the four antennas and the
128-point FFT, so it hardly shrinks ``oui_fft`` and ``oui_sync``.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25

   * - Unit
     - Cells, default build
     - Cells, minimum build
   * - ``oui_fft``
     - 62,830
     - 62,830
   * - ``oui_sync``
     - 108,587
     - 108,457
   * - ``oui_chest``
     - 127,651
     - 96,686
   * - ``oui_det``
     - 138,950
     - 115,706
   * - ``oui_sqrd``
     - 1,719,120
     - 574,780
