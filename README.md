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

which is what `.ci/run` calls after installing what it needs. It needs Verilator 5.052, slang,
Yosys with `read_slang`, gcc, make and Python 3 with NumPy. `make formal` runs the SymbiYosys
proofs, `make mutants` the mutant table, `make coverage` the coverage run and `make synth` the
OpenROAD-flow-scripts synthesis for ASAP7 with slow-corner timing (it needs `$FLOW_HOME`).

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default and minimum builds |
| `test` | Unit testbenches, the reference-model self-test, and the top-level list on both builds |
| `elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net, and no array over 4,096 bits outside the RAM wrapper |
| `formal` | SymbiYosys proofs and their SVA twins in Verilator |
| `mutants` | One-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `coverage` | Line and branch coverage of the RTL over the default-build top-level list |
| `synth` | ASAP7 synthesis of the full design and slow-corner timing |

## Build parameters

| Define | Default | Minimum build (`rtl/oui_rx_min.f`) |
|---|---|---|
| `OUI_MAX_STREAMS` | 4 | 2, which drops SIC stages three and four, two MGS steps and the unused store columns |
| `OUI_BW40_EN` | 1 | 0, which keeps the 128-point FFT but only the 20 MHz tone plan and stores |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | The package, the top `oui_rx`, one folder per unit, `rtl/lib/` (RAM wrapper, FIFO, CORDIC, sine table, complex multiplier) and the file lists |
| `doc/` | Interface specification, unit specifications, design review |
| `dv/tb/`, `dv/tests/` | Class-based top-level testbench, tests and regression runner |
| `dv/model/` | Bit-exact C transmitter, channel and receiver model with its DPI layer, and the NumPy double-precision model in `dv/model/py/` |
| `dv/unit/` | Unit testbenches for the hardest units |
| `dv/formal/` | Formal harnesses |
| `dv/mutants/` | The mutant table |
| `syn/` | Elaboration check, synthesis configuration and SDC |
| `sw/` | Register header |
| `scripts/` | Table generators, the array check and the mutant scripts |

## Measured results

Every figure below was measured in this repository by the make target named beside it. The
requirement's own figure is the target. Latency and timing are in 400 MHz cycles.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Last LLR of a symbol after its last sample, TREADY high | 1,200 cycles at most | 991 (4 streams, 64-QAM, 40 MHz, 0.4 us GI), 653 in the minimum build | `make test` (`latency`) |
| Sorted QR done before the first data symbol leaves the FFT | before | 89 cycles to spare (4 streams, 40 MHz, 0.4 us GI, smoothing on), 621 in the minimum build | `make test` (`qr_deadline`) |
| No stall and no loss under backpressure within the buffer | no loss | 0 beats lost, every beat bit-exact | `make test` (`bp_buffer`) |
| Decoder budget, last header LLR to the header deadline | about 1,000 cycles | 1,096 cycles | `make test` (`latency`) |
| Post-detection SNR per stream against the NumPy model, 200 packets at 30 dB | within 0.5 dB | 0.02 dB worst mean gap over 1 to 4 streams | `make accuracy` |
| FFT SQNR, 64-QAM input | 44 dB at least | 67.9 dB at -12 dBFS, 44.6 dB at -36 dBFS | `make test` (`test-unit-fft`) |
| Residual CFO after fine estimation, +/-50 ppm at 5.9 GHz, 15 dB | 1% of the tone spacing (3,125 Hz) rms | 400 Hz rms over 400 packets | `make test` (`test-unit-sync-stats`) |
| Detection at 3 dB SNR | 99% | 1,000 of 1,000 at a received SNR of 3 dB | `make test` (`test-unit-sync-stats`) |
| False alarms on noise only | 1 per 10,000 symbols at most | 0 in 31,500 symbols (95% upper bound 0.95 per 10,000) | `make test` (`test-unit-sync-stats`) |
| MRC and 64-in-128 mapping against the model | bit for bit | every beat of `mrc_20`, `mrc_40` and `one_stream_*` | `make test` |
| Line and branch coverage of the RTL | 90% | 98.9% of lines, 95.7% of branches (default build); no cover points defined yet | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` | killed, at most two waived | 25 of the 27 joined rows killed, 2 survivors waived as equivalent (reasoning in `dv/mutants/waivers.txt`, not proved with eqy) | `make mutants` |

The accuracy figure is measured on the C model against the NumPy model. The C model matches the
RTL beat for beat on every test of the top-level list, and the 200-packet set itself has not
been run through the RTL. The formal proofs (FIFO, LLR buffer, tone buffer, credit counter)
are unbounded and take about two minutes in `make formal`.

## Known issues

Each line is a miss, a limit found by a test or by reasoning, or a feature not yet built.

- `make synth` has not finished on the full design: Yosys' ABC step was still mapping 1.29 M
  generic gates after 75 minutes and was stopped, so there is no full-design cell count or
  slack yet. Each unit but `oui_sqrd` was synthesized alone with the same config and SDC and met
  2,500 ps at the slow corner before placement (worst +1,089 ps in `oui_chest`). `oui_sqrd`
  ran out of memory in ABC and is untimed. Those unit runs used the flow's area script for ABC
  and are not what the target runs.
- `oui_sqrd` and `oui_det` contain multipliers wider than 16x16 in one stage (44x16, 23x23 and
  20x20 in the sorted-QR column step, 24x16 in the LLR weighting, 20x16 in the phase rotation),
  against the plan's one-wide-operation-per-stage rule. Timing of `oui_sqrd` is unknown.
- `make pnr` is not built.
- The test plan defines no covergroups or cover properties, so the cover-point part of
  `make coverage` cannot be read. Line and branch coverage are measured (listed in
  `dv/tests/known_issues.txt`, which keeps the target from failing on it).
- Detection at 3 dB is measured at a received SNR of 3 dB per packet. Taken as the mean SNR over
  flat Rayleigh fading, deep fades lower it to 479 of 500 packets (95.8%), printed by
  `make test-unit-sync-stats`.
- Use case 2 holds for the mean over 200 packets per stream. Per packet, SIC decisions that
  differ in a few places spread to lower layers, and 34 of 2,000 four-stream packet-streams
  differ by more than 0.5 dB (`make accuracy`).
- At 20 MHz a CFO step of about 0.45 tone spacing at the long training loses the header,
  because the long symbols carry that residual until packet sample 264. The RTL and the model
  agree, and `cfo_edge` expects the header-invalid abort there.
- The QR bank rule that keeps a pass from waiting on its own packet's symbol (design review
  row 14) has no test, because its window is a few cycles wide.
- The sorted-QR accuracy is set by the reciprocal square root (about 2^-13.7). On nearly
  rank-deficient channels the weak layers' q and r are mostly rounding, although the LLRs stay
  finite (`doc/sqrd.rst`, Accuracy).
- A restart loses the new packet if the AGC settle time plus the plateau length exceeds about
  170 samples (`doc/sync.rst`).
- A slip request reaches `oui_ctl` 38 cycles before the descriptor that must carry it, at one
  sample every ten cycles. Added latency in `oui_cfo` or `oui_fft` would break it, and only the
  simulation assertion `a_slip_carrier` checks it.
- The FFT meets 44 dB SQNR only for input of at least 33 LSB rms (-36 dBFS).
- The QR store and the per-stream error energy are not compared at the top level, because they
  have no top-level net. The QR words were compared with an independent integer model in
  `test-unit-sqrd`.
- The reference model does not model tone-buffer drops, because they depend on cycle timing.
  The testbench matches drops from the design's drop pulse and checks their count.
- Mutant rows 10, 24 and 27 (all in `oui_ctl`) are not joined to `make mutants`: with each of
  them the control unit testbench ran for minutes without finishing and without its cycle
  watchdog firing, so the run ended on the wall clock, which is no kill. The cause in the
  testbench is not found yet.
- The two waived mutants (20 and 28) are equivalent by reasoning only, not proved with eqy.
- `rtl/sqrd/oui_sqrd_step.sv` holds about 650 lines, past the 600-line guide.
- The four antennas share one NCO phase, because they share one local oscillator, where the
  requirements name a per-antenna NCO.
