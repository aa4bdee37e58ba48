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
Icarus needs about 11 GB to build the whole netlist, so ``gate-replay`` stops at once when
less than ``GATE_REPLAY_GB`` (14) GB is available, and it runs under a limit of
``GATE_REPLAY_MEM_KB`` (13,000,000 KB).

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

The last runs gave these results:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Check
     - Build
     - Result
   * - ``make gate-reset SYNTH_BUILD=min``
     - min
     - Pass. The cut took 4 minutes and 10.9 GB, the Icarus build 85 s and 9.0 GB. An
       earlier run found ``o_llr_tlast`` unknown because the LLR output beat had no reset. The
       beat register is reset in the present RTL
   * - ``make gate-sim GATE_UNITS="fft trk cfo ctl"``
     - default
     - Pass, before the pipelining of ``oui_fft`` and ``oui_trk`` and the last changes to
       ``oui_ctl``. The build peaked at 3.3 GB
   * - ``make gate-sim``, whole netlist
     - min
     - Not finished. Verilator was stopped after 32 minutes at 10.2 GB without having written its
       C++, and at a 9 GB limit it ran out of memory
   * - ``make gate-replay``
     - min
     - Fail. ``o_llr_tvalid`` and ``o_llr_tlast`` are unknown from cycle 14,581 of ``smoke``
       seed 1, the cycle in which the RTL presents its first LLR beat, and no beat is taken.
       The run was stopped after cycle 15,500 of 24,725, before its verdict line. The Icarus
       build took 127 s and 10.96 GB, and the run held 4.1 GB and made 4.4 cycles per second,
       loading included
   * - ``make gate-replay-rtl``
     - min
     - Pass, 208 of 208 beats in 4 blocks. With one expected beat altered in a copy of the
       recording, the bench fails on that beat

The reset check and the replay ran on the netlist of the RTL before the whole-word renaming,
which changes names only. The replay took its netlist from the minimum build of that RTL
(1,020,190 cells) as it was, without a new synthesis run.

The unknown beat has not been traced to its cause. To narrow it down, every unit except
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

``oui_sync`` was synthesized alone on the present RTL (109,068 cells in the minimum build) and
replayed without the one-cycle offset, so its outputs were also compared with the RTL run. The
unknown starts in ``oui_sync_fcfo``. Its ``p0_r`` has no reset and is loaded only at
``i_start``, but ``relative_r``, ``relative_hold_r`` and ``term_relative_r`` carry
``i_rot_idx - p0_r`` for every sample. The first term after the start of the first packet was
computed with the old ``p0_r``, which is X in the netlist. With ``active_r`` and
``term_valid_r`` high, its window compare makes ``done_r`` X for one cycle (cycle 9,961) and
``active_r`` X. ``oui_sync_seq`` takes the X done into ``fine_busy_r`` and the CORDIC request,
and 16 cycles later into ``o_fine_valid`` and ``fine_ready_r``, which turns the NCO load X.
Four-state RTL would show the same X, so this is not pessimism of the cell models. In the RTL,
a stale ``term_relative_r`` that equals 255 ends the window early, and one from 128 to 255 is
summed. A reset of ``p0_r`` removes the X but not this hazard. Comparing a sample index carried
with each term against ``p0_r`` removes both.

The X load of the NCO can explain the unknown LLR valid of the whole netlist, through
``oui_cfo`` and the units after it, but the whole netlist was not replayed again. Note that
``oui_sync_fcfo`` replayed alone with inputs from the RTL run stays known, because the RTL run
drives ``i_start`` high with a random ``i_p0`` in cycle 0, before reset, which the netlist
then loads. The
unit replays were one-off diagnostic runs and are not part of the make targets.

After these replays, every unit but ``oui_sqrd`` was searched for registers without reset whose
value can reach a valid, state, bank, tag, pointer or count decision, and those found were
given a reset. The Reset section of each unit document lists them with the registers that were
left. No netlist of the RTL with these resets has been synthesized or replayed.

Apart from the replay, ``oui_sync``, ``oui_chest``, ``oui_det`` and ``oui_sqrd`` have not run
as netlists against the model. A run of the first three together was stopped after 55 minutes
in Verilator, and ``oui_sqrd`` alone has 574,780 cells in the minimum build.
