#!/usr/bin/env python3
"""Received preambles with a known start and CFO."""

import numpy as np

FFT_N = 128
FS = 40e6


def pn(n_bits):
    state = 0x7F
    bits = []
    for _ in range(n_bits):
        b = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | b) & 0x7F
        bits.append(b)
    return bits


C = pn(127)


def c(n):
    return C[n % 127]


def used_tones(bw40):
    if bw40:
        return list(range(-58, -1)) + list(range(2, 59))
    return list(range(-28, 0)) + list(range(1, 29))


def ifft_tones(tone_values):
    spec = np.zeros(FFT_N, dtype=complex)
    for k, v in tone_values.items():
        spec[k % FFT_N] = v
    return np.fft.ifft(spec) * FFT_N


def stf(bw40):
    top = 56 if bw40 else 28
    tones = [k for k in range(-top, top + 1, 4) if k != 0]
    sym = ifft_tones({k: (1 + 1j) * (1 - 2 * c(i + 32)) for i, k in enumerate(tones)})
    return np.tile(sym[:32], 10)


def long_symbol(bw40):
    return ifft_tones({k: 1 - 2 * c(u) for u, k in enumerate(used_tones(bw40))})


def ltf(bw40):
    lt = long_symbol(bw40)
    return np.concatenate([lt[64:], lt, lt])


def header(bw40, rng):
    out = []
    for _ in range(2):
        sym = ifft_tones({k: float(rng.choice([-1, 1])) for k in used_tones(bw40)})
        out.append(np.concatenate([sym[-32:], sym]))
    return np.concatenate(out)


def packet(bw40, rng):
    """Return the preamble and header; p = 0 is at index 384."""
    return np.concatenate([stf(bw40), ltf(bw40), header(bw40, rng)])


def receive(bw40, snr_db, cfo_hz, lead, tail, rng, rms=400.0, taps=1, n_ant=4):
    """Return (samples[n][ant] as 12-bit I and Q, index of p = 0)."""
    tx = packet(bw40, rng)
    tx = tx / np.sqrt(np.mean(np.abs(tx[384:]) ** 2))
    total = lead + len(tx) + tail
    rx = np.zeros((total, n_ant), dtype=complex)
    for a in range(n_ant):
        h = (rng.normal(size=taps) + 1j * rng.normal(size=taps)) / np.sqrt(2 * taps)
        if taps > 1:
            h *= np.exp(-0.5 * np.arange(taps))
            h /= np.sqrt(np.sum(np.abs(h) ** 2))
        y = np.convolve(tx, h)[: len(tx)]
        rx[lead : lead + len(tx), a] = y
    n = np.arange(total)
    rx *= np.exp(2j * np.pi * cfo_hz / FS * n)[:, None]
    sig_pow = 1.0
    noise = (rng.normal(size=rx.shape) + 1j * rng.normal(size=rx.shape)) * np.sqrt(sig_pow / 10 ** (snr_db / 10) / 2)
    rx = (rx + noise) * rms / np.sqrt(2)
    q = np.clip(np.round(rx.real), -2048, 2047).astype(int), np.clip(np.round(rx.imag), -2048, 2047).astype(int)
    return q[0], q[1], lead + 384


def data_symbols(bw40, rng, n_sym, gi=16):
    """Random QPSK symbols on every used tone, each with its guard interval."""
    out = []
    for _ in range(n_sym):
        sym = ifft_tones({k: complex(rng.choice([-1, 1]), rng.choice([-1, 1])) / np.sqrt(2)
                          for k in used_tones(bw40)})
        out.append(np.concatenate([sym[-gi:], sym]))
    return np.concatenate(out)


def transmit(bw40, rng, n_data=0):
    """Return one packet with n_data data symbols, normalized to unit power from p = 0."""
    tx = packet(bw40, rng)
    if n_data:
        tx = np.concatenate([tx, data_symbols(bw40, rng, n_data)])
    return tx / np.sqrt(np.mean(np.abs(tx[384:]) ** 2))


def propagate(tx, cfo_hz, rng, taps=1, n_ant=4, start=0, fading=True):
    """Pass a packet through independent Rayleigh channels and rotate it by the CFO.

    start is the stream index of the first sample, so that packets placed in one
    stream keep one CFO reference. Without fading every antenna gets unit gain and
    a random phase, so the received power is exactly that of the packet."""
    rx = np.zeros((len(tx), n_ant), dtype=complex)
    for a in range(n_ant):
        if fading:
            h = (rng.normal(size=taps) + 1j * rng.normal(size=taps)) / np.sqrt(2 * taps)
        else:
            h = np.exp(2j * np.pi * rng.random(size=taps)) / np.sqrt(taps)
        if taps > 1:
            h *= np.exp(-0.5 * np.arange(taps))
            h /= np.sqrt(np.sum(np.abs(h) ** 2))
        rx[:, a] = np.convolve(tx, h)[: len(tx)]
    n = start + np.arange(len(tx))
    return rx * np.exp(2j * np.pi * cfo_hz / FS * n)[:, None]


def quantize(rx, rms):
    """Scale unit power to rms per component and round to 12 bits with clipping."""
    rx = rx * rms / np.sqrt(2)
    i_part = np.clip(np.round(rx.real), -2048, 2047).astype(int)
    q_part = np.clip(np.round(rx.imag), -2048, 2047).astype(int)
    return i_part, q_part
