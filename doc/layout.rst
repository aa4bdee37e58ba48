Unit layout
===========

The receiver is laid out on ASAP7 with the stock OpenROAD-flow-scripts at ``$FLOW_HOME``, one
unit at a time. Every unit is its own top with its own register-file macros, and every run
uses the same configuration, ``syn/pnr/config.mk``, and the same constraints,
``syn/constraint.sdc``. The full receiver is far too large for one run on the project machines,
so no layout of the top ``oui_rx`` exists.

Running the flow
----------------

Three units fit the machine whole. You lay them out with ``make pnr-<unit>`` (for example
``make pnr-oui_cfo``). The other five are far past 40,000 cells, so blocks and a global routing
stand in for each of them. ``make pnr-<block>`` lays out one block of a unit in full, through
detailed routing, with the top parameters of the instance it stands for.
``make pnr-grt-<unit>`` places the whole unit, builds its clock tree and routes it globally, but
does not route it in detail. It then times the placed unit at both corners with wires estimated
from the global routing guides.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Unit
     - Laid out in full
     - Why this block
   * - ``oui_fft``
     - ``oui_fft_bf`` (``STAGE`` 2)
     - The largest butterfly stage, with its delay line and rounding
   * - ``oui_sync``
     - ``oui_sync_fcfo``
     - The fine-CFO correlator, with the complex product that also ends the worst path of
       ``oui_sync`` in synthesis
   * - ``oui_chest``
     - ``oui_chest_noise``
     - The noise-variance estimator, the largest block without a shared multiplier
   * - ``oui_det``
     - ``oui_det_rotate``
     - The 20x16 phase rotation
   * - ``oui_sqrd``
     - ``oui_sqrd_cmul`` (``A_W`` 23, ``B_W`` 18)
     - The 23x18 complex product of the column update, split over two stages
   * - ``oui_fft``
     - ``oui_fft_twiddle`` (``STAGE`` 6)
     - Holds the worst path of ``oui_fft``, from the operand register into the split low
       product
   * - ``oui_sync``
     - ``oui_sync_acorr``
     - Holds the worst path of ``oui_sync``, from the slot select into the complex product
   * - ``oui_chest``
     - ``oui_cmul`` (``A_W`` 16, ``B_W`` 16)
     - One antenna of the rotation in ``oui_chest_update``, which holds every cell of the worst
       path of ``oui_chest`` except its start flop in ``oui_chest_cordic``
   * - ``oui_det``
     - ``oui_det_row``
     - Holds the worst path of ``oui_det``, from the row register into the antenna products
   * - ``oui_sqrd``
     - ``oui_sqrd_single`` (``META_W`` 9)
     - Holds the worst path of ``oui_sqrd`` in the minimum build, from the H read port into
       the squares
   * - ``oui_sync``
     - ``oui_sync_seq``
     - The sequencer with the restart check and its training span
   * - ``oui_sqrd``
     - ``oui_sqrd_store`` (default build), placed and routed globally only
     - Holds the worst path of ``oui_sqrd`` in the default build, from the tone port into the
       read address of a QR-store macro

``make pnr`` lays out the three whole units and eleven of the blocks, and ``make pnr-grt`` runs
the global routing of the five large units and of ``oui_sqrd_store``
(``PNR_GRT_BLOCKS``), whose detailed routing does not fit this machine. Each run is built in
``build/pnr/<unit>`` with the flow variant named after its build (``-grt`` added for global
routing), so the results of ``oui_trk`` are in ``build/pnr/oui_trk/results/asap7/oui_trk/min``.
After the flow, the target times the design at both corners with ``syn/pnr/corners.tcl``,
which writes ``7_corners.rpt`` (``7_corners_grt.rpt`` after global routing) beside the flow's
own reports. ``make pnr-report`` and ``make pnr-report-grt`` then print one line per run with
``scripts/pnr_report.py``. The script fails when a report, a figure or a port delay is
missing, and marks a run ``FAIL`` when it misses a goal below. A global-routing run is judged
on slack only, because it has no detailed routes. ``make pnr-synth-<unit>`` runs only the
Yosys step, which is enough to learn the cell count.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Use
   * - ``PNR_UNITS``
     - Units that ``make pnr`` lays out whole
   * - ``PNR_BLOCKS``
     - Blocks that ``make pnr`` lays out for the large units
   * - ``PNR_GRT_BLOCKS``
     - Blocks that ``make pnr-grt`` places and routes globally only
   * - ``PNR_LARGE``
     - Units that ``make pnr-grt`` places and routes globally
   * - ``PNR_BUILD_<name>``
     - ``default`` or ``min`` (``rtl/oui_rx_min.f``)
   * - ``PNR_PARAMS_<name>``
     - Top parameters of a block, as name and value pairs
   * - ``PNR_VARS_<name>``
     - Flow variables of one run, as make assignments (``HOLD_SLACK_MARGIN=40`` for
       ``oui_cmul``)
   * - ``PNR_CORES``
     - Threads given to OpenROAD, 4 by default

Detailed routing takes most of the time and memory. It needed 6.1 GB for the 9,249 cells of
``oui_det_rotate`` and 11.8 GB for the 39,676 cells of ``oui_trk``. Placement and global
routing of the whole ``oui_det`` (104,574 cells) peaked at 2.4 GB. The flow stops with an error
when a net is left unrouted.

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
the fast-corner insertion delay of the first ``oui_cfo`` layout. The slow-corner tree is longer
(about 120 ps), which costs input hold slack at WC and is repaired by the flow. Before the
clock tree is built, ``core_clk`` carries the same 70 ps as ideal latency, so synthesis
timing is not changed by the virtual clock.

The register-file macros have one Liberty file, which is read for both corners. Their timing
at BC is therefore the slow-corner timing.

Results
-------

The figures below were measured by ``make pnr-<name>`` and ``make pnr-grt-<unit>`` and
summarized by ``make pnr-report`` and ``make pnr-report-grt``. Slack is in ps. The cell counts
include the buffers added by the flow, but not the tap and filler cells. The first table holds
the complete layouts, the three whole units and the blocks of the larger units.

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 7 9 8 7 8 7 5 8 7 7

   * - Run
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
     - 8,630
     - 7
     - 7,115
     - 1,259.9
     - 45.7
     - 1,648.3
     - 10.9
     - 0
     - 0
     - 56
     - 4.6
   * - ``oui_cfo``
     - default
     - 12,355
     - 0
     - 3,776
     - 670.2
     - 43.4
     - 1,359.6
     - 11.9
     - 0
     - 0
     - 46
     - 4.4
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
   * - ``oui_fft_bf``
     - default
     - 12,809
     - 0
     - 5,529
     - 1,218.6
     - 47.1
     - 1,602.9
     - 33.4
     - 0
     - 0
     - 121
     - 5.0
   * - ``oui_det_rotate``
     - min
     - 9,249
     - 0
     - 2,992
     - 564.6
     - 42.8
     - 1,302.3
     - 8.1
     - 0
     - 0
     - 95
     - 6.1
   * - ``oui_sqrd_cmul``
     - min
     - 11,608
     - 0
     - 3,674
     - 546.1
     - 65.4
     - 1,297.5
     - 13.4
     - 0
     - 0
     - 43
     - 4.1
   * - ``oui_sync_fcfo``
     - min
     - 7,729
     - 2
     - 3,733
     - 628.8
     - 38.7
     - 1,556.7
     - 21.6
     - 0
     - 0
     - 35
     - 3.1
   * - ``oui_sync_seq``
     - min
     - 3,552
     - 0
     - 1,025
     - 1,244.4
     - 24.1
     - 1,422.8
     - 9.6
     - 0
     - 0
     - 14
     - 2.2
   * - ``oui_chest_noise``
     - min
     - 18,133
     - 0
     - 6,013
     - 524.4
     - 35.6
     - 1,256.7
     - 14.8
     - 0
     - 0
     - 62
     - 5.9
   * - ``oui_cmul`` (16x16)
     - min
     - 7,959
     - 0
     - 2,396
     - 448.6
     - 73.9
     - 1,266.1
     - 24.3
     - 0
     - 0
     - 34
     - 3.3
   * - ``oui_fft_twiddle``
     - default
     - 7,500
     - 0
     - 2,423
     - 788.3
     - 41.3
     - 1,712.6
     - 9.3
     - 0
     - 0
     - 69
     - 3.7
   * - ``oui_sync_acorr``
     - min
     - 18,222
     - 2
     - 7,119
     - 366.9
     - 34.3
     - 1,526.2
     - 13.9
     - 0
     - 0
     - 69
     - 6.4
   * - ``oui_det_row``
     - min
     - 40,483
     - 0
     - 12,100
     - 372.4
     - 65.5
     - 1,216.0
     - 31.1
     - 0
     - 0
     - 135
     - 10.7
   * - ``oui_sqrd_single``
     - min
     - 35,609
     - 0
     - 11,466
     - 419.9
     - 53.8
     - 1,243.3
     - 24.2
     - 0
     - 0
     - 121
     - 10.4

Every complete layout meets every goal. ``oui_cmul`` repairs hold to a 40 ps margin instead of
the 10 ps of the other runs (``PNR_VARS_oui_cmul`` in ``syn/pnr/pnr.mk``). The fast-corner clock
tree of so small a block is about 51 ps, shorter than the 70 ps of the virtual clock, and with
10 ps its output flop ``o_p_im[8]`` missed port hold at BC by 4.1 ps after routing. Inside
``oui_chest`` that flop feeds a register of ``oui_chest_update``, not a port. The first layout
of ``oui_sqrd_single`` was stopped by the kernel for lack of memory in detailed routing at
10.6 GB, while other jobs held the rest of the machine, and the table gives the second run. Its
worst WC path runs from the H input into the squares (``i_h[115]`` to ``square_r[222]``), the
same kind of path as the worst path of ``oui_sqrd`` in ``make synth``, and that path itself
(``i_h[67]`` to ``square_r[184]``) has +677.0 ps at WC and +1,371.3 ps at BC in the routed
block.

``oui_sqrd_store`` (6,355 cells and 32 macros after its own synthesis, default build) holds the
default build's worst path of ``oui_sqrd`` whole, from ``i_rd_tone[1]`` to the read address of
a QR-store macro. Its first two layouts failed. The first stopped in clock-tree synthesis when
hold repair reached its buffer limit after 2,636 buffers with -301.8 ps left, because the
block's input ports drive the write data of its macros directly and were timed against the
70 ps of the virtual clock, while the macro clock arrives about 300 ps later. The second
skipped hold repair (``HOLD_SLACK_MARGIN=-400`` on the command line) and stopped in global
routing with 18 overflowed edges in the 4 um channels between the macros.

The block now has its own SDC, ``syn/pnr/oui_sqrd_store.sdc``, which launches the inputs at
440 ps, the insertion delay that the clock-tree step estimates at the macros, because inside
``oui_sqrd`` they come from flops on the same tree. Its macros are placed with a 5 um halo on
their pin sides (10 um channels) in a core at 25% utilization (``PNR_VARS_oui_sqrd_store``).
With these settings the block needs no hold repair, and global routing ends without overflow
at +889.8 ps WC setup and +52.2 ps BC hold (second table). Its detailed routing does not fit
this machine. In the third run the router grew by about 4 GB for every tenth of its first pass
and was stopped at 12 GB, so ``make pnr-grt`` runs the block and ``make pnr`` does not. After
global routing the macro clock pins see 150 to 270 ps at WC, so the 440 ps launch overstates
the input hold slack. Timed by hand with each input launched at its macro's routed clock
arrival, outside any make target, the worst input hold slack was still positive (about +44 ps
at WC and +20 ps at BC).

The second table holds the whole larger units after placement, clock tree and global routing,
timed with wires estimated from the routing guides, and ``oui_sqrd_store``. They have no
detailed routes, so their DRC and unrouted nets are not known.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 8 10 9 9 9 9 8 8

   * - Unit
     - Build
     - Cells
     - Macros
     - Core (um²)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Minutes
     - Peak GB
   * - ``oui_fft``
     - default
     - 62,329
     - 6
     - 25,930
     - 783.1
     - 47.1
     - 1,633.0
     - 19.5
     - 131
     - 1.7
   * - ``oui_det``
     - min
     - 104,574
     - 0
     - 31,506
     - 465.2
     - 52.7
     - 1,212.3
     - 18.5
     - 157
     - 2.4
   * - ``oui_chest``
     - min
     - 87,450
     - 8
     - 33,432
     - 657.1
     - 58.6
     - 1,439.8
     - 26.0
     - 186
     - 2.1
   * - ``oui_sqrd_store``
     - default
     - 12,341
     - 32
     - 39,126
     - 889.8
     - 103.5
     - 1,175.1
     - 52.2
     - 17
     - 1.1

The runs shared the machine with testbench builds, proofs, synthesis and gate-level
simulations, with two to four OpenROAD threads each, so their minutes are long. The first run
of ``oui_chest_noise`` was stopped by the kernel for lack of memory after 86 minutes in
detailed routing, and the table gives the second run, which resumed from the global routing.
``oui_ctl``, ``oui_cfo``, ``oui_sync_seq``, ``oui_sync_acorr``, ``oui_sync_fcfo``, ``oui_cmul``
and ``oui_sqrd_single`` were laid out from the present RTL, and so were ``oui_fft_twiddle`` and
``oui_det_row``, whose RTL has not changed since. ``oui_fft_bf``, ``oui_det_rotate``, ``oui_sqrd_cmul`` and
``oui_chest_noise`` were laid out before the whole-word renaming of their modules, which eqy or
Yosys ``equiv_*`` proved equivalent, and have not changed since. ``oui_trk`` was laid out from
the RTL before its whole-word renaming and its reset audit, which adds reset flops and changes
nothing else. The whole-unit runs were made before the reset audit too, and all but
``oui_chest`` before the renaming of their units. The ``oui_det`` run also predates its smaller
cancellation stages.

``oui_trk`` is laid out in the minimum build, where the tracking loops serve two streams instead
of four, and so are the blocks of ``oui_sync``, ``oui_chest``, ``oui_det`` and ``oui_sqrd``
other than the QR store.

The estimate from the global routing guides is close to the routed result. For ``oui_trk``,
``syn/pnr/corners.tcl`` gives +794.2 ps WC setup and +61.0 ps WC hold on the global routing of
the same run, against +781.1 ps and +61.9 ps after detailed routing and extraction.

Units not laid out whole
------------------------

No unit larger than ``oui_trk`` is routed in detail whole. Detailed routing of ``oui_trk``
took 11.8 GB for 39,676 cells, and the larger units have 63,233 to 922,734 cells after
``make synth``, so their detailed routing does not fit on this 23 GB machine beside other work.
Each is represented by its block in the first table. ``oui_fft``, ``oui_det`` and ``oui_chest``
are also placed and routed globally whole, with positive slack at both corners. The run of
``oui_sync`` was stopped in global placement after about 90 minutes, because its RTL had moved
its detector histories into a RAM during the run, and an earlier run was stopped after about
20 minutes for time. ``oui_sqrd`` (331,052 cells in the minimum build) has not been placed
whole. Placement and global routing of ``oui_det`` (104,574 cells) took 157 minutes, so those of
``oui_sqrd``, three times larger, were not attempted beside the other runs. Its column step 0
(137,245 cells) holds none of the worst paths and is more than three times the size whose
detailed routing took 11.8 GB, so it is not laid out and is not part of ``make pnr``.
``oui_det_row`` (40,483 cells) peaked at 10.7 GB and ``oui_sqrd_single`` (35,609 cells) at
10.4 GB in detailed routing.

The table gives the size of each unit after ``make synth`` on the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25

   * - Unit
     - Cells, default build
     - Cells, minimum build
   * - ``oui_fft``
     - 63,233
     - 63,233
   * - ``oui_sync``
     - 81,390
     - 81,443
   * - ``oui_chest``
     - 127,302
     - 96,278
   * - ``oui_det``
     - 129,077
     - 107,098
   * - ``oui_sqrd``
     - 922,734
     - 331,052

A block stands for its unit only if it holds the unit's worst path. The table gives the worst
path of each unit in ``make synth`` and the block laid out for it.

.. list-table::
   :header-rows: 1
   :widths: 14 46 12 28

   * - Unit
     - Worst path in ``make synth`` (minimum build)
     - Slack (ps)
     - Block laid out
   * - ``oui_fft``
     - Operand register of the stage 6 twiddle multiplier into its split low product
       (``oui_fft_twiddle``)
     - 1,080.3
     - ``oui_fft_twiddle`` (``STAGE`` 6), every goal met
   * - ``oui_sync``
     - Slot select into the complex product of ``oui_sync_acorr``
     - 911.0
     - ``oui_sync_acorr``, every goal met
   * - ``oui_chest``
     - Rotation angle of ``oui_chest_cordic`` into the products of ``oui_chest_update``
     - 1,037.8
     - ``oui_cmul`` (16x16), without the start flop, every goal met
   * - ``oui_det``
     - Row register into the antenna products of ``oui_det_row``
     - 721.3
     - ``oui_det_row``, every goal met
   * - ``oui_sqrd``
     - H read port into the squares of ``oui_sqrd_single``. In the default build, the tone
       port into the read address of a QR-store macro (814.4 ps)
     - 1,045.3
     - ``oui_sqrd_single``, every goal met. ``oui_sqrd_store`` for the default build, placed
       and routed globally with positive slack, detailed routing does not fit this machine
