"""Synchronizer and NCO sample model."""

import numpy as np

import run_unit as ru

LTF_TAPS = 64
COARSE_END = 64
COARSE_LOAD = 68
SEARCH_SPAN = 384
MIN_LEAD = 132
REARM_DELAY = 4
RESTART_DELAY = 4
FINE_LAND = 264
CANCEL_HIT = 60
RESTORE_RESTART = 65
MTF_FIRST = 576
MTF_SYMBOL = 160
TRAIN_START = MTF_FIRST + MTF_SYMBOL - 32
PERIODIC_THR = 0x6000
DOMINANT_THR = 0x8000
DOMINANT_RUN = 32


def sign_tables():
    """Return {bw40: (g_re, g_im)} from the long symbol of doc/interface.rst."""
    import preamble
    tables = {}
    for bw40 in (0, 1):
        tail = preamble.long_symbol(bw40)[128 - LTF_TAPS:]
        g_re = np.where(tail.real < -1e-9, -1, 1)
        g_im = np.where(tail.imag < -1e-9, -1, 1)
        tables[bw40] = (g_re, g_im)
    return tables


def clamp(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def shift(value, s):
    return value >> s if s >= 0 else value << -s


def detector(x, det_thr):
    """Return ok[n], the periodicity bit q[n], the dominance bit d[n] and (C.re, C.im, P) for
    every sample."""
    xr, xi = x[:, 0::2], x[:, 1::2]
    n_total = len(x)
    c_hist = []
    big_c_re = big_c_im = big_p = 0
    ok, periodic, dominant, sums = [], [], [], []
    for n in range(n_total):
        if n >= 32:
            dr, di = xr[n - 32], xi[n - 32]
        else:
            dr = di = np.zeros(4, dtype=np.int64)
        c_re = clamp(ru.rnd(int(np.sum(xr[n] * dr + xi[n] * di)), 10), 16)
        c_im = clamp(ru.rnd(int(np.sum(xi[n] * dr - xr[n] * di)), 10), 16)
        p = ru.rnd(int(np.sum(xr[n] ** 2 + xi[n] ** 2)), 10)
        old = (c_hist[n - 64] if n >= 64 else (0, 0, 0))
        big_c_re += c_re - old[0]
        big_c_im += c_im - old[1]
        big_p += p - old[2]
        c_hist.append((c_re, c_im, p))
        sums.append((big_c_re, big_c_im, big_p))
        big_pd = sums[n - 32][2] if n >= 32 else 0
        s = max(big_p, big_pd).bit_length() - 15
        pn = shift(big_p, s)
        pdn = shift(big_pd, s)
        cr = clamp(shift(big_c_re, s), 16)
        ci = clamp(shift(big_c_im, s), 16)
        square = cr * cr + ci * ci
        ok.append((square > det_thr * ((pn * pdn) >> 16)) and big_p >= 64 and big_pd >= 64)
        periodic.append(square > PERIODIC_THR * ((pn * pdn) >> 16))
        dominant.append(square > DOMINANT_THR * ((pn * pdn) >> 16))
    return ok, periodic, dominant, sums


def train_end(streams):
    """Packet sample that ends the training span of a packet with streams = Nss - 1."""
    if streams == 0:
        return 0
    return MTF_FIRST + MTF_SYMBOL * (2 if streams == 1 else 4)


def header_levels(changes, n_total):
    """Expand (sample, accepted, streams) changes into the level each sample sees."""
    levels = [(0, 0)] * n_total
    level = (0, 0)
    pending = sorted(changes)
    k = 0
    for n in range(n_total):
        while k < len(pending) and pending[k][0] <= n:
            level = (pending[k][1], pending[k][2])
            k += 1
        levels[n] = level
    return levels


def run(samples, bw40, det_thr=0x1800, plateau=32, enable=1, ratio=3, settle=64, arms=(), hits=None,
        headers=(), plan=None, parts=None):
    """samples: list of 8 ints per set (I, Q of antennas 0 to 3).

    arms: indices of the samples that arms reach. headers: (sample, accepted, streams) changes of
    i_hdr_accepted and i_hdr_streams, each seen from that sample on. Returns (events, clears,
    loads), each load as (sample, increment, fine flag), and the first fine-timing hit of every
    packet in hits when a list is given. The run must start at reset. The model has no reset or
    trim, so a run may have those only after its last sync event.

    plan: {timed packet number: (packet sample, streams)} drives the header inputs as oui_ctl
    would instead of headers, raised on that packet sample and dropped on the sample that ends
    the packet. The changes made are appended to headers, which must then be a list. parts: a
    list that takes (n_r, part of the packet) for every restart."""
    tables = sign_tables()
    x = np.array(samples, dtype=np.int64)
    xr, xi = x[:, 0::2], x[:, 1::2]
    n_total = len(samples)
    ok, periodic, dominant, sums = detector(x, det_thr)
    levels = header_levels(headers, n_total) if plan is None else None
    accepted = (0, 0)
    timed = -1
    arm_at = set(arms)
    events, clears, loads = [], [], []

    theta = freq = 0
    reduced = np.zeros((n_total, 4, 2), dtype=np.int64)
    rot = np.zeros((n_total, 4, 2), dtype=np.int64)
    state = "search"
    run_count = strong_count = dominant_run = 0
    rearm_at = restart_at = settle_end = None
    n_d = n_o = p0 = None
    reference = None
    train = False
    coarse = fine_total = None
    coarse_cancel = False
    peak = None
    f_sum = [0, 0]
    for n in range(n_total):
        clear = False

        # take the header level this sample sees, or drive it from the plan
        if plan is None:
            accepted = levels[n]
        elif accepted[0] and (n in arm_at or (state == "restart" and n == restart_at)):
            accepted = (0, 0)
            headers.append((n, 0, 0))
        elif (state == "packet" and p0 is not None and timed in plan and not accepted[0]
              and n - p0 == plan[timed][0]):
            accepted = (1, plan[timed][1])
            headers.append((n, 1, plan[timed][1]))

        # apply arms and the sample-bound state changes
        if n in arm_at:
            clear = True
            if state in ("packet", "restart", "rearm"):
                state, run_count = "search", 0
        if state == "rearm" and n == rearm_at:
            state, clear = "search", True
        if state == "restart" and n == restart_at:
            state, clear = "settle", True
            settle_end = (n + max(settle, 1)) & 0xFFFF
            events.append(("RESTART", n, 0))
        elif state == "settle" and (n & 0xFFFF) == settle_end:
            state, clear = "search", True

        # set the NCO for this sample
        in_packet = state in ("packet", "restart")
        if clear:
            theta, freq = 0, 0
            clears.append(n)
        else:
            restored = state == "restart" and restart_at - RESTART_DELAY - n_d <= RESTORE_RESTART
            if in_packet and n == n_d + COARSE_LOAD and coarse is not None and (not coarse_cancel or restored):
                freq = coarse
                loads.append((n, freq, 0))
                events.append(("COARSE", n, coarse))
            if in_packet and p0 is not None and fine_total is not None and n == p0 + FINE_LAND:
                freq = fine_total
                loads.append((n, freq, 1))
            theta = (theta + freq) & 0xFFFFFF
        cs, sn = ru.sincos_model(theta, 24)
        for a in range(4):
            yr = ru.sat(ru.rnd(int(xr[n, a]) * cs + int(xi[n, a]) * sn, 15), 12)
            yi = ru.sat(ru.rnd(int(xi[n, a]) * cs - int(xr[n, a]) * sn, 15), 12)
            rot[n, a] = (yr, yi)
            reduced[n, a] = (clamp(ru.rnd(yr, 5), 7), clamp(ru.rnd(yi, 5), 7))

        # count the plateau and detect
        searching = state == "search" and enable
        run_count = min(run_count + 1, 255) if (searching and ok[n]) else 0
        if searching and ok[n] and run_count >= max(plateau, 1):
            state, n_d, n_o, p0, peak = "packet", n, None, None, None
            coarse = fine_total = None
            coarse_cancel = False
            strong_count = dominant_run = 0
            reference, train = sums[n][2], False
            f_sum = [0, 0]
            events.append(("DET", n, sums[n][2]))
            continue

        if state != "packet":
            continue

        # estimate the coarse CFO
        if n == n_d + COARSE_END:
            angle, _ = ru.cordic_model(sums[n][0], sums[n][1])
            coarse = ru.sext(angle * 8, 24)

        # find the end of the plateau
        if n_o is None and n > n_d and not ok[n]:
            n_o = n

        # open the training span once per packet and close it by the header
        p = (n - p0) & 0xFFFF if p0 is not None else None
        if p0 is not None and n - p0 == TRAIN_START:
            train = True
        if train and accepted[0] and p >= train_end(accepted[1]):
            train = False

        # count the restart and the dominance run
        strong = ok[n] and (sums[n][2] >> ratio) > reference
        strong_count = min(strong_count + 1, 255) if strong else 0
        dominant_run = min(dominant_run + 1, DOMINANT_RUN) if strong and dominant[n] else 0

        # decide the restart by the test of the part of the packet
        if train:
            part, passed = "training span", dominant_run >= DOMINANT_RUN
        elif p0 is None or n - p0 < TRAIN_START:
            part, passed = "before the span", periodic[n]
        else:
            part, passed = "after the span", periodic[n]
        if strong_count >= max(plateau, 1) and passed:
            state, restart_at = "restart", n + RESTART_DELAY
            if parts is not None:
                parts.append((n, part))
            continue

        # find fine timing
        if p0 is None:
            window = reduced[max(0, n - 63): n + 1]
            if len(window) < 64:
                window = np.concatenate([np.zeros((64 - len(window), 4, 2), dtype=np.int64), window])
            g_re, g_im = tables[bw40]
            rr, ri = window[:, :, 0], window[:, :, 1]
            x_re = np.sum(rr * g_re[:, None] + ri * g_im[:, None], axis=0)
            x_im = np.sum(ri * g_re[:, None] - rr * g_im[:, None], axis=0)
            metric = int(np.sum(x_re ** 2 + x_im ** 2))
            energy = int(np.sum(rr ** 2 + ri ** 2))
            hit = metric > 12 * energy
            in_window = n_o is not None and n >= n_o and 1 <= n - n_d <= SEARCH_SPAN
            if peak is None:
                if in_window and hit:
                    peak = [n, metric, n]
                    coarse_cancel = n - n_d <= CANCEL_HIT
                    if hits is not None:
                        hits.append(n)
                elif n - n_d == SEARCH_SPAN:
                    events.append(("FAIL", n, 0))
                    state, rearm_at = "rearm", n + REARM_DELAY
                    continue
            else:
                if metric > peak[1]:
                    peak[1], peak[2] = metric, n
                if n == peak[0] + 7:
                    est = peak[2] + 1
                    if est - n_d < MIN_LEAD:
                        events.append(("FAIL", n, 0))
                        state, rearm_at = "rearm", n + REARM_DELAY
                        continue
                    p0 = est
                    timed += 1
                    events.append(("TIM", n, p0))

        # estimate the fine CFO
        if p0 is not None and 128 <= n - p0 <= 255:
            prev = rot[n - 128]
            acc_re = int(np.sum(rot[n, :, 0] * prev[:, 0] + rot[n, :, 1] * prev[:, 1]))
            acc_im = int(np.sum(rot[n, :, 1] * prev[:, 0] - rot[n, :, 0] * prev[:, 1]))
            term = (clamp(ru.rnd(acc_re, 9), 17), clamp(ru.rnd(acc_im, 9), 17))
            f_sum = [f_sum[0] + term[0], f_sum[1] + term[1]]
            if n - p0 == 255:
                angle, _ = ru.cordic_model(f_sum[0], f_sum[1])
                fine_total = ru.sext(coarse + angle * 2, 24)
                events.append(("FINE", n, (angle * 2, angle)))
    return events, clears, loads

