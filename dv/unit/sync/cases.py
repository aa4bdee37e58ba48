"""Restart, CFO-limit, back-to-back and NCO trim cases of the synchronizer unit test."""

import numpy as np

import preamble
import run_unit as ru
import sync_model
from run_unit import check

FS = ru.FS
NCO_TURN = ru.NCO_TURN
SETTLE = 64
PLATEAU = 32

COVER = ((1, -1, 1, 1), (1, 1, -1, 1), (1, 1, 1, -1), (-1, 1, 1, 1))

HEADER_AT = 640
HEADER_LATE = 751

# restart and detection samples after the start of the stronger packet, by the part of the
# current packet whose test decided the restart, kept for the documentation
PARTS = ("before the span", "training span", "after the span")
restart_leads = {part: [] for part in PARTS}
detect_leads = {part: [] for part in PARTS}


def note_leads(where, events, second):
    """Keep the restart and the next detection of events, relative to the stronger packet's start."""
    restarts = [e[1] for e in events if e[0] == "RESTART"]
    if not restarts:
        return
    restart_leads[where].append(restarts[0] - sync_model.RESTART_DELAY - second["start"])
    dets = [e[1] for e in events if e[0] == "DET" and e[1] > restarts[0]]
    if dets:
        detect_leads[where].append(dets[0] - second["start"])


class Air:
    """Sum of packets and noise on four antennas, before the ADC."""

    def __init__(self, length, rng, noise_power):
        self.rng = rng
        self.rx = (rng.normal(size=(length, 4)) + 1j * rng.normal(size=(length, 4))) * np.sqrt(noise_power / 2)
        self.truth = []

    def add(self, bw40, start, cfo, gain_db, taps, n_data, fading=True, received=False):
        """Add a packet. With received, the channel is scaled so that this packet's own received
        power from p = 0 on, averaged over the antennas, is the nominal one."""
        tx = preamble.transmit(bw40, self.rng, n_data)
        end = min(len(self.rx), start + len(tx))
        rx = preamble.propagate(tx, cfo, self.rng, taps=taps, start=start, fading=fading)
        if received:
            rx /= np.sqrt(np.mean(np.abs(rx[384:]) ** 2))
        self.rx[start:end] += rx[: end - start] * 10 ** (gain_db / 20)
        self.truth.append({"bw40": bw40, "start": start, "p0": start + 384, "cfo": cfo, "end": start + len(tx),
                           "taps": taps})
        return self.truth[-1]

    def adc(self, rms, gain_step_at=None, step_db=0.0):
        """Quantize, with an optional gain step of the AGC from one sample on."""
        rx = self.rx.copy()
        if gain_step_at is not None:
            rx[gain_step_at:] *= 10 ** (step_db / 20)
        return preamble.quantize(rx, rms)

    def add_mimo(self, bw40, start, cfo, gain_db, streams, n_data, column0_db, taps=1, fading=True):
        """Add a packet of several streams whose transmit antenna 0 is column0_db weaker."""
        tx = mimo_packet(bw40, self.rng, streams, n_data)
        tx[0] *= 10 ** (column0_db / 20)
        end = min(len(self.rx), start + tx.shape[1])
        for t in range(streams):
            rx = preamble.propagate(tx[t], cfo, self.rng, taps=taps, start=start, fading=fading)
            self.rx[start:end] += rx[: end - start] * 10 ** (gain_db / 20)
        self.truth.append({"bw40": bw40, "start": start, "p0": start + 384, "cfo": cfo,
                           "end": start + tx.shape[1], "taps": taps})
        return self.truth[-1]


def mimo_packet(bw40, rng, streams, n_data):
    """Return one row per transmit antenna: the preamble and header from antenna 0, then the MIMO
    training under the cover and the data from every antenna, which share the power of one."""
    head = preamble.packet(bw40, rng)
    unit = np.sqrt(np.mean(np.abs(head[384:]) ** 2))
    long_symbol = preamble.long_symbol(bw40)
    n_ltf = 1 if streams == 1 else 2 if streams == 2 else 4
    tx = np.zeros((streams, len(head) + 160 * n_ltf + 144 * n_data), dtype=complex)
    tx[0, :len(head)] = head
    for t in range(streams):
        training = [COVER[t][k] * np.concatenate([long_symbol[-32:], long_symbol]) for k in range(n_ltf)]
        tx[t, len(head):] = np.concatenate(training + [preamble.data_symbols(bw40, rng, n_data)]) / np.sqrt(streams)
    return tx / unit


def power_run(stream, first, p_lo, p_hi, reference):
    """Longest run of samples of the first packet, from packet sample p_lo to p_hi, that pass ok
    and the power test of the model, which is the restart check without the periodicity and
    dominance tests."""
    x = np.array(stream.samples, dtype=np.int64)
    ok, _, _, sums = sync_model.detector(x, stream.settings["det_thr"])
    longest = count = 0
    for n in range(first + p_lo, min(first + p_hi, len(x))):
        count = count + 1 if ok[n] and (sums[n][2] >> stream.settings["ratio"]) > reference else 0
        longest = max(longest, count)
    return longest


def fill(stream, i_part, q_part, arms=(), strobe_arms=(), headers=()):
    """Push the sets, with arms that reach the given samples and header levels that they see."""
    levels = {n: (accepted, streams) for n, accepted, streams in headers}
    for n in range(len(i_part)):
        if n in arms:
            stream.arm()
        if n in strobe_arms:
            stream.arm(with_strobe=True)
        if n in levels:
            stream.header(*levels[n])
        stream.push(i_part[n:n + 1], q_part[n:n + 1])


def make_stream(rng, bw40, i_part, q_part, ratio=3, settle=SETTLE, arms=(), strobe_arms=(), plan=None,
                plateau=PLATEAU):
    """Build the stream. With plan ({timed packet: (packet sample, Nss - 1)}), raise the header
    inputs where the model times each planned packet, and drop them where it ends."""
    stream = ru.Stream(rng)
    stream.cfg(1, bw40, 0x1800, plateau, ratio, settle)
    if plan is not None:
        config = dict(stream.settings)
        config.pop("bw40")
        arm_at = list(arms) + list(strobe_arms)
        headers = []
        sync_model.run([[int(v) for pair in zip(i_part[n], q_part[n]) for v in pair] for n in range(len(i_part))],
                       bw40, arms=arm_at, plan=plan, headers=headers, **config)
        fill(stream, i_part, q_part, arms, strobe_arms, headers)
        return stream
    fill(stream, i_part, q_part, arms, strobe_arms)
    return stream


def model_events(stream, bw40, parts=None):
    config = dict(stream.settings)
    config.pop("bw40")
    events, _, _ = sync_model.run(stream.samples, bw40, arms=stream.arms, headers=stream.headers,
                                  parts=parts, **config)
    return events


def restart_part(stream, bw40):
    """Part of the packet whose test decided the model's first restart."""
    parts = []
    model_events(stream, bw40, parts)
    return parts[0][1] if parts else None


def acquired(name, events, truth, tol_p0=2, tol_hz=ru.TONE_HZ * 0.01):
    """Check that one packet of the truth was acquired, from the RTL events."""
    tims = [e for e in events if e[0] == "TIM" and abs(e[2][0] - truth["p0"]) <= tol_p0]
    check(len(tims) == 1, "%s: packet at sample %d acquired, p0 within %d of the truth (%s)"
          % (name, truth["start"], tol_p0, [e[2][0] for e in events if e[0] == "TIM"]))
    if not tims:
        return
    fines = [e for e in events if e[0] == "FINE" and e[1] == tims[0][2][0] + 255]
    check(len(fines) == 1, "%s: fine CFO of that packet present" % name)
    if fines:
        total = (tims[0][2][1] + fines[0][2][0]) * FS / NCO_TURN
        check(abs(total - truth["cfo"]) <= tol_hz, "%s: CFO %.0f Hz against true %.0f Hz, residual %.0f Hz "
              "(limit %.0f Hz)" % (name, total, truth["cfo"], total - truth["cfo"], tol_hz))


def run_case(build, name, stream, bw40):
    result = ru.simulate(build, name, stream)
    if result is None:
        return None
    ins, outs, events, trims, _ = result
    ru.check_stream(name, stream, ins, outs, trims)
    ru.model_check(name, stream, bw40, ins, events)
    return ins, ru.rtl_events(ins, events), [e for e in events if e[0] == "LOCK"]


def lock_checks(name, ins, got, locks, settle):
    """Gain lock rises with each detection, falls with the restart and stays low for the settle."""
    cycle_of = {s["idx"]: s["cycle"] for s in ins}
    restarts = [e for e in got if e[0] == "RESTART"]
    dets = [e for e in got if e[0] == "DET"]
    for r in restarts:
        fall = [c for c, v in ((l[1], l[2][0]) for l in locks) if v == 0 and c == cycle_of.get(r[1])]
        later = [e for e in dets if e[1] > r[1]]
        check(bool(fall), "%s: gain lock falls with o_restart_valid at sample %d" % (name, r[1]))
        check(not later or later[0][1] >= r[1] + max(settle, 1),
              "%s: no detection during the %d-sample settle (next at %s)"
              % (name, max(settle, 1), later[0][1] if later else None))
        rises = [c for c, v in ((l[1], l[2][0]) for l in locks) if v == 1 and c > cycle_of.get(r[1], 0)]
        first_rise = rises[0] if rises else None
        check(first_rise is None or not later or first_rise == cycle_of[later[0][1]] + ru.DET_LATENCY,
              "%s: gain lock rises again only with the new detection" % name)


def restart_preamble(build):
    print("== restart: packet 15 dB stronger in the LTF of a 40 MHz packet, clipped, AGC step in the settle",
          flush=True)
    rng = np.random.default_rng(71)
    air = Air(2600, rng, 0.01)
    first = air.add(1, 300, 80e3, 0.0, 1, 6)
    second = air.add(1, first["p0"] + 40, -120e3, 15.0, 3, 2)

    # find the restart sample on the stream without AGC action, then let the AGC step in the settle
    i_part, q_part = air.adc(600.0)
    probe = make_stream(rng, 1, i_part, q_part)
    ends = [e[1] for e in model_events(probe, 1) if e[0] == "RESTART"]
    check(len(ends) == 1, "restart_preamble: the model restarts once (%s)" % ends)
    if not ends:
        return
    i_part, q_part = air.adc(600.0, ends[0] + 16, -15.0)
    span = slice(second["start"], ends[0])
    clipped = int(np.sum(np.any((i_part[span] <= -2048) | (i_part[span] >= 2047) |
                                (q_part[span] <= -2048) | (q_part[span] >= 2047), axis=1)))
    check(clipped >= 0.1 * (ends[0] - second["start"]),
          "restart_preamble: %d of %d sets of the stronger packet clipped before the AGC step"
          % (clipped, ends[0] - second["start"]))
    stream = make_stream(rng, 1, i_part, q_part)
    result = run_case(build, "restart_preamble", stream, 1)
    if result is None:
        return
    ins, got, locks = result
    names = [e[0] for e in got if e[0] != "COARSE"]
    check(names == ["DET", "TIM", "RESTART", "DET", "TIM", "FINE"],
          "restart_preamble: timing of the first packet, no fine CFO for it, restart (%s)" % names)
    n_r = ends[0] - sync_model.RESTART_DELAY
    note_leads("before the span", got, second)
    check(got[0][1] < second["start"] < n_r, "restart_preamble: first detection at %d, restart decided at %d "
          "(%d samples after the stronger packet began)" % (got[0][1], n_r, n_r - second["start"]))
    lock_checks("restart_preamble", ins, got, locks, SETTLE)
    acquired("restart_preamble", got, second)


def restart_data(build):
    print("== restart: packet 15 dB stronger in the MTF of a 2-stream 40 MHz packet and in the data of a "
          "20 MHz packet, clipped throughout, header accepted at p = %d" % HEADER_AT, flush=True)
    for name, bw40, streams, place, part in (("restart_mtf", 1, 2, 720, "training span"),
                                             ("restart_data", 0, 1, 1400, "after the span")):
        rng = np.random.default_rng(72)
        air = Air(4200, rng, 10 ** -2.5)
        if streams > 1:
            first = air.add_mimo(bw40, 250, -200e3, 0.0, streams, 12, 0.0, taps=3)
        else:
            first = air.add(bw40, 250, -200e3, 0.0, 3, 12)
        second = air.add(bw40, first["p0"] + place, 150e3, 15.0, 1, 2)
        i_part, q_part = air.adc(250.0)
        stream = make_stream(rng, bw40, i_part, q_part, plan={0: (HEADER_AT, streams - 1)})

        # check the model decides the restart by the test of the part it was placed in
        parts = []
        expect = model_events(stream, bw40, parts)
        tims = [e[2] for e in expect if e[0] == "TIM"]
        ends = [e[1] for e in expect if e[0] == "RESTART"]
        p_r = ends[0] - sync_model.RESTART_DELAY - tims[0] if tims and ends else None
        check(p_r is not None and p_r >= sync_model.TRAIN_START and parts[0][1] == part,
              "%s: the model restarts at packet sample %s, %s (%s)"
              % (name, p_r, part, parts[0][1] if parts else None))
        ru.c_model_check(name, stream, bw40, expect)

        result = run_case(build, name, stream, bw40)
        if result is None:
            continue
        ins, got, locks = result
        names = [e[0] for e in got if e[0] != "COARSE"]
        want = ["DET", "TIM", "FINE", "RESTART", "DET", "TIM", "FINE"]
        check(names == want, "%s: stronger packet at p = %d, events %s" % (name, place, names))
        acquired(name + ": first", got, first)
        note_leads(part, got, second)
        acquired(name + ": second", got, second, tol_hz=3 * ru.TONE_HZ * 0.01)
        lock_checks(name, ins, got, locks, SETTLE)


def own_packet(rng, bw40, streams, n_data):
    """A packet of several streams whose transmit antenna 0 is 14 dB weak, alone on the air."""
    air = Air(1000 + 160 * 4 + 144 * n_data + 300, rng, 10 ** -3)
    first = air.add_mimo(bw40, 250, 120e3, 0.0, streams, n_data, -14.0, taps=2)
    i_part, q_part = air.adc(800.0)
    return first, i_part, q_part


def own_fields_kept(build, name, stream, bw40, first, start, end, plateau, fields):
    """Check that the power test alone would pre-empt the packet on its own fields, and that neither
    the design nor the model does."""
    expect = model_events(stream, bw40)
    dets = [e for e in expect if e[0] == "DET"]
    tims = [e[2] for e in expect if e[0] == "TIM"]
    longest = power_run(stream, tims[0], start, end, dets[0][2]) if dets and tims else 0
    check(longest >= plateau, "%s: ok and the power test hold on %d consecutive samples of %s in the "
          "model, plateau_len %d" % (name, longest, fields, plateau))
    ru.c_model_check(name, stream, bw40, expect, whole=True)

    result = run_case(build, name, stream, bw40)
    if result is None:
        return
    ins, got, locks = result
    names = [e[0] for e in got if e[0] != "COARSE"]
    check(names == ["DET", "TIM", "FINE"], "%s: the packet is not pre-empted (%s)" % (name, names))
    acquired(name, got, first)


def restart_own_mtf(build):
    print("== no restart on a packet's own MTF and data: 4 streams at 20 MHz, transmit antenna 0 14 dB "
          "weak", flush=True)
    rng = np.random.default_rng(81)
    first, i_part, q_part = own_packet(rng, 0, 4, 12)
    stream = make_stream(rng, 0, i_part, q_part, plan={0: (HEADER_AT, 3)})

    # check that only the tests of the MTF and the data keep the packet's own power step out
    own_fields_kept(build, "restart_own_mtf", stream, 0, first, sync_model.MTF_FIRST,
                    first["end"] - first["p0"], PLATEAU, "the packet's own MTF and data")


def restart_own_plateau(build):
    print("== no restart on a packet's own MTF at plateau_len 1 to 15: 4 streams at 20 MHz and 2 streams "
          "at 40 MHz, transmit antenna 0 14 dB weak", flush=True)
    for plateau in range(1, 16):
        name = "restart_own_plateau%d" % plateau
        bw40, streams = (0, 4) if plateau % 2 else (1, 2)
        rng = np.random.default_rng(90 + plateau)
        first, i_part, q_part = own_packet(rng, bw40, streams, 8)
        stream = make_stream(rng, bw40, i_part, q_part, plan={0: (HEADER_AT, streams - 1)}, plateau=plateau)

        # check the power test alone would pre-empt the packet in its MTF
        own_fields_kept(build, name, stream, bw40, first, sync_model.MTF_FIRST,
                        sync_model.train_end(streams - 1), plateau,
                        "the own MTF of %d streams at %s MHz" % (streams, "40" if bw40 else "20"))


def restart_echo(build):
    print("== no restart on a packet's own long training and header behind an echo of -3 dB at 32 samples, "
          "40 MHz, one stream", flush=True)
    # The echo cancels most of the short training, so the detection takes a low reference, while
    # the long training and header arrive about 12 dB stronger and pass ok and the power test. Only
    # the periodicity test holds the restart back there.
    rng = np.random.default_rng(0)
    air = Air(1600, rng, 10 ** -3)
    tx = preamble.transmit(1, rng, 2)
    echo = tx.copy()
    echo[32:] -= 0.7 * tx[:-32]
    start = 250
    rx = preamble.propagate(echo, 70e3, rng, start=start, fading=False)
    end = min(len(air.rx), start + len(rx))
    air.rx[start:end] += rx[: end - start] * 3
    first = {"start": start, "p0": start + 384, "cfo": 70e3, "end": start + len(tx)}
    i_part, q_part = air.adc(300.0)
    stream = make_stream(rng, 1, i_part, q_part, plan={0: (HEADER_AT, 0)})

    # check the count is met in the long training and header of the model
    own_fields_kept(build, "restart_echo", stream, 1, first, 0, sync_model.MTF_FIRST, PLATEAU,
                    "the packet's own long training and header")


def restart_settle(build):
    print("== restart in the data and in a one-stream MTF with agc_settle 120 and 136, then the new packet "
          "detected ahead of its LTF", flush=True)
    for where, bw40, place, seed, part in (("data", 0, 1400, 83, "after the span"),
                                           ("mtf1", 1, 600, 84, "before the span")):
        for settle in (120, 136):
            name = "restart_settle_%s_%d" % (where, settle)
            rng = np.random.default_rng(seed)
            air = Air(4200, rng, 10 ** -2.5)
            first = air.add(bw40, 250, -100e3, 0.0, 2, 14)
            second = air.add(bw40, first["p0"] + place, 170e3, 15.0, 1, 2)
            i_part, q_part = air.adc(250.0)
            stream = make_stream(rng, bw40, i_part, q_part, settle=settle, plan={0: (HEADER_AT, 0)})

            # check the model restarts by the periodicity test and leaves the STF the settle needs
            parts = []
            expect = model_events(stream, bw40, parts)
            ends = [e[1] for e in expect if e[0] == "RESTART"]
            check(bool(parts) and parts[0][1] == part,
                  "%s: the model restarts by the 3/8 test %s (%s)" % (name, part, parts))
            if not ends:
                continue
            n_r = ends[0] - sync_model.RESTART_DELAY
            margin = second["start"] + 252 - (n_r + settle + PLATEAU + 3)
            print("INFO %s: restart %d samples after the new STF, %d samples to spare in the settle rule"
                  % (name, n_r - second["start"], margin))
            ru.c_model_check(name, stream, bw40, expect)

            result = run_case(build, name, stream, bw40)
            if result is None:
                continue
            ins, got, locks = result
            names = [e[0] for e in got if e[0] != "COARSE"]
            check(names == ["DET", "TIM", "FINE", "RESTART", "DET", "TIM", "FINE"], "%s: events %s" % (name, names))
            dets = [e[1] for e in got if e[0] == "DET"]
            check(len(dets) == 2 and dets[1] <= second["p0"] - 132,
                  "%s: new packet detected at %s, at least 132 samples before its p0 %d"
                  % (name, dets[1] if len(dets) == 2 else None, second["p0"]))
            note_leads(part, got, second)
            acquired(name + ": second", got, second, tol_hz=3 * ru.TONE_HZ * 0.01)
            lock_checks(name, ins, got, locks, settle)


def restart_train(build):
    print("== training span from p = 704 to the header: restart decided on p = 703, before, on and after "
          "p = 896 in a 2-stream packet, on p = 1216 in a 4-stream packet, and on p = %d in a one-stream "
          "packet whose header is accepted there" % HEADER_LATE, flush=True)
    # Each stronger packet is placed from the model. The restart falls on the wanted packet sample
    # and is decided by the test of the wanted part. On the end cases the count is already met one
    # sample earlier without a run of 32, so only the end of the training span allows the restart.
    cases = (("restart_train_open", 2, HEADER_AT, 636, (703, 704), "before the span", False),
             ("restart_train_before", 2, HEADER_AT, 780, (860, 896), "training span", False),
             ("restart_train_end", 2, HEADER_AT, 824, (896, 897), "after the span", True),
             ("restart_train_after", 2, HEADER_AT, 858, (897, 930), "after the span", False),
             ("restart_train_end4", 4, HEADER_AT, 1145, (1216, 1217), "after the span", True),
             ("restart_train_late", 1, HEADER_LATE, 683, (751, 752), "after the span", True))
    for name, streams, header_at, guess, wanted, part, held in cases:
        found = None
        for place in [guess + (d + 1) // 2 * (1 if d % 2 else -1) for d in range(61)]:
            rng = np.random.default_rng(86)
            air = Air(3400, rng, 10 ** -2.5)
            if streams > 1:
                first = air.add_mimo(1, 250, 60e3, 0.0, streams, 10, 0.0, taps=2)
            else:
                first = air.add(1, 250, 60e3, 0.0, 2, 10)
            second = air.add(1, first["p0"] + place, -140e3, 15.0, 1, 2)
            i_part, q_part = air.adc(250.0)
            stream = make_stream(rng, 1, i_part, q_part, plan={0: (header_at, streams - 1)})
            parts = []
            expect = model_events(stream, 1, parts)
            dets = [e for e in expect if e[0] == "DET"]
            tims = [e[2] for e in expect if e[0] == "TIM"]
            if not (parts and tims and wanted[0] <= parts[0][0] - tims[0] < wanted[1] and parts[0][1] == part):
                continue
            if held:
                run, met = dominance_runs(stream, dets[0][1], dets[0][2])[parts[0][0] - 1]
                if not met or run >= sync_model.DOMINANT_RUN:
                    continue
            found = (stream, expect, first, second, parts[0][0] - tims[0])
            break
        check(found is not None, "%s: the model restarts %s on packet samples %d to %d%s"
              % (name, part, wanted[0], wanted[1] - 1,
                 ", with the count met and no run of 32 one sample earlier" if held else ""))
        if found is None:
            continue
        stream, expect, first, second, p_r = found
        raised = [at for at, accepted, _ in stream.headers if accepted]
        check(len(raised) == 1, "%s: header accepted on sample %s, packet sample %d"
              % (name, raised, header_at))
        print("INFO %s: stronger packet at p = %d, restart at p = %d" % (name, second["start"] - first["p0"], p_r))
        ru.c_model_check(name, stream, 1, expect)

        result = run_case(build, name, stream, 1)
        if result is None:
            continue
        ins, got, locks = result
        names = [e[0] for e in got if e[0] != "COARSE"]
        check(names == ["DET", "TIM", "FINE", "RESTART", "DET", "TIM", "FINE"], "%s: events %s" % (name, names))
        note_leads(part, got, second)
        acquired(name + ": second", got, second, tol_hz=3 * ru.TONE_HZ * 0.01)
        lock_checks(name, ins, got, locks, SETTLE)


def restart_run32(build):
    print("== restart decided by the 32nd dominant sample in the training span of a 2-stream packet, "
          "plateau_len 1", flush=True)
    # With plateau_len 1 the restart count is met long before the run, so the run alone places the
    # restart. The stronger packet starts inside the span, where the periodicity test cannot act.
    # The model must show a run of exactly 31 on the sample before, which a limit of 31 would take.
    found = None
    for place in range(760, 800, 4):
        rng = np.random.default_rng(87)
        air = Air(3400, rng, 10 ** -2.5)
        first = air.add_mimo(1, 250, -40e3, 0.0, 2, 10, 0.0, taps=2)
        second = air.add(1, first["p0"] + place, 90e3, 15.0, 1, 2)
        i_part, q_part = air.adc(250.0)
        stream = make_stream(rng, 1, i_part, q_part, plan={0: (HEADER_AT, 1)}, plateau=1)
        parts = []
        expect = model_events(stream, 1, parts)
        dets = [e for e in expect if e[0] == "DET"]
        runs = dominance_runs(stream, dets[0][1], dets[0][2]) if dets else {}
        n_r = parts[0][0] if parts else None
        if (n_r is not None and parts[0][1] == "training span" and runs.get(n_r) == (32, True) and
                runs.get(n_r - 1) == (31, True)):
            found = (stream, expect, second)
            break
    check(found is not None,
          "restart_run32: the model restarts in the training span where the run reaches 32, with a run of 31 "
          "and the count met on the sample before (restart at %s, runs %s and %s)"
          % (n_r, runs.get(n_r), runs.get(n_r - 1) if n_r else None))
    if found is None:
        return
    stream, expect, second = found
    print("INFO restart_run32: stronger packet at p = %d, restart decided on sample %d" % (place, n_r))
    ru.c_model_check("restart_run32", stream, 1, expect)

    result = run_case(build, "restart_run32", stream, 1)
    if result is None:
        return
    ins, got, locks = result
    names = [e[0] for e in got if e[0] != "COARSE"]
    check(names == ["DET", "TIM", "FINE", "RESTART", "DET", "TIM", "FINE"], "restart_run32: events %s" % names)
    note_leads("training span", got, second)
    acquired("restart_run32: second", got, second, tol_hz=3 * ru.TONE_HZ * 0.01)


def dominance_runs(stream, n_d, reference):
    """Dominance run and whether the restart count of plateau_len is met, for every sample after n_d."""
    x = np.array(stream.samples, dtype=np.int64)
    ok, _, dominant, sums = sync_model.detector(x, stream.settings["det_thr"])
    runs = {}
    count = run = 0
    for n in range(n_d + 1, len(x)):
        strong = ok[n] and (sums[n][2] >> stream.settings["ratio"]) > reference
        count = min(count + 1, 255) if strong else 0
        run = min(run + 1, sync_model.DOMINANT_RUN) if strong and dominant[n] else 0
        runs[n] = (run, count >= max(stream.settings["plateau"], 1))
    return runs


def restart_wrap(build):
    print("== restart judged with the 3/8 test 2^16 samples after the MTF of a 4-stream 40 MHz "
          "packet", flush=True)
    # The stronger packet starts 100 samples past the wrap of the packet sample, where p modulo
    # 2^16 lies before the training span again. A step whose STF matches the data power must fail
    # the periodicity test there, and a 15 dB step must pass it.
    wrap = 1 << 16
    place = wrap + 100
    start = 250
    second_length = 384 + 576 + 2 * 144
    length = start + 384 + place + second_length + 300
    n_data = (length - start - 384 - 576 - 4 * 160) // 144 + 1
    for name, step_db, restart in (("restart_wrap_weak", 0.0, False), ("restart_wrap_strong", 15.0, True)):
        rng = np.random.default_rng(78)
        air = Air(length, rng, 10 ** -3)
        first = air.add_mimo(1, start, 110e3, 0.0, 4, n_data, -14.0, fading=False)
        check(first["end"] >= length, "%s: the first packet lasts to the end of the run (%d of %d samples)"
              % (name, first["end"], length))

        # set the stronger packet's STF step_db above the first packet's data
        data = np.mean(np.abs(air.rx[first["p0"] + 1300:first["p0"] + 2600]) ** 2)
        stf_power = np.mean(np.abs(preamble.transmit(1, np.random.default_rng(0), 2)[:320]) ** 2)
        gain_db = 10 * np.log10(data / stf_power) + step_db
        second = air.add(1, first["p0"] + place, -160e3, gain_db, 1, 2, fading=False)
        i_part, q_part = air.adc(800.0)
        probe = make_stream(rng, 1, i_part, q_part, plan={0: (HEADER_AT, 3)})
        stream = ru.Stream(rng)
        stream.cfg(1, 1, 0x1800, PLATEAU, 3, SETTLE)
        bounds = [0] + [at for at, _, _ in probe.headers] + [len(i_part)]
        for k in range(len(bounds) - 1):
            if k:
                stream.header(*probe.headers[k - 1][1:])
            stream.push(i_part[bounds[k]:bounds[k + 1]], q_part[bounds[k]:bounds[k + 1]], gap_max=12)

        # check the model's outcome, and that a latch cleared by the wrap would restart
        parts = []
        expect = model_events(stream, 1, parts)
        dets = [e for e in expect if e[0] == "DET"]
        tims = [e[2] for e in expect if e[0] == "TIM"]
        ends = [e[1] for e in expect if e[0] == "RESTART"]
        p_r = ends[0] - sync_model.RESTART_DELAY - tims[0] if tims and ends else None
        if restart:
            check(p_r is not None and wrap <= p_r < wrap + sync_model.TRAIN_START and parts[0][1] == "after the span",
                  "%s: the model restarts at packet sample %s, %s modulo 2^16, by the 3/8 test"
                  % (name, p_r, None if p_r is None else p_r % wrap))
        else:
            longest = power_run(stream, tims[0], wrap, wrap + sync_model.TRAIN_START, dets[0][2]) \
                if dets and tims else 0
            check(p_r is None and longest >= PLATEAU,
                  "%s: the model does not restart, while ok and the power test hold on %d consecutive "
                  "samples before p = 704 modulo 2^16" % (name, longest))

        # run the whole stream against the model, counting samples past the wrap
        result = ru.simulate(build, name, stream)
        if result is None:
            continue
        ins, outs, raw, trims, _ = result
        ru.check_stream(name, stream, ins, outs, trims)
        ru.model_check(name, stream, 1, ins, raw, unwrap=True)
        got = ru.rtl_events(ins, raw, unwrap=True)
        names = [e[0] for e in got]
        want = ["DET", "TIM", "FINE"] + (["RESTART", "DET", "TIM", "FINE"] if restart else [])
        check(names == want, "%s: packet %+.1f dB over the data at p = %d, events %s"
              % (name, step_db, place, names))
        acquired(name + ": first", got, first)
        if not restart:
            continue
        note_leads(parts[0][1] if parts else "after the span", got, second)
        acquired(name + ": second", got, second, tol_hz=3 * ru.TONE_HZ * 0.01)
        counted = [dict(s, idx=k) for k, s in enumerate(ins)]
        lock_checks(name, counted, got, [e for e in raw if e[0] == "LOCK"], SETTLE)


def restart_ratio(build):
    print("== restart by the ratio: packet 4 dB stronger in the header, restart ratio 3 and then 1", flush=True)
    rng = np.random.default_rng(73)
    air = Air(3600, rng, 0.01)
    first = air.add(1, 200, 40e3, 0.0, 1, 10, fading=False)
    second = air.add(1, first["p0"] + 300, -60e3, 4.0, 1, 2, fading=False)
    i_part, q_part = air.adc(300.0)
    for ratio, settle, want in ((3, SETTLE, ["DET", "TIM", "FINE"]),
                                (1, 0, ["DET", "TIM", "FINE", "RESTART", "DET", "TIM", "FINE"])):
        name = "ratio%d" % ratio
        stream = make_stream(rng, 1, i_part, q_part, ratio=ratio, settle=settle, plan={0: (HEADER_AT, 0)})
        result = run_case(build, name, stream, 1)
        if result is None:
            continue
        ins, got, locks = result
        names = [e[0] for e in got if e[0] != "COARSE"]
        check(names == want, "%s: a 4 dB step %s the packet (%s)"
              % (name, "pre-empts" if "RESTART" in want else "does not pre-empt", names))
        acquired(name + ": first", got, first)
        if "RESTART" in want:
            # check the second packet is acquired over the header of the first, 4 dB below it
            acquired(name + ": second", got, second, tol_hz=3 * ru.TONE_HZ * 0.01)
            lock_checks(name, ins, got, locks, settle)


def restart_arm(build):
    print("== restart met by an arm: at the end sample, before it, and in the settle", flush=True)

    # find the restart sample of the model
    rng = np.random.default_rng(74)
    air = Air(2400, rng, 0.01)
    first = air.add(1, 300, -30e3, 0.0, 1, 4)
    second = air.add(1, first["start"] + 200, 250e3, 15.0, 1, 2)
    i_part, q_part = air.adc(200.0)
    probe = make_stream(rng, 1, i_part, q_part)
    expect = model_events(probe, 1)
    ends = [e[1] for e in expect if e[0] == "RESTART"]
    check(len(ends) == 1, "restart_arm: the model restarts once in the STF of the stronger packet (%s)" % ends)
    if not ends:
        return

    # arm around the end sample and check each outcome
    n_e = ends[0]
    note_leads("before the span", expect, second)
    cases = (("arm_with_end_strobe", (), (n_e,), False), ("arm_before_end", (n_e,), (), False),
             ("arm_before_decision", (n_e - 3,), (), False), ("arm_in_settle", (n_e + 1,), (), True))
    for name, arms, strobe_arms, restart in cases:
        stream = make_stream(rng, 1, i_part, q_part, arms=arms, strobe_arms=strobe_arms)
        result = run_case(build, name, stream, 1)
        if result is None:
            continue
        ins, got, locks = result
        names = [e[0] for e in got if e[0] != "COARSE"]
        want = ["DET", "RESTART", "DET", "TIM", "FINE"] if restart else ["DET", "DET", "TIM", "FINE"]
        check(names == want, "%s: events %s" % (name, names))
        clears = [s["idx"] for s in ins if s["clear"]]
        arm_at = (arms + strobe_arms)[0]
        check(arm_at in clears, "%s: NCO clear on sample %d reached by the arm" % (name, arm_at))
        if not restart:
            cycle_of = {s["idx"]: s["cycle"] for s in ins}
            falls = [l[1] for l in locks if l[2][0] == 0]
            arm_cycle = cycle_of[arm_at] - 1 if strobe_arms else cycle_of[arm_at - 1]
            check(falls and falls[0] == arm_cycle + 1, "%s: gain lock falls in the cycle after the arm" % name)
        else:
            lock_checks(name, ins, got, locks, SETTLE)
        acquired(name, got, second)


def restart_boundary(build):
    print("== restart decided next to a load: on the last fine CFO sample, one after it, three before the "
          "fine and the coarse loads", flush=True)
    cases = (("restart_fine_drop", "fine", 0, 80), ("restart_fine_flight", "fine", 1, 80),
             ("restart_fine_load", "fine", 6, 82), ("restart_coarse_load", "coarse", 65, 80))
    for name, anchor, lag, seed in cases:
        rng = np.random.default_rng(seed)
        noise = (rng.normal(size=(2600, 4)) + 1j * rng.normal(size=(2600, 4))) * np.sqrt(0.01 / 2)
        first_rx = preamble.propagate(preamble.transmit(1, rng, 6), 60e3, rng, start=300)
        second_tx = preamble.transmit(1, rng, 2)

        # place the stronger packet so that the restart lands lag samples after the anchor
        guess = (300 + 384 + 255 if anchor == "fine" else 300 + 68) + lag - 70
        ends, want_r, n_r = [], None, None
        for offset in [guess + d for d in (0, 1, -1, 2, -2, 3, -3, 4, -4, 5, -5, 6, -6, 7, -7, 8, -8)]:
            air = Air(2600, rng, 0.0)
            air.rx = noise.copy()
            air.rx[300:300 + len(first_rx)] += first_rx[: 2600 - 300]
            second_h = np.random.default_rng(seed + 100)
            rx = preamble.propagate(second_tx, -90e3, second_h, start=offset) * 10 ** 0.75
            air.rx[offset:offset + len(rx)] += rx[: 2600 - offset]
            i_part, q_part = air.adc(400.0)
            stream = make_stream(rng, 1, i_part, q_part)
            events = model_events(stream, 1)
            ends = [e[1] for e in events if e[0] == "RESTART"]
            tims = [e[2] for e in events if e[0] == "TIM"]
            dets = [e[1] for e in events if e[0] == "DET"]
            if anchor == "fine":
                want_r = tims[0] + 255 + lag if tims else None
            else:
                want_r = dets[0] + lag if dets else None
            if ends and want_r is not None:
                n_r = ends[0] - sync_model.RESTART_DELAY
                if n_r == want_r:
                    break
        check(bool(ends) and n_r == want_r, "%s: the model restarts %d samples after the %s anchor (%s)"
              % (name, lag, anchor, ends))

        # run the case and check the events and the load next to the restart
        if not ends or n_r != want_r:
            continue
        result = run_case(build, name, stream, 1)
        if result is None:
            continue
        ins, got, locks = result
        names = [e[0] for e in got]
        if anchor == "fine":
            want = ["DET", "TIM", "FINE", "RESTART"] if lag else ["DET", "TIM", "RESTART", "DET"]
            check(names[:4] == want, "%s: the fine CFO event of the pre-empted packet %s (%s)"
                  % (name, "comes before the restart" if lag else "is dropped", names))
            load_at = tims[0] + ru.FINE_LAND
        else:
            check(names[:2] == ["DET", "RESTART"], "%s: restart before any timing event (%s)" % (name, names))
            load_at = dets[0] + ru.COARSE_LOAD
        made = [s["idx"] for s in ins if s["load"] and s["idx"] == load_at]
        check(bool(made) == (load_at < ends[0]), "%s: %s load at sample %d %s, the restart ends the packet at %d"
              % (name, anchor, load_at, "made" if made else "not made", ends[0]))


def short_stf(bw40, stf_len, cfo, seed, strong_offset=None, strong_db=0.0):
    """A short training cut to its last stf_len samples, then the long training, header and data,
    and optionally a stronger packet strong_offset samples after its start."""
    rng = np.random.default_rng(seed)
    tx = np.concatenate([preamble.stf(bw40)[len(preamble.stf(bw40)) - stf_len:], preamble.ltf(bw40),
                         preamble.header(bw40, rng), preamble.data_symbols(bw40, rng, 2)])
    tx = tx / np.sqrt(np.mean(np.abs(tx[stf_len:]) ** 2))
    lead = 200
    air = Air(lead + len(tx) + (600 if strong_offset is not None else 300), rng, 0.001)
    air.rx[lead:lead + len(tx)] += preamble.propagate(tx, cfo, rng, start=lead)
    if strong_offset is not None:
        strong_rng = np.random.default_rng(seed + 500)
        start = lead + strong_offset
        rx = preamble.propagate(preamble.transmit(bw40, strong_rng, 2), -90e3, strong_rng, start=start)
        end = min(len(air.rx), start + len(rx))
        air.rx[start:end] += rx[: end - start] * 10 ** (strong_db / 20)
    return air.adc(400.0)


def false_alarm_load(build):
    print("== false alarm decided one to three samples before the coarse load, on it and after it, "
          "at three strobe spacings", flush=True)
    # The short training is cut so that the detection comes too late and the fine-timing hit
    # falls a chosen number of samples after it. The lead is taken from the model.
    cases = (("fa_load_minus1_20", 0, 67, 100e3, 0, 67), ("fa_load_minus1_40", 1, 63, 100e3, 0, 67),
             ("fa_load_minus2", 0, 61, 100e3, 0, 66), ("fa_load_minus3", 0, 60, -150e3, 2, 65),
             ("fa_load_on", 1, 64, -150e3, 0, 68), ("fa_load_after", 0, 67, -150e3, 0, 69))
    spacings = (("min", dict(gap_max=10)), ("jitter", dict(gap_max=19, junk=0.02)),
                ("slow", dict(gap_min=40, gap_max=40)))
    for name, bw40, stf_len, cfo, seed, lead in cases:
        i_part, q_part = short_stf(bw40, stf_len, cfo, seed)
        probe = make_stream(np.random.default_rng(seed), bw40, i_part, q_part)
        events = model_events(probe, bw40)
        ru.c_model_check(name, probe, bw40, events)
        dets = [e[1] for e in events if e[0] == "DET"]
        fails = [e[1] for e in events if e[0] == "FAIL"]
        got_lead = fails[0] - dets[0] if dets and fails else None
        check(len(dets) == 1 and len(fails) == 1 and got_lead == lead,
              "%s: the model's false alarm falls %s samples after the detection (wanted %d)"
              % (name, got_lead, lead))
        if got_lead != lead:
            continue
        load_made = lead >= ru.COARSE_LOAD
        for label, spacing in spacings:
            run_name = "%s_%s" % (name, label)
            stream = ru.Stream(np.random.default_rng(seed + 1000))
            stream.cfg(1, bw40, 0x1800, PLATEAU, 3, SETTLE)
            stream.push(i_part, q_part, **spacing)
            result = run_case(build, run_name, stream, bw40)
            if result is None:
                continue
            ins, got, locks = result
            load_at = dets[0] + ru.COARSE_LOAD
            made = [s["idx"] for s in ins if s["load"]]
            check(made == ([load_at] if load_made else []),
                  "%s: coarse load at n_d + 68 %s with the false alarm at n_d + %d (loads %s)"
                  % (run_name, "made" if load_made else "not made", lead, made))
            clears = [s["idx"] for s in ins if s["clear"]]
            check(fails[0] + sync_model.REARM_DELAY in clears,
                  "%s: NCO clear on sample n_f + 4 = %d" % (run_name, fails[0] + sync_model.REARM_DELAY))
            if label == "jitter":
                gaps = [b["cycle"] - a["cycle"] for a, b in zip(ins, ins[1:])]
                check(min(gaps) == 10 and max(gaps) > 10,
                      "%s: strobes %d to %d cycles apart" % (run_name, min(gaps), max(gaps)))


def false_alarm_restart(build):
    print("== restart after a first hit that dooms the packet, decided before, on and after n_d + 65",
          flush=True)
    # A packet 6 dB above the long training of a late-detected one, with restart ratio 0, is
    # placed so that the restart follows the first hit at n_d + 60. The model decides whether
    # the coarse load is made, and the RTL is compared with it in full.
    cases = (("fa_restart_before", 54, 61), ("fa_restart_release", 55, 65), ("fa_restart_late", 58, 67))
    spacings = (("min", dict(gap_max=10)), ("jitter", dict(gap_max=19, junk=0.02)),
                ("slow", dict(gap_min=40, gap_max=40)))
    bw40, stf_len, cfo, seed = 1, 63, 100e3, 0
    for name, offset, restart_lead in cases:
        i_part, q_part = short_stf(bw40, stf_len, cfo, seed, strong_offset=offset, strong_db=6.0)
        probe = make_stream(np.random.default_rng(seed), bw40, i_part, q_part, ratio=0)
        config = dict(probe.settings)
        config.pop("bw40")
        hits = []
        events, _, model_loads = sync_model.run(probe.samples, bw40, arms=probe.arms, hits=hits, **config)
        ru.c_model_check(name, probe, bw40, events)
        dets = [e[1] for e in events if e[0] == "DET"]
        ends = [e[1] for e in events if e[0] == "RESTART"]
        n_r = ends[0] - sync_model.RESTART_DELAY if ends else None
        first_hit = hits[0] if hits else None
        good = (bool(dets) and n_r == dets[0] + restart_lead and first_hit is not None and
                first_hit <= dets[0] + ru.COARSE_LOAD - 8 and first_hit < n_r)
        check(good, "%s: the model's first hit at n_d + %s and restart at n_d + %s (wanted at most 60 "
              "and %d)" % (name, first_hit - dets[0] if dets and hits else None,
                           n_r - dets[0] if dets and ends else None, restart_lead))
        if not good:
            continue
        load_at = dets[0] + ru.COARSE_LOAD
        want = any(load[0] == load_at for load in model_loads)
        print("INFO %s: the model %s the coarse load at n_d + 68 with the restart at n_d + %d"
              % (name, "makes" if want else "cancels", restart_lead))
        for label, spacing in spacings:
            run_name = "%s_%s" % (name, label)
            stream = ru.Stream(np.random.default_rng(seed + 1000))
            stream.cfg(1, bw40, 0x1800, PLATEAU, 0, SETTLE)
            stream.push(i_part, q_part, **spacing)
            result = ru.simulate(build, run_name, stream)
            if result is None:
                continue
            ins, outs, raw, trims, _ = result
            ru.check_stream(run_name, stream, ins, outs, trims)
            ru.model_check(run_name, stream, bw40, ins, raw)
            made = [s["idx"] for s in ins if s["load"] and s["idx"] == load_at]
            check(bool(made) == want, "%s: coarse load at n_d + 68 %s with the restart at n_d + %d"
                  % (run_name, "made" if want else "not made", restart_lead))


def cfo_limit(build):
    print("== CFO at the short-training ambiguity limit and beyond it", flush=True)
    rng = np.random.default_rng(75)
    for name, bw40, cfo, inside in (("cfo_plus600", 1, 600e3, True), ("cfo_minus600", 0, -600e3, True),
                                    ("cfo_plus700", 1, 700e3, False), ("cfo_minus700", 0, -700e3, False)):
        air = Air(1600, rng, 0.01)
        truth = air.add(bw40, 300, cfo, 0.0, 1, 2)
        i_part, q_part = air.adc(300.0)
        stream = make_stream(rng, bw40, i_part, q_part)
        result = run_case(build, name, stream, bw40)
        if result is None:
            continue
        ins, got, locks = result
        loads = [s for s in ins if s["load"]]
        coarse_hz = loads[0]["freq"] * FS / NCO_TURN if loads else None
        if inside:
            acquired(name, got, truth)
            continue
        alias = cfo - np.sign(cfo) * 1.25e6
        check(coarse_hz is not None and abs(coarse_hz - alias) < 15e3,
              "%s: coarse estimate %s Hz aliased by 1.25 MHz to about %.0f Hz"
              % (name, None if coarse_hz is None else "%.0f" % coarse_hz, alias))
        print("INFO %s: events %s, true p0 %d" % (name, got, truth["p0"]))
        tims = [e for e in got if e[0] == "TIM"]
        fines = [e for e in got if e[0] == "FINE"]
        if tims and fines:
            total = (tims[0][2][1] + fines[0][2][0]) * FS / NCO_TURN
            check(abs(total - alias) < 20e3, "%s: reported CFO %.0f Hz stays 1.25 MHz off" % (name, total))


def back_to_back(build):
    print("== back-to-back packets 16 us apart, arm at each last sample", flush=True)
    rng = np.random.default_rng(76)
    gap = 640
    n_data = 8
    bws = [1, 0, 1]
    starts = [250 + k * (384 + 320 + n_data * 144 + gap) for k in range(len(bws))]
    air = Air(starts[-1] + 384 + 320 + n_data * 144 + 100, rng, 10 ** -2.5)
    truths = [air.add(bw40, s, float(rng.uniform(-295e3, 295e3)), 0.0, 3, n_data) for bw40, s in zip(bws, starts)]
    i_part, q_part = air.adc(300.0)

    # arm after each last sample and switch the bandwidth for the next packet, as oui_ctl would
    stream = ru.Stream(rng)
    stream.cfg(1, bws[0], 0x1800, PLATEAU, 3, SETTLE)
    pos = 0
    for k, t in enumerate(truths):
        stream.push(i_part[pos:t["end"]], q_part[pos:t["end"]])
        stream.arm()
        pos = t["end"]
        if k + 1 < len(truths):
            stream.cfg(1, bws[k + 1], 0x1800, PLATEAU, 3, SETTLE)
    stream.push(i_part[pos:], q_part[pos:])
    result = ru.simulate(build, "back_to_back", stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result
    ru.check_stream("back_to_back", stream, ins, outs, trims)
    got = ru.rtl_events(ins, events)
    names = [e[0] for e in got]
    check(names == ["DET", "TIM", "FINE"] * 3, "back_to_back: three packets, no false alarm (%s)" % names)
    for k, t in enumerate(truths):
        acquired("back_to_back: packet %d (%s MHz, %d samples after the previous one)"
                 % (k, "40" if t["bw40"] else "20", gap), got, t, tol_p0=3, tol_hz=3 * ru.TONE_HZ * 0.01)

    # compare each packet with the model run from the arm before it, where every window has refilled
    for k, t in enumerate(truths):
        lo = 0 if k == 0 else truths[k - 1]["end"]
        part = ru.Stream(rng)
        part.cfg(1, t["bw40"], 0x1800, PLATEAU, 3, SETTLE)
        part.samples = stream.samples[lo:t["end"]]
        want = [(e[0], e[1] + lo, e[2] + lo if e[0] == "TIM" else e[2])
                for e in model_events(part, t["bw40"]) if e[0] != "COARSE"]
        have = [(e[0], e[1], e[2][0] if e[0] == "TIM" else e[2]) for e in got if lo <= (e[1] or 0) < t["end"]]
        check(have == want, "back_to_back: packet %d events bit-exact against the model from the arm on" % k)
        if have != want:
            print("  model %s\n  rtl   %s" % (want, have))


def trim_after_clear(build):
    print("== trims around a clear: with the clear, after it and with the next coarse load dropped, with the "
          "fine load kept", flush=True)
    rng = np.random.default_rng(77)
    air = Air(3400, rng, 10 ** -2.5)
    first = air.add(1, 250, 120e3, 0.0, 1, 4)
    second = air.add(1, first["end"] + 400, -180e3, 0.0, 1, 2)
    i_part, q_part = air.adc(300.0)

    # find the second packet's loads in the model, with the arm after the first packet
    arm_at = first["end"]
    probe = make_stream(rng, 1, i_part, q_part, arms=(arm_at,))
    config = dict(probe.settings)
    config.pop("bw40")
    _, clears, loads = sync_model.run(probe.samples, 1, arms=probe.arms, **config)
    later = [load for load in loads if load[0] > arm_at]
    check(arm_at in clears and len(later) == 2,
          "trim_after_clear: the model clears at the arm (%d) and loads twice after it (%s)" % (arm_at, later))
    if arm_at not in clears or len(later) != 2:
        return
    coarse_at, fine_at = later[0][0], later[1][0]

    # place one trim with the clear, one after it, one with the coarse load, one just before the
    # fine load and one with it
    plan = [(arm_at, arm_at + 3, "with the clear", 1, 0), (arm_at + 20, arm_at + 30, "after the clear", 0, 0),
            (coarse_at, coarse_at + 30, "with the coarse load", 0, 1),
            (fine_at - 1, fine_at + 10, "before the fine load", 0, 0),
            (fine_at, fine_at + 20, "with the fine load", 0, 1)]
    stream = ru.Stream(rng)
    stream.cfg(1, 1, 0x1800, PLATEAU, 3, SETTLE)
    pos = 0
    for sent, land, _, _, _ in plan:
        fill(stream, i_part[pos:sent + 1], q_part[pos:sent + 1], arms=(arm_at - pos,))
        stream.trim(land, 40000)
        pos = sent + 1
    fill(stream, i_part[pos:], q_part[pos:])
    check(stream.arms == [arm_at], "trim_after_clear: one arm, reaching sample %d (%s)" % (arm_at, stream.arms))
    result = ru.simulate(build, "trim_after_clear", stream)
    if result is None:
        return
    ins, outs, events, trims, _ = result
    ru.check_stream("trim_after_clear", stream, ins, outs, trims)
    ru.model_check("trim_after_clear", stream, 1, ins, events)

    # check each trim came in the valid cycle of its sample, next to the clear or load it tests
    set_of = {s["idx"]: s for s in ins}
    check(len(trims) == len(plan), "trim_after_clear: %d of %d trims given" % (len(trims), len(plan)))
    if len(trims) != len(plan):
        return
    for (sent, land, what, clear, load), trim in zip(plan, trims):
        s = set_of.get(sent)
        check(s is not None and trim[0] == s["cycle"] and (s["clear"], s["load"]) == (clear, load),
              "trim_after_clear: trim %s given in the valid cycle of sample %d (clear %s, load %s)"
              % (what, sent, s and s["clear"], s and s["load"]))

    # check the kept trim moves the phase, so that dropping it would show
    kept = cfo_changed(ins, [trims[-1]])
    check(kept > 0, "trim_after_clear: the trim kept with the fine load changes %d derotated sets" % kept)

    # check the trims dropped after the coarse load would show if that load were taken as fine
    as_fine = [dict(s, fine=s["load"]) for s in ins]
    for trim, (sent, _, what, _, _) in zip(trims, plan):
        if not coarse_at <= sent < fine_at:
            continue
        moved = cfo_changed(as_fine, [trim])
        check(moved > 0, "trim_after_clear: the trim %s, dropped, would change %d derotated sets if the "
              "coarse load were fine" % (what, moved))

    names = [e[0] for e in ru.rtl_events(ins, events)]
    check(names == ["DET", "TIM", "FINE", "DET", "TIM", "FINE"], "trim_after_clear: events %s" % names)


def wrap_stream(rng, first, second, pad, spacing=10):
    """The first packet, an arm after it, pad zero sets and the second packet, with strobes
    spacing cycles apart."""
    stream = ru.Stream(rng)
    stream.cfg(1, 1, 0x1800, PLATEAU, 3, SETTLE)
    stream.push(*first, gap_min=spacing, gap_max=spacing)
    stream.arm()
    stream.push(np.zeros((pad, 4), dtype=int), np.zeros((pad, 4), dtype=int), gap_min=spacing, gap_max=spacing)
    stream.push(*second, gap_min=spacing, gap_max=spacing)
    return stream


def fine_cfo_wrap(build):
    print("== fine CFO of a packet whose start falls 128 to 255 samples after the last p0, "
          "modulo 2^16", flush=True)
    # The fine-CFO chain still holds the set after the decision sample when the start loads
    # the new p0. The zero gap is sized from the model so that this set lies the wanted number
    # of samples after the first p0, modulo 2^16, where a placement against the old p0 would
    # fall in the window. With strobes 10 cycles apart the set leaves the chain in the cycle
    # of the start, and with 12 cycles apart two cycles after it.
    rng = np.random.default_rng(79)
    i1, q1, _ = preamble.receive(1, 25, 140e3, 300, 300, rng)
    i2, q2, _ = preamble.receive(1, 25, -170e3, 300, 300, rng)
    first, second = (i1, q1), (i2, q2)

    # find both decisions in the model with a short gap
    probe = wrap_stream(rng, first, second, 200)
    tims = [e for e in model_events(probe, 1) if e[0] == "TIM"]
    check(len(tims) == 2, "fcfo_wrap: the model times both packets (%s)" % tims)
    if len(tims) != 2:
        return
    in_flight = tims[1][1] + 1 - tims[0][2]

    for name, place, spacing in (("fcfo_wrap_inside", 190, 10), ("fcfo_wrap_last", 255, 12),
                                 ("fcfo_wrap_last_min", 255, 10)):
        pad = 200 + (place - in_flight) % (1 << 16)
        stream = wrap_stream(rng, first, second, pad, spacing)
        result = ru.simulate(build, name, stream)
        if result is None:
            continue
        ins, outs, raw, trims, _ = result

        # check the placement, then the whole run against the model
        ru.check_stream(name, stream, ins, outs, trims)
        expect = ru.model_check(name, stream, 1, ins, raw, unwrap=True)
        tims = [e for e in expect if e[0] == "TIM"]
        fines = [e for e in expect if e[0] == "FINE"]
        check(len(tims) == 2 and len(fines) == 2 and
              (tims[1][1] + 1 - tims[0][2]) % (1 << 16) == place and tims[1][1] + 1 - tims[0][2] > 1 << 16,
              "%s: the set in the chain at the second start lies %d samples after the first p0, "
              "modulo 2^16, past the wrap" % (name, place))
        if len(tims) != 2 or len(fines) != 2:
            continue

        # check the second fine CFO, its sample and its latency
        got = [e for e in ru.rtl_events(ins, raw, unwrap=True) if e[0] == "FINE"]
        p0 = tims[1][2]
        check(len(got) == 2 and got[1][1:] == fines[1][1:] and fines[1][1] == p0 + 255,
              "%s: second fine CFO at p0 + 255 = %d with increment %d and angle %d of the model (%s)"
              % (name, p0 + 255, fines[1][2][0], fines[1][2][1], got[1:] if got else None))
        fine_cycles = [e[1] for e in raw if e[0] == "FINE"]
        strobe = ins[p0 + 255]["cycle"] - 1 if p0 + 255 < len(ins) else 0
        latency = fine_cycles[1] - strobe if len(fine_cycles) == 2 else None
        check(latency == ru.FINE_LATENCY, "%s: second fine CFO %s cycles after the strobe of p0 + 255 "
              "(stated %d)" % (name, latency, ru.FINE_LATENCY))


def cfo_changed(ins, trims):
    """Count the sets whose derotation changes by the given trims."""
    with_trims = ru.cfo_model(ins, trims)
    without = ru.cfo_model(ins, [])
    return sum(1 for a, b in zip(with_trims, without) if a != b)


def run_all(build):
    restart_preamble(build)
    restart_data(build)
    restart_own_mtf(build)
    restart_own_plateau(build)
    restart_echo(build)
    restart_settle(build)
    restart_train(build)
    restart_run32(build)
    restart_wrap(build)
    restart_ratio(build)
    restart_arm(build)
    restart_boundary(build)
    false_alarm_load(build)
    false_alarm_restart(build)
    cfo_limit(build)
    back_to_back(build)
    trim_after_clear(build)
    fine_cfo_wrap(build)
    for where, leads in restart_leads.items():
        if leads:
            print("INFO restart %s: decided %d to %d samples after the stronger packet began (%d runs)"
                  % (where, min(leads), max(leads), len(leads)))
        if detect_leads[where]:
            print("INFO restart %s: stronger packet detected %d to %d samples after it began (%d runs)"
                  % (where, min(detect_leads[where]), max(detect_leads[where]), len(detect_leads[where])))
