# Ouidah-RX

Ouidah-RX is a 4x4 MIMO-OFDM inner receiver for 20 and 40 MHz channels, written in
SystemVerilog for ASAP7 at 400 MHz on one clock. It takes four antennas of 12-bit I/Q samples
at 40 Msps and delivers six 6-bit max-log LLRs per tone and stream, for up to four spatial
streams of BPSK to 64-QAM, on an AXI4-Stream port. The waveform keeps 802.11n numerology on a
128-point grid, with this project's own training sequences and header.

This tree is release 1.0. Every feature of the requirements is built, the minimum-build
netlist passes the reset check, its top-level test passed on the netlist before the last change
of the restart check, and no data corruption or hang is known. The known issues list the misses and limits, among them the packets that a restart on
a stronger packet cannot take, and one packet lost 3.5 us after the end of another in the
random regression.

```
 i_smp ─► oui_cfo ─► oui_fft ─► tone stream ─► oui_chest ─► H store ─► oui_sqrd ─► QR store (2 banks)
   │         ▲          │            │                          │                      │
   │         │ trim     │            └─────► oui_trk ◄── pilot H┘                      │
   ▼         │          ▼                      │ phase, slope, slip                    │
 oui_sync ───┘     tone buffer ────────────► oui_det ◄────────────────────────────────┘
   │ detect, CFO, timing, restart              │ LLR beats (credit)
   ▼                                           ▼
 oui_ctl: sequencer, descriptors, header return, LLR elastic buffer, AXI4-Stream, APB4, status
```

## Features

- `oui_sync` detects a packet by the lag-32 auto-correlation summed over the antennas,
  estimates the coarse CFO by CORDIC, finds the fine timing by cross-correlation with the long
  training and the fine CFO from the lag-128 auto-correlation. It restarts when a packet
  stronger by the restart ratio arrives, and holds the gain lock low for the AGC settle time.
- `oui_cfo` keeps one NCO phase accumulator per antenna. The accumulators share one
  increment, which the loads from `oui_sync` and the trims from `oui_trk` change, and one
  time-shared sine table and complex multiplier derotate the four antennas.
- One 128-point radix-2² single-delay-feedback FFT is shared by the four antennas and gives a
  block exponent per symbol. Bit reversal is folded into the tone-buffer addressing, and the
  20 MHz symbol sits in the outer 32+32 bins.
- The channel is estimated by least squares under the ±1 training cover, with optional 3-tap
  smoothing, a noise-variance estimate and an H store in RAM.
- The MMSE sorted QR of the augmented channel is formed by modified Gram-Schmidt with a
  pipelined reciprocal square root, with MRC as its one-stream case, and written into a
  two-bank QR store.
- Pilot tracking fits the common phase error and the timing slope by least squares over the
  pilots, and drives second-order loops, an NCO trim at a fixed sample and one-sample window
  slips.
- The detector forms Q^H y, cancels the detected layers by SIC with one stage per layer, and
  gives max-log LLRs scaled by each layer's post-detection SNR. It sends them tone by tone
  against credit into a two-symbol elastic buffer.
- The packet sequencer keeps a per-packet context and takes the header return with a tag
  check and a deadline. The APB4 registers give status and an interrupt, and the register
  header is `sw/oui_rx_regs.h`.

The interface, the packet format and every register are specified in `doc/interface.rst`.
The unit documents `doc/sync.rst` to `doc/ctl.rst` give the exact arithmetic, and the reference
model in `dv/model/` is written from them. `doc/design_review.rst` holds the review findings
and the tests that cover them.

## Build and test

You run the checks with this command:

```
make lint test elab
```

`.ci/run` installs what the checks need, runs that command as `make -j3 lint test elab`, and
then runs `make accuracy`, `make formal`, `make coverage` and `make mutants`. The checks need
Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and eqy, gcc, ccache, make and
Python 3 with NumPy. `make synth`, the gate-level targets and `make pnr` need
OpenROAD-flow-scripts at `$FLOW_HOME` and run outside CI.

`make test` runs the default-build lines of the top-level list on the coverage testbench
(`build/cov/tb-default/oui_tb`) and records the testbench, the runs and their data files.
`make coverage` merges that data when the record still matches the testbench and the list, and
runs the list itself otherwise, so you can run it alone. `make mutants` builds every testbench
that its rows use once, unmutated, with Verilator's C++ compiled through ccache
(`build/mutants/ccache`). Each row then verilates, compiles and links its own mutated copy in
full, but only the C++ that its fault changes misses the cache.

A run in `dv/tests/known_issues.txt` counts as a known failure only when it ends through the
testbench's own verdict and every error it reports matches the signature listed for it. A
time-out, a crash or any other error fails. `make test-runner`, part of `make test`, checks
that rule on prepared logs. The random test fails a run when a packet that nothing overlaps,
with a supported stream count, an SNR of 15 dB or more and a header return planned on time,
does not complete. Every testbench, the unit benches included, starts from random flop
values on a fixed seed that its log prints.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default and minimum builds |
| `test` | Unit testbenches, the reference-model self-test, the runner self-test, and the top-level list on both builds |
| `elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net, and no array over 4,096 bits outside the RAM wrapper |
| `accuracy` | Use case 2 on the C model against the NumPy model |
| `formal` | SymbiYosys proofs and their SVA twins in Verilator |
| `coverage` | Line, branch and cover-point coverage of the default-build top-level list |
| `mutants` | The faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the eqy proofs (`mutants-eqy` alone) |
| `accuracy-rtl` | Use case 2 on the RTL, 200 packets per stream count (outside CI) |
| `regress` | 200 random seeds on both builds (outside CI) |
| `qr-margin` | The QR deadline margin and symbol latency over a seed range in the hardest cases, worst per build (outside CI) |
| `coverage-min` | The coverage run of the minimum build (outside CI) |
| `synth` | ASAP7 synthesis of each unit and the top, joined and timed at the slow corner (outside CI) |
| `gate-sim`, `gate-reset` | The synthesized netlist against the C model, and out of reset from X in Icarus (outside CI) |
| `gate-record`, `gate-replay` | One top-level test recorded on the RTL and replayed on the whole netlist in Icarus against the model's beats, every flop and register-file word starting at 0 or 1, once per seed (outside CI) |
| `gate-replay-x` | The same replay with every flop and register-file word starting at X (outside CI) |
| `gate-replay-rtl`, `gate-replay-selftest` | The replay bench on the RTL in Verilator, and deliberate test faults on copies of the recording, each of which must fail (outside CI) |
| `pnr` | Place and route with the stock flow, at both corners, of the three units that fit whole and of eleven blocks of the larger units (outside CI) |
| `pnr-grt` | Placement, clock tree and global routing of each larger unit whole and of `oui_sqrd_store`, timed at both corners (outside CI) |

The table gives the run time of each step of `.ci/run`, measured from clean clones with an
empty HOME on this machine. Both runs started about a minute apart from the same commit. The
2-core run was pinned to two cores with `taskset -c 6,7`, so `nproc` and `JOBS` were 2, and the
8-core run (`JOBS` 8) shared those cores with it. The clones were taken before the last changes
to the README and to the reasons in `dv/tests/known_issues.txt`, which do not change a step. That
tree is older than the last change of the restart check. On the present tree `.ci/run` from a
clean clone with an empty HOME passed in 3,364 s (56 minutes) of wall time on 8 cores, which it
shared with a netlist replay, two layouts and a regression, so its times are not comparable with
the table, and the 2-core run was not repeated.
`.ci/run` calls `make -j3 lint test elab`, and `make formal` runs four proofs at a time
whatever the core count. Wall time is bash's `time` of each step, and CPU time is its user and
system time.

| Step | 8 cores, wall (s) | 8 cores, CPU (s) | 2 cores, wall (s) | 2 cores, CPU (s) |
|---|---|---|---|---|
| `make -j3 lint test elab` | 582 | 2,680 | 1,438 | 2,638 |
| `make accuracy` | 75 | 75 | 74 | 73 |
| `make formal` | 46 | 123 | 86 | 151 |
| `make coverage` | 6 | 6 | 6 | 6 |
| `make mutants` | 495 | 1,755 | 862 | 1,697 |
| `.ci/run` (`/usr/bin/time`) | 1,208 | 4,645 | 2,470 | 4,571 |

## Build parameters

| Define | Default | Minimum build (`rtl/oui_rx_min.f`) |
|---|---|---|
| `OUI_MAX_STREAMS` | 4 | 2, which drops SIC stages three and four, two MGS steps and the unused store columns |
| `OUI_BW40_EN` | 1 | 0, which keeps the 128-point FFT but only the 20 MHz tone plan and stores |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | The package, the top `oui_rx`, one folder per unit, `rtl/lib/` (RAM wrapper, FIFO, delay line, CORDIC, sine table, complex multiplier, tone beat register) and the file lists |
| `doc/` | Interface specification, unit specifications, design review, synthesis and layout guide |
| `dv/tb/`, `dv/tests/` | Class-based top-level testbench with its cover points, tests and regression runner |
| `dv/model/` | Bit-exact C transmitter, channel and receiver model with its DPI layer, and the NumPy double-precision model in `dv/model/py/` |
| `dv/unit/` | Unit testbenches for the hardest units |
| `dv/formal/` | Formal harnesses |
| `dv/mutants/` | The mutant table, its waivers and eqy proofs |
| `dv/gate/` | Gate-level testbenches and the register-file models they use |
| `syn/` | Elaboration check, synthesis and layout configuration, SDC |
| `sw/` | Register header |
| `scripts/` | Table generators, the array check, the mutant scripts and the layout report |

## Measured results

Every figure below was measured in this repository by the make target named beside it. The
requirement's own figure is the target. Latency and timing are in 400 MHz cycles.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Last LLR of a symbol after its last sample, TREADY high | 1,200 cycles at most | 995 (4 streams, 64-QAM, 40 MHz, 0.4 us GI), 657 in the minimum build, the same on every seed and case of `make qr-margin` | `make test` (`latency`), `make qr-margin QR_MARGIN_SEEDS=100` |
| Sorted QR done before the first data symbol leaves the FFT | before | 86 cycles to spare at worst (4 streams, 40 MHz, 0.4 us GI, smoothing on), 620 in the minimum build, over seeds 7001 to 7100 of each case (stream counts, bandwidths, guard intervals, smoothing, CFO and SFO, delay spread, a header on its deadline), each packet's data-pass QR paired with its own first data tone by tag, measured before the changes of the restart check, which do not touch the QR path. On the RTL before the last change of the restart check, all 800 flat-channel runs of seeds 7001 to 7400 passed with the same worst margins (86 and 624 cycles) and latencies (995 and 657 cycles), none of them pre-empted by its own training. They were not run again on the present RTL | `make qr-margin QR_MARGIN_SEEDS=100`, `make qr-margin QR_MARGIN_FIRST=7001 QR_MARGIN_SEEDS=400 QR_MARGIN_ONLY='^qr_flat$'`, one seed in `make test` (`qr_deadline`) |
| No stall and no loss under backpressure within the buffer | no loss | 0 beats lost and every beat bit-exact, 6,912 beats compared, with TREADY low in 33,802 cycles (2,080 beats and 20,062 cycles in the minimum build) | `make test` (`bp_buffer`) |
| Decoder budget, last header LLR to the header deadline | about 1,000 cycles | 1,092 cycles, 1,156 in the minimum build | `make test` (`latency`) |
| Post-detection SNR per stream on the RTL against the NumPy model, 200 packets at 30 dB | within 0.5 dB | 0.06 dB worst mean gap over 1 to 4 streams (error energy read over APB, rule in `doc/interface.rst`), every LLR and `ERR_ENERGY` read checked against the model | `make accuracy-rtl` |
| The same on the C model | within 0.5 dB | 0.02 dB worst mean gap over 1 to 4 streams | `make accuracy` |
| FFT SQNR, 64-QAM input | 44 dB at least | 67.9 dB at -12 dBFS, 44.6 dB at -36 dBFS, checked from -36 dBFS up by the `sweep` scenario | `make test` (`test-unit-fft`) |
| Residual CFO after fine estimation, +/-50 ppm at 5.9 GHz, 15 dB | 1% of the tone spacing (3,125 Hz) rms | 400 Hz rms over 400 packets | `make test` (`test-unit-sync-stats`) |
| Detection at 3 dB SNR | 99% | 1,000 of 1,000 at a received SNR of 3 dB | `make test` (`test-unit-sync-stats`) |
| False alarms on noise only | 1 per 10,000 symbols at most | 0 in 31,500 symbols (95% upper bound 0.95 per 10,000) | `make test` (`test-unit-sync-stats`) |
| MRC and 64-in-128 mapping against the model | bit for bit | every beat of `mrc_20`, `mrc_40` and `one_stream_*` | `make test` |
| Top-level list, both builds | every run passes | 378 of 384 runs pass, among them 95 runs of the release fault hunt (`release_*`) and 70 runs of the restart check (`restart_mtf_*`, `restart_data_*`, `restart_settle*`, `restart_in_mtf*`, `restart_in_data0*`, `restart_trim_*`, `weak_col0_*`, `hunt_restart_train_*`). The other 6 are listed known failures of the restart pair tests at seeds found by a sweep (known issues) | `make test` |
| Constrained-random regression, 200 seeds on both builds | every beat bit-exact, every packet that nothing overlaps complete | 399 of 400 runs passed on the RTL before the last change of the restart check (seeds 5001 to 5200, 25% of the packets overlap the one before), every beat bit-exact in all 400. `regress_5170@default` loses a packet that follows another by 3.5 us, listed with its signature (known issues). On the present RTL the run was stopped for time after the first 62 runs, which all passed | `make regress REGRESS_JOBS=2` |
| Line, branch and cover-point coverage of the RTL | 90%, every bin hit or waived | 99.2% of lines, 96.5% of branches (default build), 212 of 212 cover-point bins and cover properties hit, none waived | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` | killed, at most two waived | 27 of 30 rows killed, row 20 proved equivalent with eqy (`dv/mutants/eqy/m20.eqy`), rows 28 and 31 waived as equivalent by reasoning (`dv/mutants/waivers.txt`), in 495 s at 8 jobs | `make mutants` |
| Formal proofs (FIFO, LLR buffer, tone buffer, credit counter) | proved | 82 proofs of 40 assertions over 7 proof tasks, all unbounded (k-induction or PDR), 7 cover properties reached, and 29 assertions passing in simulation in 4 Verilator benches | `make formal` |
| Synthesis of the default build, slow corner before placement | no negative slack at 2,500 ps | +671.6 ps worst slack in `oui_rx` (1,402,624 cells, 95 register-file macros), 0 failing ends | `make synth` |
| Synthesis of the minimum build, slow corner before placement | no negative slack at 2,500 ps | +721.3 ps worst slack in `oui_rx` (741,845 cells, 31 register-file macros), 0 failing ends | `make synth SYNTH_BUILD=min` |
| Control outputs known after reset from X in Icarus | every control output known | Every control output known in the last reset cycle and for 64 cycles after it, on the minimum-build netlist of the present RTL cut to the 727,580 of its 741,876 cells and instances that the control outputs read | `make gate-reset SYNTH_BUILD=min` |
| Synthesized netlist passes one top-level test | passes | Pass on the netlist before the last change of the restart check (741,585 cells): `smoke` seed 1, replayed from two random power-up states (seeds 1 and 2), gave 208 of 208 beats in 4 blocks equal to the model's, with every control output and APB read known from the last reset cycle on and nothing forced or deposited. On the present netlist (741,845 cells) the replay of both seeds was not run to its end: it was stopped for time at cycle 14,000 (seed 1) and 15,000 (seed 2) of 24,725, with nothing differing and nothing unknown. Seed 2 had given the first 52 of the 208 beats, 1 of 4 blocks, equal to the model's. The recording and the bench's own fault table pass on the present RTL. From X the first symbol's tones are unknown (known issues) | `make gate-replay SYNTH_BUILD=min` |
| `.ci/run` on this machine (8 cores) | about half an hour | 20 minutes (1,208 s) and 4,645 s of CPU time from a clean clone with an empty HOME, beside the 2-core run, and the time of each step under Build and test, on the tree before the last change of the restart check. The present tree passed in 56 minutes on a machine loaded with other runs | `bash .ci/run` |
| `.ci/run` on two cores | under the 120-minute limit of CI | 41 minutes (2,470 s) and 4,571 s of CPU time from a clean clone with an empty HOME, pinned to two cores that the 8-core run shared, on the tree before the last change of the restart check. Not repeated on the present tree | `taskset -c 6,7 bash .ci/run` |

### Synthesis per unit

`make synth` synthesizes each unit as its own top and the top as a shell, joins the netlists
and times the whole at the slow corner (WC) before placement, on data pins only because the
reset is not yet buffered (`doc/synthesis.rst`). `oui_sqrd` is mapped with ABC's area script,
because the speed script did not finish the earlier, larger unit in 91 minutes. Slack is in ps
at 2,500 ps. The table gives the summary that `make synth` and `make synth SYNTH_BUILD=min`
print. Both builds were synthesized from the present RTL.

| Design | Build | Cells | Area (um²) | Macros | Slack alone | Slack in `oui_rx` |
|---|---|---|---|---|---|---|
| `oui_sqrd` | default | 922,734 | 121,799.6 | 66 | 814.4 | 1,114.7 |
| `oui_sqrd` | min | 331,052 | 42,328.5 | 11 | 1,045.3 | 1,198.5 |
| `oui_det` | default | 129,077 | 17,132.1 | 0 | 671.6 | 671.6 |
| `oui_det` | min | 107,098 | 13,850.7 | 0 | 721.3 | 721.3 |
| `oui_chest` | default | 127,302 | 20,417.9 | 12 | 940.2 | 1,044.7 |
| `oui_chest` | min | 96,278 | 14,701.8 | 8 | 1,037.8 | 1,037.8 |
| `oui_sync` | default | 81,692 | 11,744.3 | 4 | 911.0 | 911.0 |
| `oui_sync` | min | 81,687 | 11,740.9 | 4 | 911.0 | 911.0 |
| `oui_fft` | default | 63,233 | 10,844.0 | 6 | 1,080.3 | 1,080.3 |
| `oui_fft` | min | 63,233 | 10,844.0 | 6 | 1,080.3 | 1,080.3 |
| `oui_trk` | default | 58,785 | 7,983.1 | 0 | 1,072.1 | 1,072.1 |
| `oui_trk` | min | 43,621 | 5,893.4 | 0 | 890.7 | 882.8 |
| `oui_cfo` | default | 12,980 | 1,557.1 | 0 | 917.1 | 917.1 |
| `oui_cfo` | min | 12,980 | 1,557.1 | 0 | 917.1 | 917.1 |
| `oui_ctl` | default | 6,821 | 2,886.4 | 7 | 1,086.3 | 1,338.6 |
| `oui_ctl` | min | 5,896 | 1,376.1 | 2 | 1,191.2 | 1,345.6 |
| `oui_rx` | default | 1,402,624 | 194,364.6 | 95 | 671.6 |  |
| `oui_rx` | min | 741,845 | 102,292.6 | 31 | 721.3 |  |

The slack of a unit alone includes its ports, timed with the budget of the SDC, and its slack
inside `oui_rx` covers its internal and unit-to-unit paths. Before the size reductions below,
`oui_rx` had 2,234,020 cells in the default build and 1,020,019 in the minimum build, of which
`oui_sqrd` held 1,719,120 and 574,780. Each column step of `oui_sqrd` now holds only the columns
it can use, `oui_sync` keeps its three detector histories in one RAM instead of 6,848 flops, and
`oui_det` has no cancellation stage for layer 0. `doc/synthesis.rst` gives the cells and area of
each part of `oui_sqrd` before and after.

### Layout per unit

`make pnr` lays out `oui_ctl`, `oui_cfo` and `oui_trk` whole and eleven blocks of the larger
units in full, from one `syn/pnr/config.mk` and `syn/constraint.sdc`, and `make pnr-report`
prints one line per run. The larger units are far past 40,000 cells, and detailed routing of
39,676 cells already took 11.8 GB, so `make pnr-grt` places each of them whole, builds its
clock tree and routes it globally, and times it at both corners without detailed routing
(`doc/layout.rst`). It does the same for the block `oui_sqrd_store`, whose detailed routing
does not fit this machine. Slack is in ps at 2,500 ps.

| Run | Stands for | Build | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Minutes, peak GB | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `oui_ctl` | whole unit | default | 8,630 | 1,259.9 | 45.7 | 1,648.3 | 10.9 | 0 | 0 | 56, 4.6 | `make pnr-oui_ctl` |
| `oui_cfo` | whole unit | default | 12,355 | 670.2 | 43.4 | 1,359.6 | 11.9 | 0 | 0 | 46, 4.4 | `make pnr-oui_cfo` |
| `oui_trk` | whole unit | min | 39,676 | 781.1 | 61.9 | 1,605.0 | 28.1 | 0 | 0 | 101, 11.8 | `make pnr-oui_trk` |
| `oui_fft_bf` (`STAGE` 2) | `oui_fft` | default | 12,809 | 1,218.6 | 47.1 | 1,602.9 | 33.4 | 0 | 0 | 121, 5.0 | `make pnr-oui_fft_bf` |
| `oui_sync_fcfo` | `oui_sync` | min | 7,729 | 628.8 | 38.7 | 1,556.7 | 21.6 | 0 | 0 | 35, 3.1 | `make pnr-oui_sync_fcfo` |
| `oui_sync_seq` | `oui_sync` (restart check and training span) | min | 3,552 | 1,244.4 | 24.1 | 1,422.8 | 9.6 | 0 | 0 | 14, 2.2 | `make pnr-oui_sync_seq` |
| `oui_chest_noise` | `oui_chest` | min | 18,133 | 524.4 | 35.6 | 1,256.7 | 14.8 | 0 | 0 | 62, 5.9 | `make pnr-oui_chest_noise` |
| `oui_det_rotate` | `oui_det` | min | 9,249 | 564.6 | 42.8 | 1,302.3 | 8.1 | 0 | 0 | 95, 6.1 | `make pnr-oui_det_rotate` |
| `oui_sqrd_cmul` (23x18) | `oui_sqrd` | min | 11,608 | 546.1 | 65.4 | 1,297.5 | 13.4 | 0 | 0 | 43, 4.1 | `make pnr-oui_sqrd_cmul` |
| `oui_fft_twiddle` (`STAGE` 6) | worst path of `oui_fft` | default | 7,500 | 788.3 | 41.3 | 1,712.6 | 9.3 | 0 | 0 | 69, 3.7 | `make pnr-oui_fft_twiddle` |
| `oui_sync_acorr` | worst path of `oui_sync` | min | 18,222 | 366.9 | 34.3 | 1,526.2 | 13.9 | 0 | 0 | 69, 6.4 | `make pnr-oui_sync_acorr` |
| `oui_det_row` | worst path of `oui_det` | min | 40,483 | 372.4 | 65.5 | 1,216.0 | 31.1 | 0 | 0 | 135, 10.7 | `make pnr-oui_det_row` |
| `oui_cmul` (16x16) | worst path of `oui_chest` but its start flop | min | 7,959 | 448.6 | 73.9 | 1,266.1 | 24.3 | 0 | 0 | 34, 3.3 | `make pnr-oui_cmul` |
| `oui_sqrd_single` | worst path of `oui_sqrd` (minimum build) | min | 35,609 | 419.9 | 53.8 | 1,243.3 | 24.2 | 0 | 0 | 121, 10.4 | `make pnr-oui_sqrd_single` |
| `oui_fft`, global routing only | whole unit | default | 62,329 | 783.1 | 47.1 | 1,633.0 | 19.5 | not routed | not routed | 131, 1.7 | `make pnr-grt-oui_fft` |
| `oui_det`, global routing only | whole unit | min | 104,574 | 465.2 | 52.7 | 1,212.3 | 18.5 | not routed | not routed | 157, 2.4 | `make pnr-grt-oui_det` |
| `oui_chest`, global routing only | whole unit | min | 87,450 | 657.1 | 58.6 | 1,439.8 | 26.0 | not routed | not routed | 186, 2.1 | `make pnr-grt-oui_chest` |
| `oui_sqrd_store`, global routing only | worst path of `oui_sqrd` (default build) | default | 12,341 | 889.8 | 103.5 | 1,175.1 | 52.2 | not routed | not routed | 17, 1.1 | `make pnr-grt-oui_sqrd_store` |

Every complete layout meets every goal: every net routed, no router DRC violation, and no
negative setup or hold slack at WC and BC with separate minimum and maximum port delays.
`oui_cmul` repairs hold to a 40 ps margin instead of 10 ps, because its short clock tree
against the 70 ps of the virtual clock left one output port 4.1 ps short of hold at BC
(`doc/layout.rst`). The global-routing runs have no detailed routes, so their DRC and unrouted
nets are not known, and their slack uses wires estimated from the routing guides. On
`oui_trk` that estimate gave +794.2 ps WC setup against +781.1 ps after detailed routing.

`oui_ctl`, `oui_cfo`, `oui_sync_seq`, `oui_sync_fcfo` and the worst-path blocks were laid out
from the present RTL. The first blocks of `oui_fft`, `oui_chest`, `oui_det` and `oui_sqrd` were
laid out before the whole-word renaming of their modules, which eqy or Yosys `equiv_*` proved
equivalent, and have not changed since. `oui_trk` and the whole-unit runs predate the reset
audit, which adds reset flops and changes nothing else, and the `oui_det` run also predates its
smaller cancellation stages (`doc/layout.rst`).

## Known issues

Each line is a miss, a limit found by a test or by reasoning, or a question the specification
leaves open. None of them is a missing feature, a known data corruption or a hang. The layout
lines name the runs that failed twice or do not fit this machine, with the reason.

- `make gate-replay-x SYNTH_BUILD=min`, which starts every flop and register-file word at X,
  failed on data on an earlier netlist with the same FFT RTL and has not been run to its end on
  the present netlist. The tones of the first symbol leave `oui_fft` unknown, because the mapped
  logic of the butterflies lets the unknown delay-line contents after power-up into the values
  stored for the first window, although the RTL reads them only into the flush frame. This is
  pessimism of the cell models on datapath state without reset, so the netlist test (`make
  gate-replay`) starts every flop and word at 0 or 1 instead (`doc/synthesis.rst`).
- The netlist test (`make gate-replay SYNTH_BUILD=min`) passed on the netlist before the last
  change of the restart check. On the present netlist it was stopped for time at cycle 14,000
  and 15,000 of 24,725 of its two seeds, with nothing differing or unknown and 52 of 208 beats
  given, so it has not passed there.
- The netlist test ran on the minimum build only, and the default-build netlist was not
  replayed. Icarus needs about 7.6 GB to build the 741,845 cells of the minimum build, so the
  1,402,624 cells of the default build would need about 15 GB, above the 13 GB limit of the
  target on this 23 GB machine, and the minimum build's replay already took about an hour
  per seed (`make gate-replay SYNTH_BUILD=min`).
- `oui_fft`, `oui_sync`, `oui_chest`, `oui_det` and `oui_sqrd` are not routed in detail whole.
  Detailed routing took 11.8 GB for the 39,676 cells of `oui_trk`, and these units have 63,233
  to 922,734 cells. The blocks that hold the worst path of `make synth` are laid out in full and
  meet every goal (for `oui_chest` without the start flop of the path). The exception is the
  default build's worst path of `oui_sqrd` (the QR-store read address, 814.4 ps) in
  `oui_sqrd_store`. After two failed layouts, its third has its own input constraint and wider
  macro channels, and through global routing it has +889.8 ps WC setup and +52.2 ps BC hold
  (`make pnr-grt-oui_sqrd_store`). Its detailed routing grew by about 4 GB per tenth of the
  first pass and was stopped at 12 GB, so it is not routed in detail and `make pnr` does not run
  it (`doc/layout.rst`). Column step 0 of `oui_sqrd` (137,245 cells in the minimum build) holds
  none of these paths and is not laid out. Placed and routed globally whole, `oui_fft` has
  +783.1 ps WC setup and +19.5 ps BC hold, `oui_det` (minimum build) +465.2 ps and +18.5 ps, and
  `oui_chest` (minimum build) +657.1 ps and +26.0 ps (`make pnr-grt-oui_fft`,
  `make pnr-grt-oui_det`, `make pnr-grt-oui_chest`). Two global-routing runs of `oui_sync` were
  stopped in global placement, the first for time and the second because its RTL changed during
  the run. The whole `oui_sqrd` (331,052 cells in the minimum build) has not been placed,
  because the placement and global routing of `oui_det`, a third of its size, took 157 minutes.
- The layouts of `oui_trk` and the whole-unit runs predate the reset audit and other changes
  (`doc/layout.rst`).
- The antenna-slot decode of `oui_cfo` has no mutant row, because the table's rows were drawn
  before it. Its `TRIG_LATENCY` repeats the latency of `oui_sincos`, which only the assertion
  `a_trig_slot` checks. `oui_fft_bf` has no assertions.
- The fakeregfile macros have one Liberty file, which the layout reads for both corners, so
  their fast-corner timing is their slow-corner timing.
- Detection at 3 dB is measured at a received SNR of 3 dB per packet. Taken as the mean SNR
  over flat Rayleigh fading, deep fades lower it to 479 of 500 packets (95.8%), printed by
  `make test-unit-sync-stats`.
- Use case 2 holds for the mean over 200 packets per stream. Per packet, SIC decisions that
  differ in a few places spread to lower layers, and on the RTL 1, 3, 9 and 24 of 200, 400,
  600 and 800 packet-streams (1 to 4 streams) differ by more than 0.5 dB (`make accuracy-rtl`).
- At 20 MHz a CFO step of about 0.45 tone spacing at the long training loses the header,
  because the long symbols carry that residual until packet sample 264. The RTL and the model
  agree, and `cfo_edge` expects the header-invalid abort there.
- The sorted-QR accuracy is set by the reciprocal square root (about 2^-13.7). On nearly
  rank-deficient channels the weak layers' q and r are mostly rounding, although the LLRs stay
  finite (`doc/sqrd.rst`, Accuracy).
- In the training span of a packet of two or more streams (packet sample 704 to the end of its
  MTF, where its own guard intervals repeat at lag 32), a restart needs 32 dominant samples in
  a row. A new packet 15 dB stronger arriving there, or from packet sample 640 on, is taken up
  to 108 samples after its STF (`make test-model`), and up to 117 in the design review's model,
  against at most 78 elsewhere. It is lost with the current packet if `AGC_SETTLE +
  PLATEAU_LEN` exceeds about 132 there, below the 168 that holds elsewhere at `PLATEAU_LEN`
  32. The same holds from 704 to 751 in a one-stream packet whose header comes at its deadline
  (design review row 43).
- The restart pair tests fail in 6 of 228 runs of a sweep over seeds 4 to 60 of both tests on
  both builds (run by hand), kept in the list as known failures. `restart_mtf_52` (both
  builds): the channel of one first packet has transmit antenna 0 9.6 dB below the mean, so its
  STF, sent from that antenna alone, lies below the detector's floor on the window power (an
  average `p` of 1, about 16 LSB rms per receive antenna). That packet is never detected, and
  the stronger one is received. The test does not normalize that channel. `restart_mtf_22_min`,
  `restart_mtf_24_min`, `restart_data_8_min` and `restart_data_47_min`: the search detects 46
  to 60 samples after the end of a stronger 20 MHz one-stream packet, and the detection ends as
  a false alarm. Every packet of the pairs is received. This is the detector on the packet's
  trailing edge. While its last 8 to 32 samples are in the window, their correlation with the
  samples 32 before them can hold `|C|^2 / (P Pd)` just above `det_thr` for 32 samples,
  depending on the payload, and the noise after the packet adds nothing. The C model, run by
  hand on random payloads of a lone one-stream QPSK packet at 338 LSB, detected after the end
  of 11 of 2,000 at 20 MHz and 1 of 2,000 at 40 MHz, and its replays of the four runs above
  with every other packet muted gave the same detection. The requirement's false-alarm figure
  counts noise-only symbols and does not cover this case. In all of these runs the RTL and the
  model agree.
- `make regress` lost one packet in 400 runs on the RTL before the last change of the restart
  check (`regress_5170@default`, a listed known failure).
  The detector finds a packet 38 samples after the end of a four-stream packet and about 100
  samples before the STF of the next one, which follows 138 samples (3.5 us) later. That
  detection's fine timing falls in the next packet's STF, its header fails, and the next packet
  is never timed. The RTL and the model agree, and the RTL before the changes of the restart
  check fails the same way. The requirements' back-to-back case, 16 us apart, is not affected.
- A stronger packet must also carry most of the detector window's power (`|C|^2 / (P Pd) >
  3/8`, and above 1/2 for 32 samples in the training span). A multi-stream packet whose MTF and
  data carry much more power than its STF, for example with a weak transmit antenna 0, keeps
  out a new packet that is stronger than its STF but not than its MTF, and a new packet only a
  little above the MTF power can be taken too late in the training span to be acquired, so both
  packets are lost. In the design review's model one four-stream arrival 12 dB up was taken 210
  samples after its STF (rows 33, 34 and 43).
- The restart's power test counts the current packet's own power in the window, so at
  `RESTART_RATIO` 3 a packet from about 7 dB stronger pre-empts in the STF, LTF and header,
  rather than from 9 dB (design review row 35, model of the documents). `RESTART_RATIO` 0 or 1
  lets a packet's own long training pass the power test, so 2 is the lowest usable ratio
  (row 32).
- A packet can still pre-empt itself on its own STF when its detection came on a window that
  holds only part of the STF: with `PLATEAU_LEN` 0 or 1 after a search that resumes inside the
  STF (a false alarm on the tail of the packet before, seen in `make test-model` with packets
  400 samples apart), and with `RESTART_RATIO` 1 and `PLATEAU_LEN` up to 4 (design review row
  44, model of the documents). The STF is periodic, so the periodicity test cannot hold it out.
- A channel with an echo 32 samples (0.8 us) after the main path, 6 dB or less below it,
  cancels most of the STF and makes the packet's later fields repeat at lag 32, so they can
  pre-empt the packet at any `PLATEAU_LEN` (333 of 3,648 checks in the design review's model,
  row 45). Such an echo lies far outside the delay spreads of the test plan.
- After a header outcome that ends a multi-stream packet at about its MTF, the search runs on
  that packet's own MTF and can detect it again, so gain lock rises on a dead packet
  (`release_len_3_min` shows two such false alarms in the minimum build, design review row 37).
- With `AGC_SETTLE` and `PLATEAU_LEN` at 0, a stale header return whose tag has wrapped to the
  next packet's tag can be accepted about 6 samples before the pre-empted packet's last slip
  request, which would then be held for the new packet (reasoned, design review row 29).
- A slip request reaches `oui_ctl` about 36 cycles before the descriptor that must carry it,
  at one sample every ten cycles (worked out from the latencies, not measured). Added latency
  in `oui_cfo` or `oui_fft` would break it, and only the simulation assertion
  `a_slip_carrier` checks it.
- The FFT meets 44 dB SQNR only from -36 dBFS (about 32.5 LSB rms) up, where `test-unit-fft`
  holds it, with less than 1 dB to spare at -36 dBFS (44.3 to 44.7 dB over seeds 1 to 60 of
  the `sweep` scenario, run by hand). Lower levels are printed only.
- The QR store has no top-level net, so its words are compared with an independent integer
  model in `test-unit-sqrd` only. The per-stream error energy is compared through the
  `ERR_ENERGY` registers by `err_energy_*` and `make accuracy-rtl`.
- The reference model does not model tone-buffer drops, because they depend on cycle timing.
  The testbench matches drops from the design's drop pulse and checks their count.
- Mutant rows 28 (`oui_chest`) and 31 (`oui_trk_loop`) survive and are waived as equivalent
  by reasoning, not proved (`dv/mutants/waivers.txt`). Row 20 is proved equivalent with eqy.
- The 18x9 and 18x4 products in `oui_det` and the 24x11 product in `oui_trk_loop` stay in one
  stage each. They are shallower than a 16x16 product, and the unit synthesis runs show more
  than 500 ps of slack.
- The random test checks every accepted header against the packet sent. A header decoded with
  bit errors whose CRC-8 still passes would fail that check although the design and the model
  agree (reasoned, about 1 in 256 failed headers, none in 80 runs of 12 packets). The header
  agent ties a tag to the planned packet nearest the model's long symbol 0, so a false
  detection near a planned packet takes that packet's plan.
- A stale header return whose 4-bit tag has wrapped to the running packet's tag is taken as
  that packet's header, also in the first cycle of the wait (reasoned, not tested).
- The channel cover points count the planned packets of passing runs, and the delay-spread
  bins are 0 and 50 ns. `make coverage-min` (the minimum build's 148 bins) is not run by CI.
- A `CTRL.BW40` write between a detection sample and `o_det_valid` makes the sync time the
  packet in one bandwidth while its context carries the other, and the header then fails. The
  documents allow this, and `release_cfg_det_bw` expects it.
- A header outcome on the strobe of a restart sample ends the packet as header invalid, and
  the sync still holds the AGC settle time, so the next detection comes 64 sets later. The
  documents do not say whether the re-arm or the restart wins in that cycle. The design and
  the model agree (`release_restart_bad_0`).
- In the minimum build, a 3- or 4-stream packet that ends as unsupported is followed by two
  false alarms on its remaining MIMO training (`release_len_3_min`).
- The QR margin of `qr_deadline` is measured on one seed per build.
