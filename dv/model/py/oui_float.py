#!/usr/bin/env python3
# Ouidah-RX floating-point receiver

import argparse
import sys

import numpy as np

FFT_N = 128
WIN_BACKOFF = 4
HDR_START = 256
MTF_START = 576
SYM_LEN = 160
GI_LONG = 32
FINE_CFO_LAND = 264
SAMPLE_RATE = 40e6
BITS_PER_TONE = {0: 1, 1: 2, 2: 4, 3: 6}
N_LTF = {1: 1, 2: 2, 3: 4, 4: 4}
HIT_LEVEL = 12 / 128
MIN_POWER = 64 * 1024


# generate the PN sequence x^7 + x^4 + 1 from the all-ones state
def pn_sequence():
    state = 0x7F
    out = np.zeros(127, dtype=np.int64)
    for n in range(127):
        b = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | b) & 0x7F
        out[n] = b
    return out


PN = pn_sequence()


def pn(n):
    return PN[np.asarray(n) % 127]


# MIMO training cover, P[stream][symbol]
COVER = np.array([[1, -1, 1, 1],
                  [1, 1, -1, 1],
                  [1, 1, 1, -1],
                  [-1, 1, 1, 1]], dtype=float)


class Plan:
    """Tone plan of one bandwidth."""

    def __init__(self, bw40):
        self.bw40 = bool(bw40)
        if self.bw40:
            self.used = np.r_[np.arange(-58, -1), np.arange(2, 59)]
            self.pilots = np.array([-53, -25, -11, 11, 25, 53])
            stf_max = 56
        else:
            self.used = np.r_[np.arange(-28, 0), np.arange(1, 29)]
            self.pilots = np.array([-21, -7, 7, 21])
            stf_max = 28
        self.data = np.array([k for k in self.used if k not in self.pilots])
        self.used_bin = self.used % FFT_N
        self.pilot_bin = self.pilots % FFT_N
        self.data_bin = self.data % FFT_N
        used_index = {int(k): u for u, k in enumerate(self.used)}
        self.pilot_u = np.array([used_index[int(k)] for k in self.pilots])
        self.data_u = np.array([used_index[int(k)] for k in self.data])
        self.ltf = 1.0 - 2.0 * pn(np.arange(len(self.used)))
        stf_tones = np.array([k for k in range(-stf_max, stf_max + 1, 4) if k != 0])
        self.stf_bin = stf_tones % FFT_N
        self.stf = (1 + 1j) * (1.0 - 2.0 * pn(np.arange(len(stf_tones)) + 32))

    def pilot_values(self, stream, symbol):
        m = np.arange(len(self.pilots))
        psi = 1.0 - 2.0 * pn(16 * stream + 3 * m + 64)
        pol = 1.0 - 2.0 * pn(symbol)
        return psi * pol


# Gray levels per axis, indexed by the axis bits read b0 first
AXIS_LEVELS = {
    1: np.array([-1.0, 1.0]),
    2: np.array([-3.0, -1.0, 3.0, 1.0]),
    3: np.array([-7.0, -5.0, -1.0, -3.0, 7.0, 5.0, 1.0, 3.0]),
}
MOD_SCALE = {0: 1.0, 1: 1 / np.sqrt(2), 2: 1 / np.sqrt(10), 3: 1 / np.sqrt(42)}


def axis_value(bits):
    """Level of one axis from its bits, b0 most significant."""
    width = bits.shape[-1]
    index = np.zeros(bits.shape[:-1], dtype=np.int64)
    for i in range(width):
        index = index * 2 + bits[..., i]
    return AXIS_LEVELS[width][index]


def map_bits(bits, modu):
    """Constellation points of bits shaped (..., M)."""
    m = BITS_PER_TONE[modu]
    if modu == 0:
        return (2.0 * bits[..., 0] - 1.0) + 0j
    half = m // 2
    re = axis_value(bits[..., :half])
    im = axis_value(bits[..., half:])
    return (re + 1j * im) * MOD_SCALE[modu]


def constellation(modu):
    """Every point of a modulation with its bit labels."""
    m = BITS_PER_TONE[modu]
    labels = (np.arange(2 ** m)[:, None] >> (m - 1 - np.arange(m))[None, :]) & 1
    return map_bits(labels, modu), labels


def maxlog_llr(estimate, sinr, modu):
    """Max-log LLRs, positive for a one, shaped (..., M)."""
    points, labels = constellation(modu)
    dist = np.abs(estimate[..., None] - points) ** 2
    m = labels.shape[1]
    llr = np.empty(estimate.shape + (m,))
    for i in range(m):
        d0 = np.min(np.where(labels[:, i] == 0, dist, np.inf), axis=-1)
        d1 = np.min(np.where(labels[:, i] == 1, dist, np.inf), axis=-1)
        llr[..., i] = (d0 - d1) * sinr
    return llr


def slice_points(estimate, modu):
    points, _ = constellation(modu)
    return points[np.argmin(np.abs(estimate[..., None] - points) ** 2, axis=-1)]


# header coding
def crc8(bits):
    crc = 0
    for b in bits:
        feedback = ((crc >> 7) & 1) ^ int(b)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def header_info(nss, modu, length):
    word = (nss - 1) | (modu << 2) | (length << 4)
    bits = [(word >> i) & 1 for i in range(24)]
    word |= crc8(bits) << 24
    return word


def header_coded_bits(info, n_data):
    j = np.arange(2 * n_data)
    info_bits = (info >> (j % 32)) & 1
    return (info_bits ^ pn(j)).astype(np.int64)


def header_decode(llr):
    """Soft-combined header from the coded-bit LLRs, or None on a CRC failure."""
    j = np.arange(len(llr))
    signed = np.where(pn(j) == 1, -llr, llr)
    combined = np.zeros(32)
    np.add.at(combined, j % 32, signed)
    bits = (combined > 0).astype(np.int64)
    word = int(np.sum(bits << np.arange(32)))
    if crc8(bits[:24]) != (word >> 24) & 0xFF:
        return None
    return {"nss": (word & 3) + 1, "modu": (word >> 2) & 3, "len": (word >> 4) & 0xFFF,
            "info": word}


# transmitter
def ofdm_symbol(tones, gi):
    time = np.fft.ifft(tones, axis=-1) * FFT_N
    return np.concatenate([time[..., FFT_N - gi:], time], axis=-1)


def transmit(bw40, gi_short, nss, modu, n_sym, rng, bits=None):
    """Time-domain packet on nss transmit antennas and what it carries."""
    plan = Plan(bw40)
    n_used = len(plan.used)
    n_tx = nss
    gi_data = 16 if gi_short else 32
    norm = 1.0 / np.sqrt(n_used)
    parts = []

    # send the preamble and header from antenna 0
    def antenna0(x):
        out = np.zeros((n_tx, len(x)), dtype=complex)
        out[0] = x
        return out

    stf_tones = np.zeros(FFT_N, dtype=complex)
    stf_tones[plan.stf_bin] = plan.stf
    stf_period = np.fft.ifft(stf_tones)[:32] * FFT_N
    parts.append(antenna0(np.tile(stf_period, 10) * norm))

    ltf_tones = np.zeros(FFT_N, dtype=complex)
    ltf_tones[plan.used_bin] = plan.ltf
    ltf_time = np.fft.ifft(ltf_tones) * FFT_N * norm
    parts.append(antenna0(np.concatenate([ltf_time[64:], ltf_time, ltf_time])))

    n_data = len(plan.data)
    info = header_info(nss, modu, n_sym)
    coded = header_coded_bits(info, n_data)
    for h in range(2):
        tones = np.zeros(FFT_N, dtype=complex)
        tones[plan.data_bin] = 2.0 * coded[h * n_data:(h + 1) * n_data] - 1.0
        tones[plan.pilot_bin] = plan.pilot_values(0, h)
        parts.append(antenna0(ofdm_symbol(tones, GI_LONG) * norm))

    # send MIMO training stream s on antenna s at 1/nss of the power
    stream_norm = norm / np.sqrt(nss)
    for i in range(N_LTF[nss]):
        tones = np.zeros((n_tx, FFT_N), dtype=complex)
        for s in range(nss):
            tones[s, plan.used_bin] = COVER[s, i] * plan.ltf
        parts.append(ofdm_symbol(tones, GI_LONG) * stream_norm)

    # map the data
    m = BITS_PER_TONE[modu]
    if bits is None:
        bits = rng.integers(0, 2, size=(n_sym, nss, n_data, m))
    symbols = map_bits(bits, modu)
    for j in range(n_sym):
        tones = np.zeros((n_tx, FFT_N), dtype=complex)
        for s in range(nss):
            tones[s, plan.data_bin] = symbols[j, s]
            tones[s, plan.pilot_bin] = plan.pilot_values(s, j + 2)
        parts.append(ofdm_symbol(tones, gi_data) * stream_norm)

    signal = np.concatenate(parts, axis=-1)
    return signal, {"bits": bits, "symbols": symbols, "info": info, "bw40": bw40,
                    "gi_short": gi_short, "nss": nss, "modu": modu, "len": n_sym}


# channel
def channel(signal, rng, snr_db, taps=1, cfo_hz=0.0, lead=400, tail=200, level_dbfs=-15.0,
            quantize=True, unitary=False):
    """Four-antenna ADC stream of a packet, with the index of its p = 0."""
    n_tx, n_smp = signal.shape

    # draw the taps, or a unitary channel
    profile = np.exp(-np.arange(taps) / 2.0)
    profile /= profile.sum()
    gains = (rng.standard_normal((4, n_tx, taps)) + 1j * rng.standard_normal((4, n_tx, taps)))
    gains *= np.sqrt(profile / 2.0)
    if unitary:
        basis, _ = np.linalg.qr(rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4)))
        gains = np.zeros((4, n_tx, 1), dtype=complex)
        gains[:, :, 0] = basis[:, :n_tx] * np.sqrt(4.0)

    # pass the signal through the channel between quiet lead and tail
    rx = np.zeros((4, n_smp + taps - 1), dtype=complex)
    for a in range(4):
        for t in range(n_tx):
            rx[a] += np.convolve(signal[t], gains[a, t])
    total = np.zeros((4, lead + rx.shape[1] + tail), dtype=complex)
    total[:, lead:lead + rx.shape[1]] = rx

    # add the CFO and the noise
    n = np.arange(total.shape[1])
    total *= np.exp(2j * np.pi * cfo_hz / SAMPLE_RATE * n)
    power = np.mean(np.abs(rx) ** 2)
    noise_var = power / 10 ** (snr_db / 10)
    total += np.sqrt(noise_var / 2) * (rng.standard_normal(total.shape)
                                       + 1j * rng.standard_normal(total.shape))

    # scale to the level and quantize to 12 bits
    scale = 2047 * 10 ** (level_dbfs / 20) / np.sqrt(power)
    total *= scale
    if quantize:
        re = np.clip(np.round(total.real), -2048, 2047)
        im = np.clip(np.round(total.imag), -2048, 2047)
        total = re + 1j * im
    return total.T, lead + 384


# tracking loops of one packet, in turns, turns per tone and turns per sample
class Loops:
    """Second-order phase and timing loops over the data symbols, without quantization."""

    def __init__(self, loop_gain, gi):
        self.kp = loop_gain & 3
        self.ki = (loop_gain >> 2) & 3
        self.kt = (loop_gain >> 4) & 3
        self.kd = (loop_gain >> 6) & 3
        self.length = gi + FFT_N
        self.phase = self.slope = self.drift = self.trim = 0.0
        self.outstanding = 0
        self.after = None

    def prediction(self):
        return self.phase, self.slope

    def fit(self, a, b):
        """Update at the fit from the residual phase a and slope b."""
        phase = self.phase + a / 2 ** (1 + self.kp)
        trim = a / 2 ** (3 + self.ki) / self.length
        drift = self.drift + b / 2 ** (3 + self.kd)
        slope = self.slope + b / 2 ** (1 + self.kt) + drift
        expected = slope + self.outstanding / FFT_N
        request = -1 if expected > 0.5 / FFT_N else 1 if expected < -0.5 / FFT_N else 0
        self.after = (phase, slope, drift, trim, request)

    def slip_taken(self):
        """Slip carried by the next symbol, the one requested a symbol earlier."""
        return self.outstanding

    def next_symbol(self, slip, last):
        """Trim and slip sent at the next symbol, and its prediction."""
        phase, slope, drift, trim, request = self.after
        sent = 0.0 if last else trim
        request = 0 if last else request
        self.outstanding = request
        self.phase = phase + (self.length + slip) * sent + (75.5 + slip) * self.trim
        self.slope = slope + slip / FFT_N
        self.drift = drift
        self.trim = sent
        return sent, request


# receiver
class Receiver:
    """Double-precision receiver of one packet from a four-antenna sample stream."""

    def __init__(self, bw40, gi_short, det_thr=0x1800 / 65536, plateau=32, loop_gain=0,
                 smooth=False):
        self.plan = Plan(bw40)
        self.loop_gain = loop_gain
        self.smooth = smooth
        self.gi_data = 16 if gi_short else 32
        self.det_thr = det_thr
        self.plateau = plateau
        self.min_power = MIN_POWER
        ltf_tones = np.zeros(FFT_N, dtype=complex)
        ltf_tones[self.plan.used_bin] = self.plan.ltf
        self.ltf_time = np.fft.ifft(ltf_tones)

    @staticmethod
    def window_sum(x, length):
        """Sum of the last length values at every index, zero history before the start."""
        total = np.cumsum(x, axis=0)
        out = total.copy()
        out[length:] -= total[:-length]
        return out

    def detect(self, rx):
        """Plateau of the lag-32 auto-correlation, the coarse CFO and the end of the plateau."""
        lagged = np.zeros(rx.shape[0], dtype=complex)
        lagged[32:] = np.sum(rx[32:] * np.conj(rx[:-32]), axis=1)
        power = np.sum(np.abs(rx) ** 2, axis=1)
        corr = self.window_sum(lagged, 64)
        pwr = self.window_sum(power, 64)
        ok = (np.abs(corr) ** 2 > self.det_thr * pwr ** 2) & (pwr >= self.min_power)
        run = 0
        for n, flag in enumerate(ok):
            run = run + 1 if flag else 0
            if run >= self.plateau:
                if n + 64 >= rx.shape[0]:
                    return None, None, None
                after = np.nonzero(~ok[n + 1:])[0]
                plateau_end = n + 1 + int(after[0]) if len(after) else rx.shape[0]
                return n, np.angle(corr[n + 64]) / 32, plateau_end
        return None, None, None

    def fine_timing(self, rot, det, start):
        """First hit of the sign-reference cross-correlation after the plateau, then the peak."""
        tail = self.ltf_time[64:]
        sign = np.where(tail.real < 0, -1.0, 1.0) + 1j * np.where(tail.imag < 0, -1.0, 1.0)
        reference = np.conj(sign)[::-1]
        stop = min(det + 384 + 8, rot.shape[0] - 1)
        metric = np.zeros(stop + 1)
        for a in range(4):
            full = np.convolve(rot[:stop + 1, a], reference)[:stop + 1]
            metric += np.abs(full) ** 2
        energy = self.window_sum(np.sum(np.abs(rot[:stop + 1]) ** 2, axis=1), 64)
        hit = metric > HIT_LEVEL * 128 * energy
        window = np.arange(start, min(det + 385, stop + 1))
        hits = window[hit[window]]
        if len(hits) == 0:
            return None
        first = int(hits[0])
        peak = first + int(np.argmax(metric[first:first + 8]))
        return peak + 1

    def windows(self, p0, nss, n_sym):
        n_ltf = N_LTF[nss]
        win = {"ltf": [p0 + 128 * i - WIN_BACKOFF for i in range(2)],
               "hdr": [p0 + HDR_START + SYM_LEN * h + GI_LONG - WIN_BACKOFF for h in range(2)],
               "mtf": [p0 + MTF_START + SYM_LEN * i + GI_LONG - WIN_BACKOFF
                       for i in range(n_ltf)]}
        data0 = p0 + MTF_START + SYM_LEN * n_ltf
        step = self.gi_data + FFT_N
        win["data"] = [data0 + j * step + self.gi_data - WIN_BACKOFF for j in range(n_sym)]
        return win

    def smoothed(self, h):
        """Three-tap smoothing across used tones, never across the DC gap or a band edge."""
        if not self.smooth:
            return h
        half = len(self.plan.used) // 2
        out = h.copy()
        for lo, hi in ((0, half), (half, 2 * half)):
            seg = h[..., lo:hi]
            left = np.concatenate([seg[..., :1], seg[..., :-1]], axis=-1)
            right = np.concatenate([seg[..., 1:], seg[..., -1:]], axis=-1)
            out[..., lo:hi] = (left + 2 * seg + right) / 4
        return out

    def fft(self, rx, start):
        return np.fft.fft(rx[start:start + FFT_N].T, axis=-1)

    def track(self, y, h, symbol, nss, pred_phase=0.0, pred_slope=0.0, header=False):
        """Phase and slope in turns, removed from y. A header takes the angle of the summed
        correlation, a data symbol a line through the pilot angles around the prediction."""
        plan = self.plan
        expected = np.zeros((4, len(plan.pilots)), dtype=complex)
        for s in range(nss):
            expected += h[:, s, plan.pilot_u] * plan.pilot_values(s, symbol)
        corr = np.sum(np.conj(expected) * y[:, plan.pilot_bin], axis=0)
        k = plan.pilots.astype(float)
        residual = np.angle(corr) / (2 * np.pi) - (pred_phase + pred_slope * k)
        residual -= np.round(residual)
        if header:
            phase, slope = np.angle(np.sum(corr)) / (2 * np.pi), 0.0
        else:
            phase = pred_phase + np.mean(residual)
            slope = pred_slope + np.sum(k * residual) / np.sum(k * k)
        tone = np.arange(FFT_N)
        tone = np.where(tone >= 64, tone - FFT_N, tone)
        return y * np.exp(-2j * np.pi * (phase + slope * tone))[None, :], phase, slope

    @staticmethod
    def sorted_qr(h, sigma):
        """MMSE sorted QR of [H; sigma I] for every tone, h shaped (tones, 4, nss)."""
        tones, rows, n = h.shape
        q = np.concatenate([h, np.broadcast_to(sigma * np.eye(n), (tones, n, n))], axis=1)
        q = q.astype(complex).copy()
        r = np.zeros((tones, n, n), dtype=complex)
        order = np.broadcast_to(np.arange(n), (tones, n)).copy()
        norms = np.sum(np.abs(q) ** 2, axis=1)
        t = np.arange(tones)
        for i in range(n):
            k = i + np.argmin(norms[:, i:], axis=1)
            for arr in (q, r):
                col_i = arr[t, :, i].copy()
                arr[t, :, i] = arr[t, :, k]
                arr[t, :, k] = col_i
            for arr in (norms, order):
                val_i = arr[t, i].copy()
                arr[t, i] = arr[t, k]
                arr[t, k] = val_i
            rii = np.sqrt(np.sum(np.abs(q[:, :, i]) ** 2, axis=1))
            r[:, i, i] = rii
            q[:, :, i] /= rii[:, None]
            for col in range(i + 1, n):
                r[:, i, col] = np.sum(np.conj(q[:, :, i]) * q[:, :, col], axis=1)
                q[:, :, col] -= r[:, i, col][:, None] * q[:, :, i]
                norms[:, col] -= np.abs(r[:, i, col]) ** 2
        return q[:, :rows, :], r, order

    def detect_symbol(self, y, h, sigma2, nss, modu):
        """Unbiased estimates and SINRs per data tone and stream, in stream order."""
        plan = self.plan
        y_data = y[:, plan.data_bin].T
        h_data = np.transpose(h[:, :, plan.data_u], (2, 0, 1))
        tones = y_data.shape[0]
        t = np.arange(tones)
        if nss == 1:
            norm2 = np.sum(np.abs(h_data[:, :, 0]) ** 2, axis=1)
            est = np.sum(np.conj(h_data[:, :, 0]) * y_data, axis=1) / norm2
            return est[:, None], (norm2 / sigma2)[:, None]
        q1, r, order = self.sorted_qr(h_data, np.sqrt(sigma2))
        z = np.einsum("tan,ta->tn", np.conj(q1), y_data)
        est = np.zeros((tones, nss), dtype=complex)
        sinr = np.zeros((tones, nss))
        decided = np.zeros((tones, nss), dtype=complex)
        for k in range(nss - 1, -1, -1):
            rkk = r[:, k, k].real
            residual = z[:, k] - np.sum(r[:, k, k + 1:] * decided[:, k + 1:], axis=1)
            gain = rkk - sigma2 / rkk
            est_k = residual / gain
            decided[:, k] = slice_points(est_k, modu)
            est[t, order[:, k]] = est_k
            sinr[t, order[:, k]] = rkk ** 2 / sigma2 - 1.0
        return est, sinr

    def run(self, rx):
        """Receive one packet, returning the header, estimates, SINRs and LLRs."""
        plan = self.plan
        det, coarse, plateau_end = self.detect(rx)
        if det is None:
            raise RuntimeError("no detection")

        # derotate coarsely from 68 samples after detection, then find fine timing
        n = np.arange(rx.shape[0])
        load = det + 68
        rot = rx * np.exp(-1j * coarse * np.maximum(n - load, 0))[:, None]
        p0 = self.fine_timing(rot, det, plateau_end)
        if p0 is None or p0 - det < 132:
            raise RuntimeError("fine timing failed")

        # estimate the fine CFO over the two long symbols and apply it from packet sample 264
        a = rot[p0:p0 + 128]
        b = rot[p0 + 128:p0 + 256]
        fine_angle = np.angle(np.sum(b * np.conj(a)))
        fine = fine_angle / 128
        extra = np.where(n >= p0 + FINE_CFO_LAND, fine * (n - (p0 + FINE_CFO_LAND)), 0.0)
        rot = rot * np.exp(-1j * extra)[:, None]

        # estimate one stream and the noise from the long symbols
        win = self.windows(p0, 1, 0)
        y0 = self.fft(rot, win["ltf"][0])[:, plan.used_bin]
        y1 = self.fft(rot, win["ltf"][1])[:, plan.used_bin] * np.exp(-1j * fine_angle)
        h_ltf = ((y0 + y1) / 2 * plan.ltf)[:, None, :]
        sigma2 = np.mean(np.abs(y0 - y1) ** 2) / 2

        # decode the header
        hdr_llr = []
        for h_idx, start in enumerate(win["hdr"]):
            y, _, _ = self.track(self.fft(rot, start), h_ltf, h_idx, 1, header=True)
            est, sinr = self.detect_symbol(y, self.smoothed(h_ltf), sigma2, 1, 0)
            hdr_llr.append(maxlog_llr(est[:, 0], sinr[:, 0], 0)[:, 0])
        hdr_llr = np.concatenate(hdr_llr)
        header = header_decode(hdr_llr)
        if header is None:
            raise RuntimeError("header CRC failure")
        nss, modu, n_sym = header["nss"], header["modu"], header["len"]

        # estimate the MIMO channel
        win = self.windows(p0, nss, n_sym)
        n_ltf = N_LTF[nss]
        h_mtf = np.zeros((4, nss, len(plan.used)), dtype=complex)
        for i, start in enumerate(win["mtf"]):
            y = self.fft(rot, start)[:, plan.used_bin] * plan.ltf
            for s in range(nss):
                h_mtf[:, s, :] += COVER[s, i] * y
        h_mtf /= n_ltf

        # detect the data through the phase and timing loops, trims and slips
        est_all, sinr_all, llr_all, phases = [], [], [], []
        loops = Loops(self.loop_gain, self.gi_data)
        start = win["data"][0]
        trims = []
        for j in range(n_sym):
            if start + FFT_N > rx.shape[0]:
                raise RuntimeError("stream ends inside data symbol %d" % j)
            window = np.arange(start, start + FFT_N)
            extra = np.zeros(FFT_N)
            for land, freq in trims:
                extra += freq * np.maximum(window - land + 1, 0)
            samples = rot[start:start + FFT_N] * np.exp(-2j * np.pi * extra)[:, None]
            pred_phase, pred_slope = loops.prediction()
            y, phase, slope = self.track(self.fft(samples, 0), h_mtf, j + 2, nss,
                                         pred_phase, pred_slope)
            est, sinr = self.detect_symbol(y, self.smoothed(h_mtf), sigma2, nss, modu)
            est_all.append(est)
            sinr_all.append(sinr)
            llr_all.append(maxlog_llr(est, sinr, modu))
            phases.append((phase, slope))

            # update the loops, then carry them to the next symbol with its slip
            loops.fit(phase - pred_phase, slope - pred_slope)
            if j + 1 < n_sym:
                slip = loops.slip_taken()
                step = self.gi_data + FFT_N + slip
                last = j + 1 == n_sym - 1
                trim, request = loops.next_symbol(slip, last)
                if not last:
                    trims.append((start + step + 140 + request, trim))
                start += step
        return {"det": det, "p0": p0, "coarse": coarse, "fine_angle": fine_angle,
                "sigma2": sigma2, "header": header, "hdr_llr": hdr_llr,
                "est": np.array(est_all), "sinr": np.array(sinr_all),
                "llr": np.array(llr_all), "track": phases}




def post_detection_snr(est, symbols):
    """Per-stream SNR in dB of estimates (sym, tone, stream) against the sent points."""
    sent = np.transpose(symbols, (0, 2, 1))
    error = np.sum(np.abs(est - sent) ** 2, axis=(0, 1))
    power = np.sum(np.abs(sent) ** 2, axis=(0, 1))
    return 10 * np.log10(power / error)


def selftest(args):
    """Send packets through the float channel and count bit errors at high SNR."""
    rng = np.random.default_rng(args.seed)
    failures = 0
    cases = 0
    for unitary in (True, False):
        for bw40 in (1, 0):
            for gi_short in (0, 1):
                for nss in ((1, 2, 3, 4) if unitary else (1,)):
                    for modu in range(4):
                        cases += 1
                        name = "%s bw40=%d gi_short=%d nss=%d mod=%d" % (
                            "unitary" if unitary else "rayleigh", bw40, gi_short, nss, modu)

                        # send one packet and receive it
                        signal, truth = transmit(bw40, gi_short, nss, modu, 3, rng)
                        rx, p0 = channel(signal, rng, args.snr, taps=1 if unitary else 3,
                                         cfo_hz=args.cfo, unitary=unitary)
                        try:
                            out = Receiver(bw40, gi_short).run(rx)
                        except RuntimeError as err:
                            failures += 1
                            print("%s FAIL %s" % (name, err))
                            continue

                        # count bit errors and check the header and timing
                        sent = truth["bits"].transpose(0, 2, 1, 3)
                        errors = int(np.sum((out["llr"] > 0) != sent))
                        snr = post_detection_snr(out["est"], truth["symbols"])
                        ok = (out["header"]["info"] == truth["info"] and errors == 0
                              and abs(out["p0"] - p0) <= 3)
                        failures += 0 if ok else 1
                        print("%s p0 %+d bit errors %d snr %s %s"
                              % (name, out["p0"] - p0, errors,
                                 " ".join("%.1f" % v for v in snr), "ok" if ok else "FAIL"))
    print("%d passed, %d failed" % (cases - failures, failures))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    test = sub.add_parser("selftest")
    test.add_argument("--seed", type=int, default=1)
    test.add_argument("--snr", type=float, default=40.0)
    test.add_argument("--cfo", type=float, default=0.0)
    args = parser.parse_args()
    if args.command == "selftest":
        return selftest(args)
    return 1


if __name__ == "__main__":
    sys.exit(main())
