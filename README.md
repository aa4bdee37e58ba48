# Ouidah-RX

Ouidah-RX is a 4x4 MIMO-OFDM inner receiver for 20 and 40 MHz channels, written in
SystemVerilog for ASAP7 at 400 MHz on one clock. It takes four antennas of 12-bit I/Q samples
at 40 Msps and delivers six 6-bit max-log LLRs per tone and stream, for up to four spatial
streams of BPSK to 64-QAM, on an AXI4-Stream port. The waveform keeps 802.11n numerology on a
128-point grid, with this project's own training sequences and header.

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

- Detection by the lag-32 auto-correlation summed over the antennas, coarse CFO by CORDIC,
  fine timing by cross-correlation with the long training, fine CFO from the lag-128
  auto-correlation, and a restart when a packet stronger by the restart ratio arrives, with
  the gain lock held low for the AGC settle time.
- One NCO and a time-shared derotator for the four antennas. The four antennas share one local
  oscillator, so a single phase accumulator serves them all.
- One 128-point radix-2² single-delay-feedback FFT shared by the four antennas, with a block
  exponent per symbol, bit reversal folded into the tone-buffer addressing, and the 20 MHz
  symbol in the outer 32+32 bins.
- Least-squares channel estimation under the ±1 training cover, optional 3-tap smoothing, a
  noise-variance estimate and an H store in RAM.
- MMSE sorted QR of the augmented channel by modified Gram-Schmidt with a pipelined reciprocal
  square root, and MRC as its one-stream case, into a two-bank QR store.
- Pilot tracking: common phase error and timing slope by a least-squares fit over the pilots,
  second-order loops, an NCO trim at a fixed sample and one-sample window slips.
- Detection by Q^H y and SIC, one stage per layer, max-log LLRs scaled by each layer's
  post-detection SNR, with tone-by-tone credit into a two-symbol elastic buffer.
- Packet sequencer with per-packet context, header return with tag check and deadline, APB4
  registers with status and interrupt, and the register header `sw/oui_rx_regs.h`.

The interface, the packet format and every register are specified in `doc/interface.rst`.
The unit documents `doc/sync.rst` to `doc/ctl.rst` give the exact arithmetic, and the reference
model in `dv/model/` is written from them. `doc/design_review.rst` holds the review findings
and the tests that cover them.

## Build and test

The test command is

```
make lint test elab
```

`.ci/run` installs what the checks need, runs that command, and then runs `make accuracy`,
`make formal`, `make coverage` and `make mutants`. The checks need Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys and eqy, gcc, make and Python 3 with NumPy. `make synth`,
the gate-level targets and `make pnr` need OpenROAD-flow-scripts at `$FLOW_HOME` and run
outside CI.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default and minimum builds |
| `test` | Unit testbenches, the reference-model self-test, and the top-level list on both builds |
| `elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net, and no array over 4,096 bits outside the RAM wrapper |
| `accuracy` | Use case 2 on the C model against the NumPy model |
| `formal` | SymbiYosys proofs and their SVA twins in Verilator |
| `coverage` | Line, branch and cover-point coverage of the default-build top-level list |
| `mutants` | The faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the eqy proofs (`mutants-eqy` alone) |
| `accuracy-rtl` | Use case 2 on the RTL, 200 packets per stream count (outside CI) |
| `regress` | 200 random seeds on both builds (outside CI) |
| `coverage-min` | The coverage run of the minimum build (outside CI) |
| `synth` | ASAP7 synthesis of each unit and the top, joined and timed at the slow corner (outside CI) |
| `gate-sim`, `gate-reset` | The synthesized netlist against the C model, and out of reset from X in Icarus (outside CI) |
| `pnr` | Place and route of each unit with the stock flow, at both corners (outside CI) |

## Build parameters

| Define | Default | Minimum build (`rtl/oui_rx_min.f`) |
|---|---|---|
| `OUI_MAX_STREAMS` | 4 | 2, which drops SIC stages three and four, two MGS steps and the unused store columns |
| `OUI_BW40_EN` | 1 | 0, which keeps the 128-point FFT but only the 20 MHz tone plan and stores |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | The package, the top `oui_rx`, one folder per unit, `rtl/lib/` (RAM wrapper, FIFO, delay line, CORDIC, sine table, complex multiplier) and the file lists |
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
| Last LLR of a symbol after its last sample, TREADY high | 1,200 cycles at most | 995 (4 streams, 64-QAM, 40 MHz, 0.4 us GI), 657 in the minimum build | `make test` (`latency`) |
| Sorted QR done before the first data symbol leaves the FFT | before | 86 cycles to spare (4 streams, 40 MHz, 0.4 us GI, smoothing on), 624 in the minimum build | `make test` (`qr_deadline`) |
| No stall and no loss under backpressure within the buffer | no loss | 0 beats lost, every beat bit-exact | `make test` (`bp_buffer`) |
| Decoder budget, last header LLR to the header deadline | about 1,000 cycles | 1,092 cycles, 1,156 in the minimum build | `make test` (`latency`) |
| Post-detection SNR per stream on the RTL against the NumPy model, 200 packets at 30 dB | within 0.5 dB | ACCRTL_FIGURE | `make accuracy-rtl` |
| The same on the C model | within 0.5 dB | 0.02 dB worst mean gap over 1 to 4 streams | `make accuracy` |
| FFT SQNR, 64-QAM input | 44 dB at least | 67.9 dB at -12 dBFS, 44.6 dB at -36 dBFS | `make test` (`test-unit-fft`) |
| Residual CFO after fine estimation, +/-50 ppm at 5.9 GHz, 15 dB | 1% of the tone spacing (3,125 Hz) rms | 400 Hz rms over 400 packets | `make test` (`test-unit-sync-stats`) |
| Detection at 3 dB SNR | 99% | 1,000 of 1,000 at a received SNR of 3 dB | `make test` (`test-unit-sync-stats`) |
| False alarms on noise only | 1 per 10,000 symbols at most | 0 in 31,500 symbols (95% upper bound 0.95 per 10,000) | `make test` (`test-unit-sync-stats`) |
| MRC and 64-in-128 mapping against the model | bit for bit | every beat of `mrc_20`, `mrc_40` and `one_stream_*` | `make test` |
| Top-level list, both builds | every run passes | LIST_FIGURE | `make test` |
| Constrained-random regression, 200 seeds on both builds | every beat bit-exact | 399 of 400 runs pass; the failure is the known false-alarm case below | `make regress` |
| Line, branch and cover-point coverage of the RTL | 90%, every bin hit or waived | COV_FIGURE | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` | killed, at most two waived | MUT_FIGURE | `make mutants` |
| Formal proofs (FIFO, LLR buffer, tone buffer, credit counter) | proved | all proved, unbounded | `make formal` |
| Synthesis, slow corner before placement | no negative slack at 2,500 ps | SYNTH_FIGURE | `make synth` |
| Gate-level checks | netlist passes a top-level test; control outputs known after reset from X | GATE_FIGURE | `make gate-sim`, `make gate-reset` |
| `.ci/run` on this machine (8 cores) | about half an hour | CI_FIGURE | `bash .ci/run` |

PNR_SECTION

## Known issues

Each line is a miss, a limit found by a test or by reasoning, or a question the specification
leaves open.

KNOWN_ISSUES
