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

A run of 12,000 cells needs about 4.5 GB. The flow stops with an error when a net is left
unrouted.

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
Slack is in ps.

.. list-table::
   :header-rows: 1
   :widths: 12 10 9 8 10 10 10 10 10 6 9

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
   * - ``oui_ctl``
     - default
     - 7,934
     - 7
     - 7,110
     - 1,302.6
     - 37.2
     - 1,672.5
     - 9.6
     - 0
     - 0
   * - ``oui_cfo``
     - default
     - 12,044
     - 0
     - 3,541
     - 622.6
     - 39.6
     - 1,503.3
     - 32.3
     - 0
     - 0

Both units meet every goal. The cell counts include the buffers added by the flow, but not
the tap and filler cells. Each run needed about 4.5 GB. ``oui_cfo`` was laid out before the
ports were moved to ``core_io_clk``, so its row was timed with an ideal port clock. Timed
against the present SDC, the same layout has 622.6 and 72.9 ps of setup and hold slack at WC
and 1,433.3 and 9.1 ps at BC.

Units not laid out
------------------

The other units were synthesized with ``make pnr-synth-<unit>`` and not laid out, because
the runs above took 40 to 80 minutes each on a loaded machine and these units are three to
ten times larger.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Cells after synthesis
     - Build that fits
   * - ``oui_trk``
     - 52,606 (37,834 in the minimum build)
     - Minimum build
   * - ``oui_fft``
     - 60,530
     - Not tried. The minimum build keeps the 128-point FFT
   * - ``oui_sync``
     - 100,956
     - Not tried. The minimum build keeps the four antennas, so little reduction is expected
   * - ``oui_chest``
     - 116,150
     - Not tried
   * - ``oui_sqrd``, ``oui_det``
     - Not measured
     - Not tried

The synthesis of ``oui_sqrd`` was stopped after 69 minutes in ABC, and ``oui_det`` was not
started. The layout of ``oui_trk`` in the minimum build was stopped halfway through the first pass
of the detailed router, when it held 9.8 GB. Up to global routing it had no setup or hold
violation (592.6 ps of setup and 25.6 ps of hold slack after 2,925 hold buffers), but these
figures are not results.
