#!/usr/bin/env python3
"""QPSK stimulus with frequency offset, laser phase noise and noise for the tg_foe testbench."""

import argparse
import math
import os

import numpy as np

RS = 34.13e9
LINEWIDTH = 500e3
QPSK_LEVEL = 512
QAM_LEVEL = 229
PILOT_LANE = (1, 2)


def make_stream(rng, nsym, vectors, freq_start, freq_end, snr_db, qam=False):
    """Frequency in cycles per symbol ramps linearly from freq_start to freq_end.

    In 16QAM every vector carries one QPSK pilot per polarization at PILOT_LANE, and the
    noise is scaled to the 16QAM symbol energy.
    """
    total = nsym * vectors
    bits = rng.integers(0, 4, size=(2, total))
    sym = ((1 - 2 * (bits & 1)) + 1j * (1 - 2 * (bits >> 1))) / math.sqrt(2)
    if qam:
        levels = np.array([-3, -1, 1, 3])
        re = levels[rng.integers(0, 4, size=(2, total))]
        im = levels[rng.integers(0, 4, size=(2, total))]
        sym = (re + 1j * im) * QAM_LEVEL / (QPSK_LEVEL * math.sqrt(2))
        for pol in range(2):
            sym[pol, PILOT_LANE[pol]::nsym] = (1 + 1j) / math.sqrt(2)
    freq = np.linspace(freq_start, freq_end, total)
    sigma = math.sqrt(2 * math.pi * 2 * LINEWIDTH / RS)
    rows = []
    for pol in range(2):
        phase = 2 * math.pi * np.cumsum(freq) + np.cumsum(rng.normal(0, sigma, total))
        phase += rng.uniform(0, 2 * math.pi)
        energy = np.mean(np.abs(sym[pol]) ** 2)
        noise_sigma = math.sqrt(energy * 10 ** (-snr_db / 10) / 2)
        noise = rng.normal(0, noise_sigma, total) + 1j * rng.normal(0, noise_sigma, total)
        rx = (sym[pol] * np.exp(1j * phase) + noise) * QPSK_LEVEL * math.sqrt(2)
        a = np.clip(np.round(rx.real), -2048, 2047).astype(np.int64)
        b = np.clip(np.round(rx.imag), -2048, 2047).astype(np.int64)
        rows.append((a, b))
    return freq, rows


def write_stream(path, nsym, vectors, freq, rows):
    with open(path, "w") as f:
        f.write(f"{vectors}\n")
        for n in range(vectors):
            sl = slice(n * nsym, (n + 1) * nsym)
            fields = [f"{freq[n * nsym]:.9e}"]
            for a, b in rows:
                fields += [f"{x} {y}" for x, y in zip(a[sl], b[sl])]
            f.write(" ".join(fields) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ns", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()

    nsym = args.ns // 2
    rng = np.random.default_rng(args.seed)
    vectors = 3000 if args.ns <= 16 else 2500

    cases = [
        ("zero", 0.0, 0.0),
        ("plus3", 0.03, 0.03),
        ("minus6", -0.06, -0.06),
        ("plus10", 0.10, 0.10),
        ("minus10", -0.10, -0.10),
        ("edge_plus", 0.118, 0.118),
        ("edge_minus", -0.118, -0.118),
        ("drift", 0.02, 0.05),
        ("steady", 0.04, 0.04),
        ("slow", 0.04, 0.07),
    ]
    for name, start, end in cases:
        freq, rows = make_stream(rng, nsym, vectors, start, end, 15.0)
        write_stream(os.path.join(args.out, f"foe_{name}.txt"), nsym, vectors, freq, rows)

    for name, start in [("qam_plus5", 0.05), ("qam_minus11", -0.11)]:
        freq, rows = make_stream(rng, nsym, vectors, start, start, 17.0, qam=True)
        write_stream(os.path.join(args.out, f"foe_{name}.txt"), nsym, vectors, freq, rows)


if __name__ == "__main__":
    main()
