#!/usr/bin/env python3
"""Synchronizer unit tests."""

import math
import os
import subprocess
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import preamble  # noqa: E402

FS = 40e6
NCO_TURN = 1 << 24
TONE_HZ = 312.5e3
DET_LATENCY = 20
FINE_LATENCY = 41
DECIDE_LATENCY = 30
FINE_EVENT_LATENCY = FINE_LATENCY - 1
COARSE_LOAD = 68
FINE_LAND = 264
HEADER_TAGS = 16
HEADER_LENGTH = 4095

failures = []
MODEL_LIB = None


def check(ok, what):
    print(("PASS " if ok else "FAIL ") + what, flush=True)
    if not ok:
        failures.append(what)


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# models of the shared arithmetic

def cordic_model(re, im, in_w=24, angle_w=16, iters=14):
    z_w = angle_w + 2
    table = [int(math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** z_w + 0.5)) for i in range(iters)]
    if re < 0:
        x, y, z = -re * 4, -im * 4, -(1 << (z_w - 1))
    else:
        x, y, z = re * 4, im * 4, 0
    for i in range(iters):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + table[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - table[i]
    return sext((z + 2) >> 2, angle_w), x >> 2


SINE = [int(math.floor(32767 * math.sin(math.pi * k / 2048) + 0.5)) for k in range(1025)]


def sincos_model(phase, phase_w):
    drop = phase_w - 12
    u = ((phase + (1 << (drop - 1))) >> drop) & 0xFFF if drop > 0 else phase & 0xFFF
    q, k = u >> 10, u & 1023
    table = {0: (SINE[1024 - k], SINE[k]), 1: (-SINE[k], SINE[1024 - k]),
             2: (-SINE[1024 - k], -SINE[k]), 3: (SINE[k], -SINE[1024 - k])}
    return table[q]


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


# library test

def test_lib(build):
    print("== library: oui_cordic and oui_sincos", flush=True)

    # draw random and corner inputs
    rng = np.random.default_rng(11)
    rows = []
    for n in range(3000):
        shift = int(rng.integers(0, 24))
        re = int(rng.integers(-(1 << 23), 1 << 23)) >> shift
        im = int(rng.integers(-(1 << 23), 1 << 23)) >> shift
        rows.append((re, im, int(rng.integers(0, 1 << 16))))
    rows += [(-(1 << 23), -(1 << 23), 0), ((1 << 23) - 1, -(1 << 23), 0xFFFF), (0, 0, 0x8000),
             (-1, 0, 0x4000), (0, -(1 << 23), 0x3FF8), (-(1 << 23), 0, 0xC008), (6219, 5774, 0x2000)]

    # run the harness and read its log
    stim = os.path.join(build, "lib_stim.txt")
    log = os.path.join(build, "lib_log.txt")
    with open(stim, "w") as f:
        for r in rows:
            f.write("%d %d %d\n" % r)
    run(bench_command(build, "tb_lib", "lib", stim, log))
    in_cycles, angles, trig = [], [], []
    for line in open(log):
        t = line.split()
        if t[0] == "IN":
            in_cycles.append(int(t[1]))
        elif t[0] == "C":
            angles.append((int(t[1]), int(t[2]), int(t[3])))
        elif t[0] == "S":
            trig.append((int(t[1]), int(t[2]), int(t[3])))

    # check bit-exactness and latency
    check(len(angles) == len(rows) and len(trig) == len(rows), "library: one output per input")
    bad_c = sum(1 for r, a in zip(rows, angles) if (a[1], a[2]) != cordic_model(r[0], r[1]))
    bad_s = sum(1 for r, s in zip(rows, trig) if (s[1], s[2]) != sincos_model(r[2], 16))
    check(bad_c == 0, "cordic: %d inputs bit-exact against the documented algorithm (%d wrong)" % (len(rows), bad_c))
    check(bad_s == 0, "sincos: %d phases bit-exact against the documented table (%d wrong)" % (len(rows), bad_s))
    lat_c = {a[0] - c for a, c in zip(angles, in_cycles)}
    lat_s = {s[0] - c for s, c in zip(trig, in_cycles)}
    check(lat_c == {16}, "cordic: latency 16 cycles (%s)" % sorted(lat_c))
    check(lat_s == {4}, "sincos: latency 4 cycles (%s)" % sorted(lat_s))

    # check the angle against atan2
    worst = 0.0
    for r, a in zip(rows, angles):
        if math.hypot(r[0], r[1]) >= 2 ** 13:
            exact = math.atan2(r[1], r[0]) / (2 * math.pi) * 65536
            worst = max(worst, abs((a[1] - exact + 32768) % 65536 - 32768))
    check(worst <= 3.0, "cordic: angle within 3 LSB of atan2 for magnitudes of 2^13 or more (worst %.2f)" % worst)


# stimulus

class Stream:
    """Builds one stimulus script and remembers what the receiver should see."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.samples = []
        self.dropped = 0
        self.arms = []
        self.headers = []
        self.cfg(1, 1, 0x1800, 32)

    def cfg(self, enable, bw40, thr, plateau, ratio=3, settle=64):
        self.lines.append("C %d %d %d %d %d %d" % (enable, bw40, thr, plateau, ratio, settle))
        self.settings = dict(bw40=bw40, det_thr=thr, plateau=plateau, enable=enable, ratio=ratio,
                             settle=settle)

    def push(self, i_part, q_part, gap_max=10, long_gap=0.0, junk=0.0, gap_min=10):
        for n in range(len(i_part)):
            if junk and self.rng.random() < junk:
                self.lines.append("S 5 " + " ".join(["1234"] * 8))
                self.dropped += 1
                gap = 10 - 5 + int(self.rng.integers(0, 3))
            elif long_gap and self.rng.random() < long_gap:
                gap = int(self.rng.integers(11, 60))
            else:
                gap = int(self.rng.integers(gap_min, max(gap_min, gap_max) + 1))
            vals = []
            for a in range(4):
                vals += [int(i_part[n, a]), int(q_part[n, a])]
            self.lines.append("S %d " % gap + " ".join(str(v) for v in vals))
            self.samples.append(vals)

    def arm(self, with_strobe=False):
        """Arm in the cycle after the last strobe, or with the next strobe."""
        self.lines.append("a" if with_strobe else "A")
        self.arms.append(self.index())

    def header(self, accepted, streams):
        """Set i_hdr_accepted and i_hdr_streams from the next set on."""
        self.lines.append("H %d %d" % (accepted, streams))
        self.headers.append((self.index(), accepted, streams))

    def trim(self, idx, freq):
        self.lines.append("T %d %d" % (idx, freq))

    def index(self):
        return len(self.samples)


def noise(rng, n, rms):
    i_part = np.clip(np.round(rng.normal(size=(n, 4)) * rms), -2048, 2047).astype(int)
    q_part = np.clip(np.round(rng.normal(size=(n, 4)) * rms), -2048, 2047).astype(int)
    return i_part, q_part


def bench_command(build, binary, name, stim, log):
    """Return the command of one run, its random initial state drawn from a seed fixed by its name."""
    seed = zlib.crc32(name.encode()) % 1000000 + 1
    print("  %s %s: initial state seed %d" % (binary, name, seed), flush=True)
    return [os.path.join(build, binary), "+verilator+rand+reset+2", "+verilator+seed+%d" % seed, stim, log]


def run(cmd):
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-2000:], result.stderr[-2000:])
        check(False, "simulation of %s (%s) exited with %d"
              % (os.path.basename(cmd[-2]), cmd[2], result.returncode))
        return False
    return True


# log parsing and the derotator model

def parse(log):
    ins, outs, events, trims = [], {}, [], []
    end = None
    for line in open(log):
        t = line.split()
        if t[0] == "I":
            ins.append({"cycle": int(t[1]), "idx": int(t[2]), "clip": int(t[3]), "clear": int(t[4]),
                        "load": int(t[5]), "fine": int(t[6]), "freq": int(t[7]),
                        "data": [int(v) for v in t[8:16]]})
        elif t[0] == "K":
            ins.append({"cycle": int(t[1]), "idx": int(t[2]), "clip": None, "clear": int(t[3]),
                        "load": int(t[4]), "fine": int(t[5]), "freq": int(t[6]), "data": None})
        elif t[0] == "O":
            outs.setdefault(int(t[2]), []).append((int(t[1]), [int(v) for v in t[3:11]]))
        elif t[0] == "TRIM":
            trims.append((int(t[1]), int(t[2]), int(t[3])))
        elif t[0] == "END":
            end = int(t[1])
        elif t[0] in ("RST", "RUN"):
            events.append((t[0], int(t[1]), []))
        else:
            events.append((t[0], int(t[1]), [int(v) for v in t[2:]]))
    return ins, outs, events, trims, end


def cfo_model(ins, trims):
    """Derotate the accepted samples as doc/cfo.rst states."""
    theta, freq = 0, 0
    fine = False
    pending = None
    trim_list = list(trims)
    expect = []
    for s in ins:
        # Take a trim only while the fine load since the last clear is in the NCO. A trim in the
        # cycle of a sample sees the flag after that sample's clear or load.
        while trim_list and trim_list[0][0] < s["cycle"]:
            trim = trim_list.pop(0)
            if fine:
                pending = trim
        if s["clear"]:
            freq, theta, pending = 0, 0, None
            fine = False
        else:
            if s["load"]:
                freq = s["freq"]
                fine = fine or bool(s["fine"])
            if pending is not None and ((s["idx"] - pending[1]) & 0xFFFF) < 0x8000:
                freq = sext(freq + pending[2], 24)
                pending = None
            theta = (theta + freq) & 0xFFFFFF
        cs, sn = sincos_model(theta, 24)
        out = []
        for a in range(4):
            xr, xi = s["data"][2 * a], s["data"][2 * a + 1]
            out += [sat(rnd(xr * cs + xi * sn, 15), 12), sat(rnd(xi * cs - xr * sn, 15), 12)]
        expect.append(out)
    return expect


def check_stream(name, stream, ins, outs, trims):
    """Check the input stage and the derotator on every sample of a run."""
    # check the accepted sets and their clip flags
    check(len(ins) == len(stream.samples), "%s: %d of %d sets accepted" % (name, len(ins), len(stream.samples)))
    idx_ok = all(s["idx"] == (k & 0xFFFF) for k, s in enumerate(ins))
    data_ok = all(s["data"] == stream.samples[k] for k, s in enumerate(ins))
    check(idx_ok and data_ok, "%s: indices count accepted sets and data passes unchanged" % name)
    clip_expect = [int(any(v in (-2048, 2047) for v in vals)) for vals in stream.samples]
    check([s["clip"] for s in ins] == clip_expect,
          "%s: clip flag on %d clipped sets" % (name, sum(clip_expect)))

    # check the derotator output of every set
    expect = cfo_model(ins, trims)
    wrong = 0
    late = 0
    for k, s in enumerate(ins):
        got = outs.get(s["idx"], [])
        match = [g for g in got if g[0] - s["cycle"] == 12]
        if not match:
            late += 1
        elif match[0][1] != expect[k]:
            wrong += 1
    check(late == 0 and wrong == 0,
          "%s: %d derotated sets bit-exact against the NCO model, 12 cycles after the input (%d wrong, %d missing)"
          % (name, len(ins), wrong, late))


# packet scenarios

def simulate(build, name, stream):
    stim = os.path.join(build, name + "_stim.txt")
    log = os.path.join(build, name + "_log.txt")
    with open(stim, "w") as f:
        f.write("\n".join(stream.lines) + "\n")
    if not run(bench_command(build, "tb_sync", name, stim, log)):
        return None
    return parse(log)


def packet_checks(name, ins, events, truth, tol_p0, tol_coarse, tol_fine):
    cycle_of = {}
    for s in ins:
        cycle_of.setdefault(s["idx"], s["cycle"])
    idx_at = {s["cycle"]: s["idx"] for s in ins}
    dets = [e for e in events if e[0] == "DET"]
    tims = [e for e in events if e[0] == "TIM"]
    fines = [e for e in events if e[0] == "FINE"]
    fails = [e for e in events if e[0] == "FAIL"]

    # check the events and their decisions
    check(len(dets) == 1 and not fails, "%s: one detection and no false alarm (%d, %d)" % (name, len(dets), len(fails)))
    if not dets or not tims or not fines:
        check(False, "%s: detection, timing and fine CFO events all present" % name)
        return
    n_d = idx_at.get(dets[0][1] - DET_LATENCY)
    check(n_d is not None and n_d < truth["p0"] - 132,
          "%s: detection at sample %s, %d cycles after its o_in_valid, ahead of the LTF" % (name, n_d, DET_LATENCY))
    p0 = tims[0][2][0]
    check(abs(p0 - truth["p0"]) <= tol_p0, "%s: p0 %d against true %d (tolerance %d)" % (name, p0, truth["p0"], tol_p0))
    coarse = tims[0][2][1]
    coarse_hz = coarse * FS / NCO_TURN
    check(abs(coarse_hz - truth["cfo"]) <= tol_coarse,
          "%s: coarse CFO %.0f Hz against true %.0f Hz (tolerance %.0f Hz)" % (name, coarse_hz, truth["cfo"], tol_coarse))
    fine_freq, fine_angle = fines[0][2]
    total_hz = (coarse + fine_freq) * FS / NCO_TURN
    check(abs(total_hz - truth["cfo"]) <= tol_fine,
          "%s: fine CFO %.0f Hz against true %.0f Hz, residual %.0f Hz (tolerance %.0f Hz)"
          % (name, total_hz, truth["cfo"], total_hz - truth["cfo"], tol_fine))
    check(fine_freq == 2 * fine_angle, "%s: fine increment is twice the fine angle" % name)

    # check the NCO loads, the fine latency and the gain lock
    loads = [s for s in ins if s["load"]]
    expect_loads = [(n_d + COARSE_LOAD, coarse), (p0 + FINE_LAND, sext(coarse + fine_freq, 24))]
    check([(s["idx"], s["freq"]) for s in loads[:2]] == expect_loads,
          "%s: coarse load at n_d + 68 and fine load at p0 + 264 (%s)"
          % (name, [(s["idx"], s["freq"]) for s in loads[:2]]))
    strobe = cycle_of.get(p0 + 255, 0) - 1
    check(fines[0][1] - strobe == FINE_LATENCY,
          "%s: fine CFO %d cycles after the strobe of p0 + 255 (stated %d)" % (name, fines[0][1] - strobe, FINE_LATENCY))
    locks = [e for e in events if e[0] == "LOCK"]
    check(locks and locks[0][2][0] == 1 and locks[0][1] == dets[0][1], "%s: gain lock rises with the detection" % name)


def rtl_events(ins, events, unwrap=False):
    """Map every RTL event to its decision sample with the documented latencies.

    With unwrap, sample indices count every set since the start of the run instead
    of wrapping at 2^16, which needs a run without reset and with every set logged."""
    idx_at = {s["cycle"]: (k if unwrap else s["idx"]) for k, s in enumerate(ins)}
    latency = {"DET": DET_LATENCY, "TIM": DECIDE_LATENCY, "FAIL": DECIDE_LATENCY,
               "FINE": FINE_EVENT_LATENCY, "RESTART": 0}
    got = []
    for kind, cycle, values in events:
        if kind not in latency:
            continue
        idx = idx_at.get(cycle - latency[kind])
        if kind == "DET":
            got.append(("DET", idx, values[0]))
        elif kind == "TIM":
            p0 = values[0]
            if unwrap and idx is not None:
                p0 = idx + 1 - ((idx + 1 - p0) & 0xFFFF)
            got.append(("TIM", idx, (p0, values[1])))
        elif kind == "FINE":
            got.append(("FINE", idx, tuple(values)))
        else:
            got.append((kind, idx, 0))
    return sorted(got, key=lambda e: (-1 if e[1] is None else e[1], e[0]))


def model_check(name, stream, bw40, ins, events, unwrap=False, **settings):
    """Compare events, NCO clears and loads with the document model, bit for bit.

    With unwrap, samples are counted from the start of the run as in rtl_events."""
    import sync_model
    config = dict(stream.settings)
    config.update(settings)
    config.pop("bw40", None)
    expect, clears, loads = sync_model.run(stream.samples, bw40, arms=stream.arms,
                                           headers=stream.headers, **config)
    want = []
    coarse = 0
    for kind, idx, value in expect:
        if kind == "COARSE":
            coarse = value
        elif kind == "TIM":
            want.append((kind, idx, (value, coarse)))
        else:
            want.append((kind, idx, value))
    want.sort(key=lambda e: (e[1], e[0]))
    got = rtl_events(ins, events, unwrap)
    if got != want:
        print("  model %s\n  rtl   %s" % (want, got))
    check(got == want, "%s: %d events bit-exact against the model of doc/sync.rst (sample and value)"
          % (name, len(want)))
    place = [k if unwrap else s["idx"] for k, s in enumerate(ins)]
    got_clears = [place[k] for k, s in enumerate(ins) if s["clear"]]
    got_loads = [(place[k], s["freq"], s["fine"]) for k, s in enumerate(ins) if s["load"]]
    if got_clears != clears or got_loads != loads:
        print("  model clears %s loads %s\n  rtl   clears %s loads %s" % (clears, loads, got_clears, got_loads))
    check(got_clears == clears and got_loads == loads,
          "%s: %d NCO clears and %d loads on the samples and with the values and fine flags of the model"
          % (name, len(clears), len(loads)))

    # o_info.coarse_freq changes only in the cycle of a coarse load of the model
    cycle_of = {}
    for k, s in enumerate(ins):
        cycle_of.setdefault(place[k], s["cycle"])
    want_info, last = [], 0
    for kind, idx, value in expect:
        if kind == "COARSE" and value != last:
            want_info.append((cycle_of.get(idx if unwrap else idx & 0xFFFF), value))
            last = value
    resets = [e[1] for e in events if e[0] == "RST"]
    got_info = [(e[1], e[2][0]) for e in events if e[0] == "CINFO" and (not resets or e[1] < resets[0])]
    if got_info != want_info:
        print("  model o_info.coarse_freq %s\n  rtl   %s" % (want_info, got_info))
    check(got_info == want_info, "%s: o_info.coarse_freq updated %d times, in the cycles of the model's coarse loads"
          % (name, len(want_info)))
    return expect


def c_model_sync(samples, bw40, det_thr, plateau, enable, ratio, settle, headers=()):
    """Detections, coarse loads, false alarms and restarts of the C model, by sample.

    Every header raised in headers is returned to the model's oui_ctl before the set that first
    sees it, for the packet detected last. The model's oui_ctl drops it at the end of that packet."""
    import ctypes
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model", "py"))
    import oui_cmodel
    lib = ctypes.CDLL(os.path.abspath(MODEL_LIB))
    lib.oui_rx_new.restype = ctypes.c_void_p
    lib.oui_rx_new.argtypes = [ctypes.c_int, ctypes.c_int]
    lib.oui_rx_free.argtypes = [ctypes.c_void_p]
    lib.oui_cfg_default.argtypes = [ctypes.POINTER(oui_cmodel.Cfg)]
    lib.oui_rx_cfg.argtypes = [ctypes.c_void_p, ctypes.POINTER(oui_cmodel.Cfg)]
    lib.oui_rx_push.argtypes = [ctypes.c_void_p, ctypes.POINTER(ctypes.c_uint32)]
    lib.oui_rx_num_recs.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.oui_rx_num_recs.restype = ctypes.c_long
    lib.oui_rx_rec.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_long, ctypes.POINTER(oui_cmodel.Rec)]
    lib.oui_rx_hdr.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * 5
    lib.oui_rx_det_edge.argtypes = [ctypes.c_void_p, ctypes.c_int]

    # configure a default build like the unit harness
    cfg = oui_cmodel.Cfg()
    lib.oui_cfg_default(ctypes.byref(cfg))
    cfg.enable, cfg.bw40, cfg.det_thr, cfg.plateau_len = enable, bw40, det_thr, plateau
    cfg.restart_ratio, cfg.agc_settle = ratio, settle
    rx = lib.oui_rx_new(4, 1)
    lib.oui_rx_cfg(rx, ctypes.byref(cfg))

    # push every set as 12-bit I and Q words
    word = (ctypes.c_uint32 * 4)()
    raised = {n: streams for n, accepted, streams in headers if accepted}
    for n, values in enumerate(samples):
        # return an accepted header for the packet detected last, with the longest length
        if n in raised:
            tag = (lib.oui_rx_num_recs(rx, oui_cmodel.REC["DET"]) - 1) % HEADER_TAGS
            result = lib.oui_rx_hdr(rx, tag, 1, raised[n] + 1, 0, HEADER_LENGTH)
            check(result == 0, "C model: header of tag %d accepted before set %d (result %d)" % (tag, n, result))
        for a in range(4):
            word[a] = ((values[2 * a] & 0xFFF) << 12) | (values[2 * a + 1] & 0xFFF)
        detections = lib.oui_rx_num_recs(rx, oui_cmodel.REC["DET"])
        lib.oui_rx_push(rx, word)

        # report o_det_valid, so that the model's oui_ctl copies the packet context
        if lib.oui_rx_num_recs(rx, oui_cmodel.REC["DET"]) > detections:
            lib.oui_rx_det_edge(rx, n)

    # collect the sync records with the coarse_freq they leave
    events = []
    rec = oui_cmodel.Rec()
    for kind in ("DET", "COARSE", "FAIL", "RESTART"):
        for i in range(lib.oui_rx_num_recs(rx, oui_cmodel.REC[kind])):
            lib.oui_rx_rec(rx, oui_cmodel.REC[kind], i, ctypes.byref(rec))
            events.append((kind, rec.smp, rec.v[2] if kind == "COARSE" else 0))
    lib.oui_rx_free(rx)
    return sorted(events, key=lambda e: (e[1], e[0]))


def c_model_check(name, stream, bw40, expect, whole=False):
    """Compare the first packet's sync events of the C model with those of the document model, or
    those of the whole run with whole."""
    config = dict(stream.settings)
    config.pop("bw40", None)
    got = c_model_sync(stream.samples, bw40, headers=stream.headers, **config)
    ends = [e[1] for e in expect if e[0] in ("FAIL", "RESTART")]
    last = ends[0] if ends and not whole else None
    want = [(e[0], e[1], e[2] if e[0] == "COARSE" else 0) for e in expect
            if e[0] in ("DET", "COARSE", "FAIL", "RESTART") and (last is None or e[1] <= last)]
    got = [e for e in got if last is None or e[1] <= last]
    if got != want:
        print("  python %s\n  c      %s" % (want, got))
    check((whole or last is not None) and got == want,
          "%s: the C model's detection, coarse load and end of the %s match the document model (%d events)"
          % (name, "run" if whole else "first packet", len(want)))


def scenario_packet(build, name, seed, bw40, snr, cfo, taps, tol_p0, tol_coarse, tol_fine,
                    gap_max=10, long_gap=0.0, junk=0.0, rms=400.0, trim=False, late_trim=False):
    print("== %s: %s MHz, %d dB, %+.0f Hz, %d taps" % (name, "40" if bw40 else "20", snr, cfo, taps), flush=True)

    # build the packet with its trims and an arm
    rng = np.random.default_rng(seed)
    stream = Stream(rng)
    stream.cfg(1, bw40, 0x1800, 32)
    lead = int(rng.integers(150, 600))
    i_part, q_part, p0 = preamble.receive(bw40, snr, cfo, lead, 400, rng, rms=rms, taps=taps)
    stream.push(i_part[:p0 + 300], q_part[:p0 + 300], gap_max, long_gap, junk)
    if trim:
        stream.trim(p0 + 320, int(rng.integers(-5000, 5000)))
    if late_trim:
        stream.trim(p0 + 290, int(rng.integers(-5000, 5000)))
    stream.push(i_part[p0 + 300:], q_part[p0 + 300:], gap_max, long_gap, junk)
    stream.arm()
    arm_at = stream.index()
    tail_i, tail_q = noise(rng, 500, 16.0)
    stream.push(tail_i, tail_q, gap_max)

    # run and check the stream, the packet and the model
    result = simulate(build, name, stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result
    check_stream(name, stream, ins, outs, trims)
    errs = [e for e in events if e[0] == "ERR"]
    check(len(errs) == stream.dropped, "%s: %d close strobes dropped and flagged" % (name, stream.dropped))
    packet_checks(name, ins, events, {"p0": p0, "cfo": cfo}, tol_p0, tol_coarse, tol_fine)
    model_check(name, stream, bw40, ins, events)

    # check the arm releases the lock and nothing is detected after it
    locks = [e for e in events if e[0] == "LOCK"]
    check(len(locks) == 2 and locks[1][2][0] == 0, "%s: gain lock released by the arm" % name)
    arm_cycle = [s["cycle"] for s in ins if s["idx"] == arm_at]
    late_dets = [e for e in events if e[0] == "DET" and arm_cycle and e[1] > arm_cycle[0]]
    check(not late_dets, "%s: no detection on the packet's own tail into quiet noise after the arm" % name)


def scenario_noise(build):
    print("== noise only: 30,000 sets at the recommended threshold", flush=True)
    rng = np.random.default_rng(5)
    stream = Stream(rng)
    i_part, q_part = noise(rng, 30000, 150)
    stream.push(i_part, q_part, 12)
    result = simulate(build, "noise", stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result
    check_stream("noise", stream, ins, outs, trims)
    check(not [e for e in events if e[0] in ("DET", "LOCK")], "noise: no detection and no gain lock")


def scenario_disabled(build):
    print("== search disabled, then enabled between two packets", flush=True)
    rng = np.random.default_rng(61)
    stream = Stream(rng)
    stream.cfg(0, 1, 0x1800, 32)
    i1, q1, p1 = preamble.receive(1, 30, 50e3, 300, 300, rng)
    stream.push(i1, q1)
    stream.cfg(1, 1, 0x1800, 32)
    base = stream.index()
    i2, q2, p2 = preamble.receive(1, 30, -50e3, 300, 300, rng)
    stream.push(i2, q2)
    result = simulate(build, "disabled", stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result
    check_stream("disabled", stream, ins, outs, trims)
    names = [e[0] for e in events if e[0] in ("DET", "TIM", "FINE", "FAIL")]
    tims = [e for e in events if e[0] == "TIM"]
    check(names == ["DET", "TIM", "FINE"] and abs(tims[0][2][0] - (base + p2)) <= 1,
          "disabled: only the packet after the enable is acquired (%s)" % names)


def scenario_rearm(build):
    print("== arm in the LTF, then a second packet", flush=True)
    rng = np.random.default_rng(21)
    stream = Stream(rng)
    i1, q1, p1 = preamble.receive(1, 20, 120e3, 300, 0, rng)
    stream.push(i1[:p1 + 40], q1[:p1 + 40])
    stream.arm()
    arm_idx = stream.index()
    stream.push(i1[p1 + 40:], q1[p1 + 40:])
    base = stream.index()
    i2, q2, p2 = preamble.receive(1, 20, -150e3, 400, 300, rng)
    stream.push(i2, q2)
    result = simulate(build, "rearm", stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result
    check_stream("rearm", stream, ins, outs, trims)
    names = [e[0] for e in events if e[0] in ("DET", "TIM", "FINE", "FAIL")]
    check(names == ["DET", "TIM", "DET", "TIM", "FINE"], "rearm: events %s" % names)
    clears = [s["idx"] for s in ins if s["clear"]]
    check(clears[:1] == [arm_idx], "rearm: NCO clear on the first set after the arm (%s, expected %d)"
          % (clears[:1], arm_idx))
    tims = [e for e in events if e[0] == "TIM"]
    if len(tims) == 2:
        check(abs(tims[0][2][0] - p1) <= 2 and abs(tims[1][2][0] - (base + p2)) <= 2,
              "rearm: p0 of both packets (%d, %d) against (%d, %d)" % (tims[0][2][0], tims[1][2][0], p1, base + p2))


def scenario_late(build):
    print("== late start: only the last 100 STF samples reach the receiver", flush=True)

    # start the stream 100 samples before the end of the STF
    rng = np.random.default_rng(31)
    stream = Stream(rng)
    lead_i, lead_q = noise(rng, 300, 0.5)
    stream.push(lead_i, lead_q)
    i_part, q_part, p0 = preamble.receive(1, 30, 80e3, 0, 300, rng)
    cut = p0 - 64 - 100
    stream.push(i_part[cut:], q_part[cut:])
    true_p0 = 300 + p0 - cut
    result = simulate(build, "late", stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result

    # check the detection ends as a false alarm
    check_stream("late", stream, ins, outs, trims)
    model_check("late", stream, 1, ins, events)
    tims = [e for e in events if e[0] == "TIM"]
    fails = [e for e in events if e[0] == "FAIL"]
    check(all(abs(t[2][0] - true_p0) <= 2 for t in tims), "late: no wrong p0 reported (%s)" % [t[2][0] for t in tims])
    dets = [e for e in events if e[0] == "DET"]
    names = [e[0] for e in events if e[0] in ("DET", "TIM", "FINE", "FAIL")]
    check(names == ["DET", "FAIL"], "late: detection ends as a false alarm (%s)" % names)
    if names == ["DET", "FAIL"]:
        idx_at = {s["cycle"]: s["idx"] for s in ins}
        n_d = idx_at.get(dets[0][1] - DET_LATENCY)
        before = [s["idx"] for s in ins if s["cycle"] < fails[0][1]]
        check(n_d is not None and before[-1] < n_d + 384,
              "late: false alarm for the late detection at %s, before the window closes" % n_d)
        locks = [e for e in events if e[0] == "LOCK"]
        check(locks[-1][2][0] == 0 and locks[-1][1] == fails[0][1], "late: gain lock falls with the false alarm")
        clears = [s for s in ins if s["clear"] and s["cycle"] > fails[0][1]]
        cycle_of = {s["idx"]: s["cycle"] for s in ins}
        decided = clears[0]["idx"] - 4 if clears else None
        check(decided is not None and fails[0][1] - cycle_of.get(decided, 0) == DECIDE_LATENCY,
              "late: NCO clear on sample %s, four after the decision sample, which was %d cycles before "
              "the false alarm" % (clears[0]["idx"] if clears else None, DECIDE_LATENCY))


def scenario_sweep(build):
    print("== CFO sweep: 12 packets, 15 dB, three taps, CFO across +/-50 ppm at 5.9 GHz", flush=True)
    rng = np.random.default_rng(41)
    residual = []
    for k in range(12):
        bw40 = k % 2
        cfo = float(rng.uniform(-295e3, 295e3))
        stream = Stream(rng)
        stream.cfg(1, bw40, 0x1800, 32)
        i_part, q_part, p0 = preamble.receive(bw40, 15, cfo, int(rng.integers(100, 500)), 300, rng, taps=3)
        stream.push(i_part, q_part, 12)
        result = simulate(build, "sweep%d" % k, stream)
        if result is None:
            continue
        ins, outs, events, trims, _ = result
        tims = [e for e in events if e[0] == "TIM"]
        fines = [e for e in events if e[0] == "FINE"]
        model_check("sweep%d" % k, stream, bw40, ins, events)
        ok = len(tims) == 1 and len(fines) == 1 and abs(tims[0][2][0] - p0) <= 3
        check(ok, "sweep%d: %s MHz, %+.0f Hz, timing found within 3 samples" % (k, "40" if bw40 else "20", cfo))
        if ok:
            total = (tims[0][2][1] + fines[0][2][0]) * FS / NCO_TURN
            residual.append(total - cfo)
    rms = math.sqrt(sum(r * r for r in residual) / max(1, len(residual)))
    check(len(residual) == 12 and rms <= 0.01 * TONE_HZ,
          "sweep: residual CFO %.0f Hz rms over %d packets (limit 1%% of the tone spacing, %.0f Hz)"
          % (rms, len(residual), 0.01 * TONE_HZ))


def scenario_reset(build):
    print("== reset in the LTF of one packet, a strobe in the first cycle after it, then a packet",
          flush=True)

    # cut a packet by a reset and strobe in the first cycle after it
    rng = np.random.default_rng(51)
    stream = Stream(rng)
    i1, q1, p1 = preamble.receive(1, 25, 90e3, 200, 0, rng)
    stream.push(i1[:p1 + 60], q1[:p1 + 60])
    stream.trim(p1 + 400, 777)
    stream.lines.append("R 3")
    i2, q2, p2 = preamble.receive(1, 25, -210e3, 300, 300, rng)
    first = stream.index()
    vals = []
    for a in range(4):
        vals += [int(i2[0, a]), int(q2[0, a])]
    stream.lines.append("S 1 " + " ".join(str(v) for v in vals))
    stream.samples.append(vals)
    stream.push(i2[1:], q2[1:])
    result = simulate(build, "reset", stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result

    # check the sets on both sides of the reset
    rst = [e[1] for e in events if e[0] == "RST"][0]
    run_at = [e[1] for e in events if e[0] == "RUN"][0]
    before = [s for s in ins if s["cycle"] < rst]
    after = [s for s in ins if s["cycle"] > run_at]
    check(len(before) == first and len(after) == len(stream.samples) - first,
          "reset: %d sets before the reset and %d after it accepted" % (len(before), len(after)))
    check(bool(after) and after[0]["idx"] == 0 and after[0]["cycle"] == run_at + 1,
          "reset: strobe in the first cycle after reset accepted as set 0")
    check(all(s["idx"] == k for k, s in enumerate(after)) and
          all(s["data"] == stream.samples[first + k] for k, s in enumerate(after)),
          "reset: indices restart at 0 and data passes unchanged")

    # check the derotator restart, the lock and the second packet
    expect = cfo_model(after, [])
    wrong = sum(1 for k, s in enumerate(after)
                if not [o for o in outs.get(s["idx"], []) if o[0] - s["cycle"] == 12 and o[1] == expect[k]])
    check(wrong == 0, "reset: derotator restarts from phase 0 and drops the pending trim (%d wrong)" % wrong)
    locks = [e for e in events if e[0] == "LOCK"]
    check(len(locks) >= 2 and locks[0][2][0] == 1 and locks[1][2][0] == 0 and rst <= locks[1][1] <= rst + 1,
          "reset: gain lock of the first packet falls with the reset")
    late = [e for e in events if e[1] > run_at]
    names = [e[0] for e in late if e[0] in ("DET", "TIM", "FINE", "FAIL")]
    check(names == ["DET", "TIM", "FINE"], "reset: second packet acquired after the reset (%s)" % names)
    tims = [e for e in late if e[0] == "TIM"]
    if tims:
        check(abs(tims[0][2][0] - p2) <= 1, "reset: p0 %d against true %d" % (tims[0][2][0], p2))


def main():
    """Usage: run_unit.py BUILD_DIR MODEL_LIB [JOBS], the folder of the tb_lib and tb_sync binaries,
    the shared C model library and the parallel runs of the statistics."""
    # Take expected values from the preamble generator or the models here, not from the RTL,
    # so that a fault in the RTL cannot hide in its own expected values.
    global MODEL_LIB
    build = sys.argv[1]
    MODEL_LIB = sys.argv[2]
    test_lib(build)

    # run the directed scenarios
    scenario_packet(build, "clean40", 1, 1, 30, 200e3, 1, 1, 10e3, 1.0e3)
    scenario_packet(build, "multipath40", 2, 1, 15, -290e3, 3, 3, 20e3, 3.125e3,
                    gap_max=13, long_gap=0.05, junk=0.01, trim=True)
    scenario_packet(build, "clean20", 3, 0, 20, 100e3, 1, 1, 15e3, 3.125e3, long_gap=0.02, late_trim=True)
    scenario_packet(build, "low_snr40", 4, 1, 6, -60e3, 1, 2, 40e3, 10e3)
    scenario_packet(build, "clipped40", 5, 1, 25, 30e3, 1, 1, 15e3, 3.125e3, rms=2600.0)
    scenario_packet(build, "negcfo20", 6, 0, 40, -290e3, 1, 1, 10e3, 1.0e3)
    scenario_packet(build, "multipath20", 7, 0, 30, -150e3, 3, 3, 15e3, 3.125e3)
    scenario_packet(build, "snr3_40", 8, 1, 3, 150e3, 1, 3, 60e3, 15e3)
    scenario_noise(build)
    scenario_disabled(build)
    scenario_rearm(build)
    scenario_late(build)
    scenario_reset(build)
    scenario_sweep(build)

    # run the cases and the statistics
    import cases
    import stats
    if len(sys.argv) > 3:
        stats.PARALLEL = int(sys.argv[3])
    cases.run_all(build)
    stats.detection(build, 120, 6)
    stats.residual_cfo(build, 60, 6)
    stats.false_alarms(build, 3000, 4)

    # report the failures
    print("== %d failure(s)" % len(failures))
    for f in failures:
        print("FAILED: " + f)
    print("RESULT " + ("FAIL" if failures else "PASS"))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    # let the case modules import this script as run_unit, so that every check counts here
    sys.modules["run_unit"] = sys.modules[__name__]
    main()
