"""Biquad sets for the conditioning filter, quantized to the coefficient table format."""

import numpy as np
from scipy import signal

COEF_BITS = 18
COEF_FRACTION = 16
COEF_MAX = (1 << (COEF_BITS - 1)) - 1
COEF_MIN = -(1 << (COEF_BITS - 1))


def balance(sos):
    """Spread the overall gain evenly over the sections so that no b underflows the format."""
    sos = np.array(sos, dtype=float)
    gain = 1.0
    for section in sos:
        scale = np.max(np.abs(section[:3]))
        gain *= scale
        section[:3] /= scale
    share = abs(gain) ** (1.0 / len(sos))
    sos[:, :3] *= share
    sos[0, :3] *= np.sign(gain)
    return sos


def design(kind, sections, rng=None):
    """Float second-order sections (b0 b1 b2 1 a1 a2) of a named design."""
    if sections == 0:
        return np.zeros((0, 6))
    if kind == "butter_low":
        sos = signal.butter(2 * sections, 0.25, output="sos")
    elif kind == "butter_low_narrow":
        sos = signal.butter(2 * sections, 0.12, output="sos")
    elif kind == "butter_band":
        sos = signal.butter(sections, [0.04, 0.3], btype="bandpass", output="sos")
    elif kind == "cheby_low":
        sos = signal.cheby1(2 * sections, 1.0, 0.2, output="sos")
    elif kind == "random":
        rows = []
        for _ in range(sections):
            radius = rng.uniform(0.3, 0.85)
            angle = rng.uniform(0.3, 2.8)
            a1, a2 = -2 * radius * np.cos(angle), radius * radius
            b = rng.uniform(-0.9, 0.9, 3)
            _, response = signal.freqz(b, [1.0, a1, a2], worN=512)
            b = b / np.max(np.abs(response))
            rows.append([b[0], b[1], b[2], 1.0, a1, a2])
        return np.array(rows)
    else:
        raise ValueError(kind)
    return balance(sos)


def quantize(sos):
    """Integer coefficients (b0 b1 b2 a1 a2 per section), signed 18-bit with 16 fraction bits."""
    words = []
    for section in np.asarray(sos):
        for value in (section[0], section[1], section[2], section[4], section[5]):
            q = int(np.round(value * (1 << COEF_FRACTION)))
            words.append(max(COEF_MIN, min(COEF_MAX, q)))
    return words


def quantized_sos(words, sections):
    """Float sos of quantized words, as scipy.signal.sosfilt takes them."""
    rows = []
    for s in range(sections):
        b0, b1, b2, a1, a2 = (w / (1 << COEF_FRACTION) for w in words[5 * s:5 * s + 5])
        rows.append([b0, b1, b2, 1.0, a1, a2])
    return np.array(rows).reshape(-1, 6)


def table_bin(words):
    """One rate bin of 32 words with the unused words left at zero."""
    row = list(words) + [0] * (32 - len(words))
    return row[:32]
