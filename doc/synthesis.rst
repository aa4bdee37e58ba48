Synthesis and gate-level checks
===============================

``make synth`` maps the receiver to the ASAP7 standard cells and register-file macros with
OpenROAD-flow-scripts and times the netlist at the slow corner (WC) before placement. Each of
the eight units is synthesized as its own top, up to three at a time, and ``oui_rx`` is
synthesized with the units as black boxes. The shell and the unit netlists are then joined
into one netlist of ``oui_rx``, which OpenROAD links flat and times as a whole. One flat run
of the full receiver did not get through ABC in 75 minutes on this machine, which is why the
work is split.

Inside a unit, Yosys keeps every module above ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 NAND2
equivalents, the platform default) as its own module, so ABC maps the large modules one at a
time. The shell is small and is synthesized flat. ABC maps with the flow's speed script,
except in ``oui_sqrd``, where the speed script takes well over an hour on the default build
and the area script is used.

Running
-------

You need ``$FLOW_HOME`` (default ``/opt/orfs/flow``), Yosys, OpenROAD, slang and Perl. Run

.. code-block:: sh

   make synth                      # default build
   make synth SYNTH_BUILD=min      # minimum build

The target prints one table and the worst paths of every design with less than 300 ps of
slack. It fails if a report, a section of a report or a line in it is missing or cannot be
read, and if any design has negative slack.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Variable
     - Use
   * - ``SYNTH_BUILD``
     - ``default`` or ``min``, the file list to synthesize
   * - ``SYNTH_JOBS``
     - Units synthesized at once, 3 by default
   * - ``SYNTH_MEM_KB``
     - Virtual memory limit of one unit run, 4,000,000 KB by default
   * - ``SYNTH_MEM_KB_sqrd``
     - Limit for ``oui_sqrd``, 8,000,000 KB by default, because Yosys holds about 4 GB while
       it maps that unit
   * - ``SYNTH_ABC_AREA_UNITS``
     - Units that ABC maps with its single-pass area script instead of the speed script,
       ``sqrd`` by default

Each unit run holds a lock on its folder, so two runs of the target never run Yosys on one
unit at once. Every run leaves its files under ``build/synth``. The flow's own logs are in
``build/synth/logs/asap7/<design>/<build>``, the netlists in ``build/synth/results``, and the
output of each step in ``build/synth/<build>``. ``make synth-clean`` removes them all.

Reruns
------

Before a unit is synthesized, slang lists the source files it reads, and the flow is given only
those. A unit whose files have not changed keeps its netlist, and its timing is run again only
when the netlist or ``syn/sta.tcl`` is newer than the last report. A change in ``oui_det``
therefore costs the ``oui_det`` run, the shell, the join and the timing of ``oui_rx``. A change in
``rtl/oui_pkg.sv`` or ``rtl/lib`` reaches every unit. The flow does not track its
configuration, so run ``make synth-clean`` after you change ``syn/config.mk``.

Timing
------

The clock is 2,500 ps on ``i_clk``. The SDC gives every input and output a fifth of the period
for the logic outside the block. ``syn/sta.tcl`` sets a false path from ``i_rst_n``, because
before placement the reset net is one unbuffered wire to every flop and would hide the data
paths. The reset is timed after placement by ``make pnr``.

A unit synthesized on its own sees the 500 ps input and output budgets at its ports, which are
neither its real neighbours nor the worst case. The column ``in oui_rx`` of the table gives the
worst register input of the unit inside the joined netlist, where the paths between units are
real. The worst paths are listed by start point, end point, slack and logic depth, which is the
number of cell outputs on the path after the start point.

Size of oui_sqrd
----------------

``oui_sqrd`` is the largest unit. The table gives its cells and area by part, read from the
per-module statistics of ``make synth`` (``synth_stat.txt`` of the unit run), before and after
each column step was given only the positions it can use (``doc/sqrd.rst``, Column slots). A
part holds every module below it, and the register-file macros count as one cell each.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Part
     - Cells, default, before
     - um², default, before
     - Cells, default, after
     - um², default, after
     - Cells, min, after
     - um², min, after
   * - Step 0
     - 376,361
     - 46,322.7
     - 297,072
     - 34,976.4
     - 137,245
     - 16,509.9
   * - Step 1
     - 376,581
     - 46,363.4
     - 232,716
     - 28,329.8
     - 44,706
     - 5,853.5
   * - Step 2
     - 376,768
     - 46,404.3
     - 139,541
     - 17,622.5
     -
     -
   * - Step 3
     - 377,531
     - 46,482.0
     - 46,386
     - 6,467.4
     -
     -
   * - Norm stage
     - 115,174
     - 13,479.0
     - 113,838
     - 13,401.3
     - 58,727
     - 6,951.3
   * - One-stream path
     - 57,442
     - 6,595.2
     - 57,442
     - 6,595.2
     - 58,806
     - 6,704.4
   * - Reciprocal square root
     - 19,771
     - 2,883.8
     - 19,770
     - 2,883.6
     - 19,770
     - 2,883.6
   * - Noise terms
     - 6,111
     - 668.9
     - 6,111
     - 668.9
     - 6,111
     - 668.9
   * - QR store
     - 7,666
     - 14,163.6
     - 4,555
     - 9,528.3
     - 14
     - 1,926.6
   * - Top level of the unit
     - 5,383
     - 622.4
     - 5,369
     - 622.4
     - 5,684
     - 771.2
   * - Total
     - 1,718,788
     - 223,985.2
     - 922,800
     - 121,095.8
     - 331,063
     - 42,269.5

The totals add up the per-module statistics, which come out 66 and 11 cells above the
summary of ``make synth`` for the whole unit (922,734 and 331,052). The README gives the
summary.

Before the change every step held 50 multipliers of ``oui_sqrd_mul`` in the default build and
26 in the minimum build, and they took 1,290,192 of the unit's cells. After it the four steps
hold 40, 28, 16 and 4 (16 and 4 in the minimum build), and the multipliers take 555,148 cells.
The minimum build was not synthesized per module before the change. As a whole it had 574,780
cells then and has 331,052 now. Note that the row buffers of steps 1 to 3 are now under
4,096 bits, so the RAM wrapper keeps them in flops instead of a macro, which moves about 38,000
cells into ``oui_ram_1r1w`` in the default build.

The norm stage and the one-stream path both square and sum column 0 of H, and the scalar
products ``m y``, ``floor y`` and ``r_diag inv_m`` of each step answer in different cycles of
the eight-cycle slot. Either could be shared, which was not done.

Gate-level checks
-----------------

Every check reads the joined netlist of ``oui_rx``, so run ``make synth`` first. None runs in
CI.

``make gate-sim`` builds the top-level testbench against the netlist with Verilator and runs
``smoke`` against the C model. Verilator does not take the UDP tables of the platform's cell
models, so Yosys writes a model of every cell from its Liberty function. The register-file
macros use the behavioural models in ``dv/gate/oui_gate_regfile.v``, which read one cycle
after the address, hold the word between reads and return the old word when a read and a
write meet at one address.

With ``GATE_UNITS`` set to a list of units (for example ``GATE_UNITS="ctl fft"``), the target
keeps ``rtl/oui_rx.sv`` and the other units in RTL and takes only those units' netlists. This
needs far less memory than the whole netlist and leaves every checkpoint on.

For the whole netlist, the testbench is built with ``OUI_GATE`` defined. A netlist has no
internal nets, so ``OUI_GATE`` holds the checkpoint strobes of ``oui_probe_if`` low, and the
test runs with every checkpoint off. The LLR beats, the header returns and the status
registers are still checked against the model. Tone-buffer drops cannot be seen, so a test
that drops symbols fails on the netlist.

``make gate-reset`` first cuts the netlist to the logic that the control outputs read. Yosys
flattens it, takes the port status from every other output and removes each cell that no
control output reads. Nothing removed can change a control output, and the cut keeps 727,580
of the 741,876 cells and instances of the minimum build. Icarus Verilog then simulates the cut
netlist with ``dv/gate/oui_gate_reset_tb.sv`` and the platform's own ``*RVT*.v`` cell models.
Every flop and macro word starts unknown. The bench holds ``i_rst_n`` low for 16 cycles with every
input driven and the stream and APB idle, and checks in the last reset cycle and for 64 cycles
after the release that ``o_gain_lock``, ``o_llr_tvalid``, ``o_llr_tlast``, ``o_hdr_ready``,
``o_apb_pready``, ``o_apb_pslverr`` and ``o_irq`` carry no X or Z.

``make gate-replay`` is the top-level test of the netlist. It runs one test on the whole
netlist in Icarus, without the class-based testbench. ``make gate-record`` first runs the test
named by ``GATE_TEST`` (``smoke`` with seed 1 by default) on the RTL in Verilator with
``+record=<dir>``. The recorder writes the value of every input port of ``oui_rx`` at each
rising edge to ``inputs.hex``, one line of hex per cycle, and every LLR beat that the
scoreboard takes from the C model to ``beats.hex``, in order, with its TDATA, TUSER and TLAST.
The first line of each file names the fields. A recording is refused when the scoreboard
dropped a block or a reset in the test cleared expected beats, because a replay cannot tell
those beats apart.

``dv/gate/oui_gate_replay_tb.sv`` drives each recorded line on the falling edge before the
rising edge it belongs to, so the netlist sees the inputs of the RTL run cycle for cycle. It
takes every beat with ``o_llr_tvalid`` and ``i_llr_tready`` high and compares it with the next
expected beat. The bench fails on a beat that differs, a missing or extra beat or block, an X
or Z on a control output from the last reset cycle on, an unknown APB read, a recording shorter
than its ``info.txt`` says, or the cycle watchdog (``+max_cycles``, the recorded length by
default). It reports every 1,000 cycles (``+progress``) and ends with ``GATE REPLAY: PASS`` or
``GATE REPLAY: FAIL`` and the reasons. Note that the header returns and the backpressure are
replayed as recorded and do not react to the netlist. A netlist that differs from the RTL
therefore shows up as a beat that differs, not as a different exchange. The status registers
read at the end of the test are checked for X only, because the recording holds no expected
value for them.

In ``make gate-replay``, every flop and register-file word starts at 0 or 1, as silicon powers
up, and the replay runs once for each seed of ``GATE_RANDOM_SEEDS`` (1 and 2).
``dv/gate/power_up.py`` copies the netlist and gives each flop, all of them
``DFFHQx4_ASAP7_75t_R``, one of the two cells of ``dv/gate/oui_gate_power_up.v``. These start
at 0 or 1 and otherwise follow the platform's model without its timing checks. The bit is drawn
from the seed, the module and the instance name, and the script stops on any other sequential
cell, which it would leave at X. The register-file models draw their words and their read
register from ``+random_start=<seed>``. Nothing is forced or deposited. The two Icarus builds
run one after the other, because each takes about 7.6 GB, and the two runs at once. The flops
that matter are those without reset, which each unit document lists in its Reset section. The
replay from X below shows why the test does not start them at X.

``make gate-replay-x`` runs the same bench on the plain netlist, with every flop and
register-file word starting at X. ``make gate-replay-rtl`` runs it on the RTL in Verilator.
That checks the bench and the recording, not the netlist, and its X checks cannot fire, because
Verilator has two states. ``make gate-replay-selftest`` then replays deliberate test faults on
the RTL, each on its own copy of the recording, and fails unless every one of them makes the
bench fail for its own reason. Beat 104 is the first beat of block 2 (beats and blocks counted
from 0), and the watchdog cycle is the first progress report at which half the beats are in.
The bench printed these lines:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Deliberate test fault on a copy of the recording
     - Verdict
   * - TDATA bit 0 of beat 104 inverted
     - ``GATE REPLAY: FAIL (1 beats differ)``
   * - TUSER bit 0 of beat 104 inverted
     - ``GATE REPLAY: FAIL (1 beats differ)``
   * - TLAST of beat 104 set
     - ``GATE REPLAY: FAIL (1 beats differ, 4 blocks, 5 expected)``
   * - Beat 104 removed
     - ``GATE REPLAY: FAIL (103 beats differ, 1 extra beats)``
   * - Beat 104 written twice
     - ``GATE REPLAY: FAIL (103 beats differ, 1 beats missing)``
   * - ``info.txt`` claims 24,726 cycles, ``inputs.hex`` holds 24,725
     - ``GATE REPLAY: FAIL (24725 input cycles read, 24726 recorded)``
   * - ``+max_cycles=16300``, the last beat comes near cycle 21,000
     - ``GATE REPLAY: FAIL (watchdog at cycle 16300, 104 beats missing, 2 blocks, 4 expected)``

The X checks (an unknown control output, an unknown APB read) cannot fire in Verilator, so
these faults do not show them.

To trace an unknown between the units, the bench reports for every unit output the first cycle
from the last reset cycle on in which it is X while its strobe is high, or in which its strobe
is X, and ends with a ``trace:`` line. The report does not change the verdict, and the read data
of the three stores is not traced. With ``GATE_REPLAY_ARGS="+dump_from=<cycle>"``, the nets at
the top level of ``u_dut``, which are the nets between the units, are also written to
``replay.vcd`` (``+dump_file``) for 2,000 cycles (``+dump_cycles``) from that cycle.

Icarus needs about 7.6 GB to build the whole minimum-build netlist, so ``gate-replay`` and
``gate-replay-x`` stop at once when less than ``GATE_REPLAY_GB`` (10) GB is available, and they
run under a limit of ``GATE_REPLAY_MEM_KB`` (13,000,000 KB). The bench tests every signal
alone for X, because Icarus reports a concatenation of known bits as unknown to
``$isunknown``.

No netlist is committed. These variables control the gate-level targets:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Variable
     - Use
   * - ``GATE_BUILD``
     - ``default`` or ``min``, the netlist to read, ``SYNTH_BUILD`` by default
   * - ``GATE_UNITS``
     - Units of ``make gate-sim`` taken as netlists, empty for the whole netlist
   * - ``GATE_TEST``
     - Test plusargs of ``make gate-sim`` and ``make gate-record``, ``+test=smoke +seed=1`` by
       default
   * - ``GATE_MEM_KB``
     - Virtual memory limit of every step, 12,000,000 KB by default
   * - ``GATE_RANDOM_SEEDS``
     - Seeds of ``make gate-replay``, ``1 2`` by default

The last runs gave these results on the minimum-build netlist of the present RTL (741,845
cells), except the replay, whose last complete run was on the netlist before the last change of
the restart check (741,585 cells, 63,332 flops).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - ``make gate-replay SYNTH_BUILD=min``
     - Pass with seeds 1 and 2. Each replayed 24,725 cycles and gave 208 of 208 beats in 4 of
       4 blocks equal to the model's, with no unknown on a control output from the last reset
       cycle on, the 4 APB reads known and no unknown between the units. The Icarus builds took
       68 s and 54 s at 7.6 GB, and the two runs 4,034 s and 3,760 s at 2.8 GB each, beside CI
       runs, layouts and a regression. That was the netlist before the last change of the
       restart check. On the present netlist the seeds were stopped for time at cycles 14,000
       and 15,000, with no difference and no unknown so far and 52 of 208 beats given by seed 2
   * - ``make gate-reset SYNTH_BUILD=min``
     - Pass. The cut kept 727,580 of the 741,876 cells and instances and took 395 s and 7.7 GB,
       and the Icarus build 185 s and 7.7 GB, beside other work. Every control output is known
       in the last reset cycle and for 64 cycles after it
   * - ``make gate-replay-x SYNTH_BUILD=min``
     - Not run on this netlist. On an earlier netlist with the same FFT RTL, the first LLR
       beats carried unknown data (below) while every control output stayed known, and the
       run was stopped at cycle 14,630
   * - ``make gate-replay-rtl SYNTH_BUILD=min``
     - Pass on the present RTL, 208 of 208 beats in 4 blocks
   * - ``make gate-replay-selftest SYNTH_BUILD=min``
     - Pass, all 7 deliberate test faults of the table above fail for their own reason
   * - ``make gate-sim``, whole netlist
     - Not run again. Verilator was stopped after 32 minutes at 10.2 GB on an earlier
       netlist without having written its C++

The default-build netlist (1,402,624 cells) was not replayed. Icarus needs about 7.6 GB to
build the minimum build, so the default build would need about 15 GB for the build alone, and
its replay would take more than two hours beside the other work on this 23 GB machine.

Unknown tones from X
~~~~~~~~~~~~~~~~~~~~

In the replay from X of an earlier netlist, every control output stayed known up to cycle
12,000, but every tone that ``oui_fft`` sent for the first symbol was unknown, and the LLRs with
it. ``oui_fft`` replayed alone from X showed the same for the first window and known tones for
the next. The butterfly delay lines hold X after power-up, and the RTL reads them only into the
flush frame ahead of the first window. The mapped
multiplexer that stores the raw value or the difference does not block the old value, though,
so in stage 1 bit 12 of every negative value stored in the first half frame is X. This is
pessimism of the cell models on datapath state without reset. Removing it would take a reset of
every delay-line flop and a write of every word of the delay RAM of stage 1, a macro without
reset, before the first window, which is why the test starts the flops at random values
instead.

Cause of the unknown LLR valid
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An earlier netlist also turned ``o_llr_tvalid`` unknown at the first LLR beat. The unknown came
from ``oui_sync_fcfo``, whose ``p0_r`` had no reset. The term in flight at the first fine start
kept that unknown placement, so the fine-CFO strobe, the NCO load and then every derotated sample
went X. The RTL now resets ``p0_r`` and places each term as it leaves the antenna chain, against
the new ``p0`` in the start cycle, which also removes a real fault after the wrap of the sample
index (``doc/design_review.rst``, row 19). The pilot correlator sums of ``oui_trk_corr`` showed
the same kind of unknown. Each sum restarted with ``product_first ? '0 : sum``, and the mapped
adder did not mask every old bit with the first mark, so the header phase went X. The RTL now
resets these sums.

Every unit was then searched for registers without reset whose value can reach a valid, state,
bank, tag, pointer or count decision, and for sums restarted by ``first ? 0 : sum``, and those
found were given a reset. The Reset section of each unit document lists them with the
registers that were left. Counted from the declared widths, they reset 2,610 more flops in
the default build and 2,524 in the minimum build outside ``oui_sqrd``, and ``oui_sqrd`` resets
the 704 (176) flops of its ``P`` sums.

Apart from the replay, ``oui_sync``, ``oui_chest``, ``oui_det`` and ``oui_sqrd`` have not run
as netlists against the model with the class-based testbench.
