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
control output reads. Nothing removed can change a control output, and the cut keeps 856,035
of the 1,020,224 cells of the minimum build. Icarus Verilog then simulates the cut netlist
with ``dv/gate/oui_gate_reset_tb.sv`` and the platform's own ``*RVT*.v`` cell models. Every
flop and macro word starts unknown. The bench holds ``i_rst_n`` low for 16 cycles with every
input driven and the stream and APB idle, and checks in the last reset cycle and for 64 cycles
after the release that ``o_gain_lock``, ``o_llr_tvalid``, ``o_llr_tlast``, ``o_hdr_ready``,
``o_apb_pready``, ``o_apb_pslverr`` and ``o_irq`` carry no X or Z.

``make gate-replay`` runs one top-level test on the whole netlist in Icarus, without the
class-based testbench. ``make gate-record`` first runs the test named by ``GATE_TEST``
(``smoke`` with seed 1 by default) on the RTL in Verilator with ``+record=<dir>``. The recorder
writes the value of every input port of ``oui_rx`` at each rising edge to ``inputs.hex``, one
line of hex per cycle, and every LLR beat that the scoreboard takes from the C model to
``beats.hex``, in order, with its TDATA, TUSER and TLAST. The first line of each file names the
fields. A recording is refused when the scoreboard dropped a block or a reset in the test
cleared expected beats, because a replay cannot tell those beats apart.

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

To trace an unknown between the units, the bench reports for every unit output the first cycle
from the last reset cycle on in which it is X while its strobe is high, or in which its strobe
is X, and ends with a ``trace:`` line. The report does not change the verdict, and the read data
of the three stores is not traced. With ``GATE_REPLAY_ARGS="+dump_from=<cycle>"``, the nets at
the top level of ``u_dut``, which are the nets between the units, are also written to
``replay.vcd`` (``+dump_file``) for 2,000 cycles (``+dump_cycles``) from that cycle.

``make gate-replay-rtl`` runs the same bench on the RTL in Verilator. It checks the bench and
the recording, not the netlist, and its X checks cannot fire, because Verilator has two states.
Icarus needs about 8 GB to build the whole minimum-build netlist, so ``gate-replay`` stops at
once when less than ``GATE_REPLAY_GB`` (10) GB is available, and it runs under a limit of
``GATE_REPLAY_MEM_KB`` (13,000,000 KB).

``make gate-replay`` replays the same recording with every flop and every register-file
word starting at 0 or 1, as silicon powers up, once for each seed of ``GATE_RANDOM_SEEDS``
(1 and 2). ``dv/gate/power_up.py`` copies the netlist and gives each flop, all of them
``DFFHQx4_ASAP7_75t_R``, one of the two cells of ``dv/gate/oui_gate_power_up.v``. These start
at 0 or 1 and otherwise follow the platform's model without its timing checks. The bit is drawn
from the seed, the module and the instance name, and the script stops on any other sequential
cell, which it would leave at X. The register-file models draw their words and their read
register from ``+random_start=<seed>``. Nothing is forced or deposited, and the bench and its
checks are those of ``make gate-replay``. The two builds run one after the other, because each
takes about 7.6 GB, and the two runs at once.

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

The last runs gave these results on the minimum-build netlist of 741,461 cells, synthesized
from the present RTL except for the tone-beat register module of ``oui_chest`` and ``oui_trk``,
a change that eqy proved equivalent for both units in the minimum build:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - ``make gate-reset SYNTH_BUILD=min``
     - Pass. The cut kept 727,299 of the 741,492 cells and instances and took 258 s and 7.7 GB,
       and the Icarus build 80 s and 7.7 GB. Every control output is known in the last reset
       cycle and for 64 cycles after it
   * - ``make gate-replay SYNTH_BUILD=min``
     - Fail, on a fault of the bench. With seeds 1 and 2, all 208 beats in 4 blocks equal the
       model's, and every control output is known in every cycle from the last reset cycle on.
       The four APB reads at the end returned known data (``060`` gives 1, ``070`` to ``078``
       give 0, as the log prints them), but the bench counted them as unknown, because Icarus
       returns 1 from ``$isunknown`` of a concatenation whatever its bits. ``o_apb_pslverr`` is
       one of the control outputs that stayed known. The check now tests each signal alone,
       and a rerun with the fixed bench had not finished at the time of writing. Each run took
       5,157 s and 2.8 GB, and each Icarus build about 88 s and 7.6 GB
   * - ``make gate-replay SYNTH_BUILD=min``
     - Fail on data, not run to its end on the present netlist. On the netlist of the RTL
       before the FFT zero gate (739,255 cells), every control output stayed known up to cycle
       12,000, where the run was stopped, and the tones were unknown from the first symbol on
       (below). ``oui_fft`` of the present netlist, replayed alone from X, still gives unknown
       tones for the first window
   * - ``make gate-replay-rtl SYNTH_BUILD=min``
     - Pass on the present RTL, 208 of 208 beats in 4 blocks
   * - ``make gate-sim``, whole netlist
     - Not run again. Verilator was stopped after 32 minutes at 10.2 GB on an earlier
       netlist without having written its C++

The replay bench printed ``GATE REPLAY: PASS`` whatever it found in Icarus until this release,
because Icarus drops a string chosen by the conditional operator and the failure list stayed
empty. It now builds the list with ``if``, and a run with a watchdog, missing beats and unknown
outputs fails with every reason listed. Every Icarus verdict of the bench before that is void.

The trace lines of the bench were not reliable until this release either. The runs below
reported unknown data at the strobes of ``u_sync`` in cycle 29 and of ``u_cfo`` in cycle 41,
while a dump of the same nets at the top of ``u_dut`` showed them known, and
``make gate-replay``, where no flop or RAM word starts unknown, printed the same two
lines and one for ``o_fine_valid`` in cycle 12,469 with every beat equal to the model's. Each of
these traces tested a concatenation with ``$isunknown``, which Icarus reports as unknown
whatever its bits, as did the check of the APB reads. The bench now tests each signal alone.

Unknown tones of the first symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the fine-CFO fix below, a replay from X of the netlist of the RTL before the FFT zero gate
kept every control output known up to cycle 12,000, where it was stopped. A dump from cycle
10,800 showed the derotated samples known, but every tone that ``oui_fft`` sent from cycle
11,152 on unknown. ``oui_fft`` was then replayed alone in Icarus from X with known samples and
window descriptors, and gave unknown tones for the first window and known tones for the next.

The butterfly delay lines hold X after power-up, and the RTL reads them only into the flush
frame ahead of the first window. The mapped logic of the multiplexer that stores the raw value
or the difference does not block the old value, though. In stage 1, bit 12 of every negative
value stored in the first half frame was X, and every tone of the first window with it. Each
butterfly now reads its delay line as zero until it has been written once since reset
(``doc/fft.rst``, Reset), which keeps stages 2 to 7 known through the flush frame. Stage 1 still
stores unknown bits, because the mapped logic takes the hold and current registers of the delay
RAM (``hold_r`` and ``current_r`` of ``oui_fft_bf_ram``, still X from the unwritten RAM words)
into the stored value ahead of the gate. The cone of ``store_r[26]`` shows this in the replay of
the gated netlist.

Removing this unknown would take a reset and a zero load of those 196 flops and a write of all
64 words of the delay RAM, a macro without reset, before the first window, and a replay from X
would then show whether later units hold more such logic. The unknown is X-pessimism of the cell
models on datapath state, of the kind found in ``oui_trk_corr`` below, so the netlist is also
replayed from a random power-up state with ``make gate-replay``. There every flop starts
at 0 or 1. The ones that matter are the flops without reset that each unit document lists in its
Reset section, above all the butterfly delay lines of ``oui_fft`` (``delay_r`` and ``out_r`` of
``oui_fft_bf``, ``hold_r``, ``current_r``, ``store_r`` and ``out_r`` of ``oui_fft_bf_ram``) and
the words of its delay RAM.

A first version of ``make gate-replay`` gave the platform's flop cell a behavioural model
that drew its own start value. Icarus took 33 minutes to build the netlist with it and ran at
about 2.6 cycles per second, so it was replaced by the two power-up cells.

Cause of the unknown LLR valid
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unknown came from ``oui_sync_fcfo``. Its ``p0_r`` had no reset, every sample was placed
against it, and the term in flight at the first fine start kept that unknown placement, so the
fine-CFO done strobe, then ``o_fine_valid`` and the NCO load went X, and through the derotator
every later sample and the LLR valid. The present RTL resets ``p0_r`` and places each term as
it leaves the antenna chain, against the new ``p0`` in the start cycle, which also removes a
real fault after the wrap of the sample index (``doc/design_review.rst``, row 19).

Before the cause was found, every unit except
``oui_sync`` was cut from the netlist with its submodules and replayed alone in Icarus from X,
with its inputs taken from an RTL run of the same test and its strobes checked for X. Each
bench applies a probed line one cycle earlier than the RTL run saw it, so every unit runs one
cycle ahead of the RTL and its strobes come one cycle early. The X checks do not depend on
this offset. The results are listed below. Only ``oui_sync`` turns a strobe unknown.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Result of the replay alone
   * - ``oui_cfo``
     - ``o_rot_valid``, and the samples and index at every strobe, known for all 24,724 cycles
   * - ``oui_fft``
     - Every strobe and the hold's valid bit known up to cycle 16,000
   * - ``oui_chest``
     - The pass request and its fields, the ready count, ``o_sigma2_valid`` and ``o_pil_valid``
       known up to cycle 18,000, and the noise terms and pilot channels known at every strobe.
       The H read register is X until the first word of the first QR pass arrives, eight
       cycles after its read, and then known. The RTL holds its initial value there
   * - ``oui_sqrd``
     - ``o_qr_ready``, ``o_qr_info``, ``o_qr_done`` and ``o_h_rd_en`` known up to cycle 16,000,
       with the bank and tag of both holds X until their first symbol. The multipliers were
       left as blocks that drive X
   * - ``oui_trk``
     - ``o_corr_valid``, ``o_trim_valid`` and ``o_slip_valid`` known for all 24,724 cycles. The
       phase and slope of every correction are X (see below)
   * - ``oui_det``
     - ``o_llr_valid`` known and 104 beats by cycle 18,000, with every QR-store word, every tone
       word, the symbol exponent and the correction angles X, and the descriptor and the
       correction X until their first strobe, all at once
   * - ``oui_ctl``
     - ``o_llr_tvalid`` known with X on every beat it takes in, and the descriptor, training and
       configuration outputs known at every strobe
   * - ``oui_sync``
     - ``o_fine_valid`` X in cycle 9,979, 20 cycles after ``o_tim_valid``, and ``o_nco_load``
       with ``o_nco_freq`` X in cycle 12,519, where the RTL loads the fine CFO. ``o_fine_angle``
       and the fine frequency in ``o_info`` are X from cycle 9,979 on. Every other strobe is
       known and equal to the RTL up to cycle 14,442

The phase of ``oui_trk`` is unknown from the header on because of X-pessimism, not because of a
fault. In the replayed RTL, the pilot correlator in ``oui_trk_corr`` gave its sum registers no
reset and started each sum with ``product_first ? '0 : sum``, which does not depend on the old
sum. In the
netlist, the mapped adder logic does not mask every old sum bit with the first mark, so the
first term of the header sum leaves some bits of the sum X. The X spreads through the following
terms from cycle 14,355, and every later angle inherits it. With the 80 sum flops loaded with 0
after reset, and again with 1, the gate-level unit delivers all four corrections known and
equal to the RTL's. The RTL unit, run in Verilator with all-zero, all-one and two random
initial states, gives the same corrections every time. The present RTL resets the sums.

One other unknown that the RTL run cannot show was found and ruled out. The tone buffer of
``oui_fft`` loaded its descriptor register only when it accepted a symbol and gave it no reset,
so ``o_tb_sym_desc`` was X from reset to the first symbol. ``oui_fft_tbuf`` and ``oui_det_ctrl``
copy its bank and tag into their hold outputs in every idle cycle with the hold's valid bit
low, so both ``o_tb_hold`` and ``o_hold`` carry X bank and tag in the netlist until then.
``oui_sqrd`` replayed with both in that state keeps its outputs known. The present RTL resets
the descriptor and keeps the exponent in its own register without reset.

``oui_sync`` was then synthesized alone (109,068 cells in the minimum build, before the
changes of this release) and replayed without the one-cycle offset. Its ``o_fine_valid`` went
X in cycle 9,979 and ``o_nco_load`` with ``o_nco_freq`` in cycle 12,519, where the RTL loads
the fine CFO, from the unreset ``p0_r`` described above. Four-state RTL would show the same X,
so this was not pessimism of the cell models. The unit replays were one-off diagnostic runs
and are not part of the make targets.

Every unit was then searched for registers without reset whose value can reach a valid, state,
bank, tag, pointer or count decision, and for sums restarted by ``first ? 0 : sum``, and those
found were given a reset. The Reset section of each unit document lists them with the
registers that were left. Counted from the declared widths, they reset 2,610 more flops in
the default build and 2,524 in the minimum build outside ``oui_sqrd``, and ``oui_sqrd`` resets
the 704 (176) flops of its ``P`` sums.

Apart from the replay, ``oui_sync``, ``oui_chest``, ``oui_det`` and ``oui_sqrd`` have not run
as netlists against the model with the class-based testbench.
